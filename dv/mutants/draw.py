#!/usr/bin/env python3
"""Draw one-line RTL faults (deliberate test bugs) into the mutant table."""
import argparse
import csv
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile
from dataclasses import dataclass

ROOT = pathlib.Path(__file__).resolve().parents[2]
RETIRED = ROOT / "dv" / "mutants" / "retired.csv"
# Rows added at chosen lines, which the drawn shares do not count
CHOSEN = ROOT / "dv" / "mutants" / "chosen.csv"
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status"]
TOTAL = 30


@dataclass(frozen=True)
class Block:
    """Where a block's unit RTL and unit tests live, and its own table, names and seed."""
    table: pathlib.Path
    prefix: str
    seed: str
    sources: str
    unit_folders: tuple
    file_prefix: str
    tests: str


# Both blocks share the retired list, and their names never collide
BLOCKS = {
    "engine": Block(table=ROOT / "dv" / "mutants" / "mutants.csv", prefix="M",
                    seed="goldfield-mutants-1", sources="rtl/*/gft_*.sv",
                    unit_folders=("tx", "rx", "ctrl"), file_prefix="gft_", tests="dv/unit"),
    "feed": Block(table=ROOT / "dv" / "mutants" / "feed_mutants.csv", prefix="F",
                  seed="goldfield-feed-mutants-1", sources="rtl/feed/gft_feed_*.sv",
                  unit_folders=("feed",), file_prefix="gft_feed_", tests="dv/feed/unit"),
}

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-ne", r" == ", " != "),
    ("ne-eq", r" != ", " == "),
    ("and-or", r" && ", " || "),
    ("or-and", r" \|\| ", " && "),
    ("const-flip1", r"1'b1", "1'b0"),
    ("const-flip0", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?=[\w(])", ""),
    ("add-sub", r" \+ ", " - "),
    ("sub-add", r" - ", " + "),
    ("bitand-bitor", r" & ", " | "),
    ("bitor-bitand", r" \| ", " & "),
    ("xor-or", r" \^ ", " | "),
    ("ge-gt", r" >= ", " > "),
    ("gt-ge", r" > ", " >= "),
    ("lt-le", r" < ", " <= "),
]
DECIDING = {"eq-ne", "ne-eq", "and-or", "or-and", "drop-not", "ge-gt", "gt-ge", "lt-le",
            "const-flip1", "const-flip0"}

CONTROL_NAME = re.compile(
    r"state|valid|ready|busy|full|empty|count|level|pop|push|load|grant|commit|abort|"
    r"lock|free|pending|due|waiting|enable|_en\b|start|sof|eof|last|done|hold|over|"
    r"request|req\b|ack\b|drop|freeze|active|error|fault|miss|take|yield|flush|sel|pick|"
    r"write|_we\b|wr_|rd_|held|wait|allowed|init|sweep|pointer|ptr|head|tail"
)
CONDITION = re.compile(r"^(end\s+)?(else\s+)?(if|case|unique\s+case|priority\s+case)\b")
ASSIGNED = re.compile(r"^(?:assign\s+|default\s*:\s*|\w+\s*:\s*)?([\w.\[\]:+ ]+?)\s*(?:<=|=)(?!=)")

# Declarations, structure and checks are never drawn
SKIP = re.compile(
    r"^(`|(import|package|endpackage|module|endmodule|localparam|parameter|typedef|"
    r"assert|assume|cover|input|output|inout|logic|wire|reg|genvar|function|"
    r"endfunction|task|endtask)\b|for\s*\(|\w+\s*:\s*assert|\.\w+\s*\()"
)
SYSTEM_TASK = re.compile(r"\$(display|error|fatal|warning|info|write)")
RESET_BRANCH = re.compile(r"^if \(!rst_n\) begin")


def test_folders(root, block):
    """RTL files listed by each unit test folder."""
    folders = {}
    for listing in sorted(root.glob(f"{block.tests}/*/files.f")):
        words = re.sub(r"(//|#).*", "", listing.read_text()).split()
        folders[listing.parent.name] = {root / word for word in words if word.endswith(".sv")}
    return folders


def unit_files(root, block):
    """Map every unit RTL file to the test folder that exercises it most closely.

    Where several folders list a file, we prefer the one named after it, then
    the one with the fewest unit files, which is the unit's own harness.
    """
    folders = test_folders(root, block)
    owners = {}
    for path in sorted(root.glob(block.sources)):
        if path.parent.name not in block.unit_folders or path.name.endswith("_pkg.sv"):
            continue
        listing = [name for name, files in folders.items() if path in files]
        if not listing:
            print(f"no test folder lists {path.relative_to(root)}, not drawn", file=sys.stderr)
            continue
        stem = path.stem.removeprefix(block.file_prefix)

        def closeness(name):
            own = sum(p.parent.name in block.unit_folders for p in folders[name])
            return (name != stem, own, name)

        owners[path] = min(listing, key=closeness)
    return owners


