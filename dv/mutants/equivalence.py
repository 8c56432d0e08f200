#!/usr/bin/env python3
"""Prove surviving mutants equivalent to the original line with eqy, by induction."""
import argparse
import csv
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
# Table and unit test folders of each block
BLOCKS = {
    "engine": (ROOT / "dv" / "mutants" / "mutants.csv", ROOT / "dv" / "unit"),
    "feed": (ROOT / "dv" / "mutants" / "feed_mutants.csv", ROOT / "dv" / "feed" / "unit"),
}
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import read_file_list  # noqa: E402

MACROS = ["fakeram7_256x256", "fakeregfile_128x64"]
DEPTH = 4
TIMEOUT_S = 3600


def design_files(tests, unit):
    """The unit's RTL without checkers and testbench files; macro models are read as black boxes."""
    files = []
    for word in read_file_list(tests / unit / "files.f"):
        path = Path(word)
        if path.suffix not in (".sv", ".v") or not path.is_relative_to(ROOT / "rtl"):
            continue
        if "checkers" in path.parts:
            continue
        files.append(path)
    return files


def top_module(path):
    match = re.search(r"^\s*module\s+(\w+)", path.read_text(), flags=re.M)
    if not match:
        raise SystemExit(f"no module in {path}")
    return match.group(1)


def read_command(files, top):
    blackboxes = " ".join(f"--blackboxed-module {name}" for name in MACROS)
    names = " ".join(str(path) for path in files)
    return f"read_slang {blackboxes} --top {top} {names}\nprep -top {top}\n"


def prove(row, tests, work, jobs):
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    files = design_files(tests, row["unit"])
    target = ROOT / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) != 1:
        return f"{row['id']}: line gone from {row['file']}", False
    number = matches[0]
    original = lines[number]
    lines[number] = original[:len(original) - len(original.lstrip())] + row["new"] + "\n"
    mutated = work / target.name
    mutated.write_text("".join(lines))
    gate_files = [mutated if path == target else path for path in files]
    top = top_module(target)

    config = work / "mutant.eqy"
    config.write_text(
        "[gold]\n" + read_command(files, top)
        + "\n[gate]\n" + read_command(gate_files, top)
        + f"\n[strategy induction]\nuse sat\ndepth {DEPTH}\n"
        + f"\n[strategy memories]\nuse sby\ndepth {DEPTH}\nengine smtbmc bitwuzla\n")
    try:
        result = subprocess.run(["eqy", "-j", str(jobs), "-f", str(config), "-d", str(work / "eqy")], cwd=work,
                                capture_output=True, text=True, timeout=TIMEOUT_S)
        log = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired:
        return f"{row['id']}: eqy did not finish in {TIMEOUT_S} s", False
    (work / "eqy.log").write_text(log)
    proved = code == 0 and "Successfully proved designs equivalent" in log
    verdict = "equivalent" if proved else "not proved"
    return f"{row['id']}: {verdict} ({top}, line {number + 1}, see {work / 'eqy.log'})", proved


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="+", help="table rows to prove, such as M20")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="engine")
    parser.add_argument("--build", default=str(ROOT / "build" / "equivalence"))
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    table_path, tests = BLOCKS[args.block]
    with open(table_path, newline="") as table:
        rows = {row["id"]: row for row in csv.DictReader(table)}
    failed = 0
    for name in args.ids:
        if name not in rows:
            print(f"{name}: no such row")
            failed += 1
            continue
        message, proved = prove(rows[name], tests, Path(args.build).resolve() / name, args.jobs)
        print(message)
        failed += not proved
    print(f"{len(args.ids) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