def code_lines(path):
    """Numbered lines that may be drawn, without comments, checks or reset values."""
    in_comment = False
    reset_indent = None
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = text.split("//")[0]
        stripped = code.strip()
        if in_comment:
            if "*/" in stripped:
                in_comment = False
            continue
        if stripped.startswith("/*"):
            in_comment = "*/" not in stripped
            continue
        indent = len(code) - len(code.lstrip())

        # Reset values are skipped because nearly all of them are rewritten
        # in the first cycle after reset, which makes such faults equivalent.
        if reset_indent is not None:
            if indent <= reset_indent and stripped.startswith("end"):
                reset_indent = None
            continue
        if RESET_BRANCH.match(stripped):
            reset_indent = indent
            continue

        if not stripped or SKIP.match(stripped) or SYSTEM_TASK.search(stripped):
            continue
        yield number, text


def mutate(text, only=None, place=1):
    """First operator of the fixed list (or the one named) that changes the line, and the new line.

    A named operator may be applied at a later match on the line than the first.
    """
    code, marker, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        if only and name != only:
            continue
        matches = list(re.finditer(pattern, code))
        if len(matches) < place:
            continue
        match = matches[place - 1]
        new = code[:match.start()] + match.expand(replacement) + code[match.end():]
        if new != code:
            return name, new + marker + comment
    return None, None


def kind_of(text, operator):
    """Control lines decide state, handshakes, counts, enables and conditions.

    A comparison, a logic operator or a flipped one-bit constant changes a
    decision, so such a fault counts as control wherever it sits.
    """
    stripped = text.split("//")[0].strip()
    if CONDITION.match(stripped) or operator in DECIDING:
        return "control"
    assigned = ASSIGNED.match(stripped)
    if assigned and CONTROL_NAME.search(assigned.group(1)):
        return "control"

    # A register stepped by a constant from its own value is a counter
    if assigned and operator in ("add-sub", "sub-add"):
        target = re.escape(assigned.group(1).strip())
        step = rf"^\s*{target}\s*[-+]\s*(\d+|\d*'[dhb][0-9a-f_]+|\w+'\(\d+\))\s*;"
        if re.match(step, stripped[assigned.end():]):
            return "control"
    return "data"


def candidates(root, block):
    """Lines that an operator changes and whose text is unique in the file.

    The run finds a row again by its text once its line has moved, so a line
    that occurs twice would leave the table at the first edit above it.
    """
    found = []
    for path, unit in unit_files(root, block).items():
        texts = [line.strip() for line in path.read_text().splitlines()]
        for number, text in code_lines(path):
            operator, new = mutate(text)
            if operator and texts.count(text.strip()) == 1:
                found.append({
                    "key": f"{path.relative_to(root)}:{number}",
                    "unit": unit,
                    "file": str(path.relative_to(root)),
                    "line": str(number),
                    "kind": kind_of(text, operator),
                    "operator": operator,
                    "old": text.strip(),
                    "new": new.strip(),
                })
    return found


def random_bytes(seed, size):
    """A fixed byte stream from the seed, SHA-256 in counter mode."""
    blocks = (hashlib.sha256(f"{seed}:{n}".encode()).digest() for n in range(size // 32 + 1))
    return b"".join(blocks)[:size]


def shuf(items, count, seed):
    """Pick count items with shuf, fed from a fixed random source."""
    if not items or count <= 0:
        return []
    with tempfile.TemporaryDirectory() as folder:
        listing = pathlib.Path(folder) / "pool.txt"
        source = pathlib.Path(folder) / "seed.bin"
        listing.write_text("\n".join(items) + "\n")
        source.write_bytes(random_bytes(seed, 1 << 20))
        out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", str(listing)],
                             capture_output=True, text=True, check=True)
    return out.stdout.split()


def chosen(pool, requests):
    """Rows at named lines, for faults in code that a draw would reach only by chance.

    The line must be a candidate that no row names yet, and the operator one of
    the fixed list.
    """
    by_key = {row["key"]: row for row in pool}
    names = [name for name, _, _ in OPERATORS]
    rows = []
    for request in requests:
        file, _, rest = request.partition(":")
        number, _, rest = rest.partition(":")
        operator, _, place = rest.partition(":")
        if place and (not operator or not place.isdigit() or int(place) < 1):
            print(f"{request}: a place on the line needs an operator and a number from 1", file=sys.stderr)
            return None
        place = int(place or 1)
        row = by_key.get(f"{file}:{number}")
        if row is None:
            print(f"{file}:{number} is not a free candidate line", file=sys.stderr)
            return None
        if operator:
            if operator not in names:
                print(f"{operator} is not on the operator list", file=sys.stderr)
                return None
            _, new = mutate(row["old"], operator, place)
            if new is None:
                print(f"{operator} does not change {file}:{number} at place {place}", file=sys.stderr)
                return None
            row = dict(row, operator=operator, new=new.strip(), kind=kind_of(row["old"], operator))
        rows.append(row)
    return rows


def retire(table, existing, names):
    """Rows leave the table only when their fault does not build or their line is gone."""
    leaving = [row for row in existing if row["id"] in names]
    unknown = set(names) - {row["id"] for row in leaving}
    if unknown:
        print(f"no rows {', '.join(sorted(unknown))} in {table.name}", file=sys.stderr)
        return 1
    staying = [row for row in leaving if row["status"] not in ("line gone", "no build")]
    if staying:
        print(f"{', '.join(row['id'] for row in staying)} did not end line gone or no build "
              f"in the last run, so they stay", file=sys.stderr)
        return 1
    fresh = not RETIRED.exists()
    with RETIRED.open("a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS[:-2] + ["reason"], lineterminator="\n",
                                extrasaction="ignore")
        if fresh:
            writer.writeheader()
        for row in leaving:
            writer.writerow(dict(row, reason=row["status"]))
    with table.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(row for row in existing if row["id"] not in names)
    print(f"{len(leaving)} rows retired, {len(existing) - len(leaving)} in {table.name}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", choices=sorted(BLOCKS), default="engine")
    parser.add_argument("--table", type=pathlib.Path, help="default: the block's own table")
    parser.add_argument("--total", type=int, default=TOTAL,
                        help="rows the table should hold, half of them control")
    parser.add_argument("--seed", help="default: the block's own seed")
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    parser.add_argument("--line", action="append", default=[], metavar="FILE:LINE[:OPERATOR[:N]]",
                        help="add a row at this candidate line instead of drawing, with the named "
                             "operator of the fixed list (at its Nth match on the line) or the "
                             "first that changes the line")
    parser.add_argument("--retire", action="append", default=[], metavar="ID",
                        help="move a row whose last run gave line gone or no build to the retired list")
    args = parser.parse_args()
    block = BLOCKS[args.block]
    args.table = args.table or block.table
    args.seed = args.seed or block.seed

    existing = []
    if args.table.exists():
        with args.table.open(newline="") as handle:
            existing = list(csv.DictReader(handle))
    retired = []
    if RETIRED.exists():
        with RETIRED.open(newline="") as handle:
            retired = list(csv.DictReader(handle))

    # A row's line number goes stale when lines above it change, so a line
    # is taken when either its number or its text matches a row.
    taken_lines = {(row["file"], row["line"]) for row in existing}
    taken_texts = {(row["file"], row["old"]) for row in existing}
    pool = [row for row in candidates(ROOT, block)
            if (row["file"], row["line"]) not in taken_lines
            and (row["file"], row["old"]) not in taken_texts]
    if args.list:
        for row in pool:
            print(f"{row['key']} {row['kind']} {row['operator']}: {row['old']}")
        print(f"{len(pool)} candidates, {sum(r['kind'] == 'control' for r in pool)} control")
        return 0

    if args.retire:
        return retire(args.table, existing, args.retire)
    chosen_ids = set()
    if CHOSEN.exists():
        with CHOSEN.open(newline="") as handle:
            chosen_ids = {row["id"] for row in csv.DictReader(handle)}

    # Later draws only add rows, and they top up each half to its share
    added = []
    if args.line:
        added = chosen(pool, args.line)
        if added is None:
            return 1
    for kind, share in () if args.line else (("control", args.total // 2),
                                               ("data", args.total - args.total // 2)):
        wanted = share - sum(row["kind"] == kind and row["id"] not in chosen_ids
                             for row in existing)
        by_key = {row["key"]: row for row in pool if row["kind"] == kind}
        picked = shuf(sorted(by_key), wanted, f"{args.seed}-{kind}")
        if len(picked) < wanted:
            print(f"only {len(picked)} {kind} lines for {wanted} rows", file=sys.stderr)
        added += [by_key[key] for key in picked]

    # Names are never reused, not even those of rows that left the table
    numbers = [int(row["id"][len(block.prefix):]) for row in existing + retired
               if row["id"].startswith(block.prefix)]
    next_id = max(numbers, default=0) + 1
    rows = list(existing)
    for row in added:
        row = {field: row.get(field, "") for field in FIELDS}
        row["id"] = f"{block.prefix}{next_id:02d}"
        row["status"] = "not run"
        rows.append(row)
        next_id += 1

    with args.table.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    if args.line:
        fresh = not CHOSEN.exists()
        with CHOSEN.open("a", newline="") as handle:
            writer = csv.writer(handle, lineterminator="\n")
            if fresh:
                writer.writerow(["id"])
            writer.writerows([row["id"]] for row in rows[len(existing):])
    print(f"{len(added)} rows added, {len(rows)} in {args.table.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
