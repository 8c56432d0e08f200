#!/usr/bin/env python3
"""Merge the Verilator coverage of every test run and report each block against the target."""

import argparse
import collections
import csv
import fnmatch
import json
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = Path(__file__).resolve().parent
EXCLUSIONS = HERE / "exclusions.csv"
COVER_POINTS = HERE / "cover_points.csv"
TARGET_PERCENT = 90.0
BLOCKS = {"engine": "Engine", "feed": "Feed handler"}
KNOWN_ISSUES = {"engine": ROOT / "doc" / "known_issues.rst",
                "feed": ROOT / "doc" / "feed" / "known_issues.rst"}
DEFAULT_FOLDERS = {"engine": ["dv/unit/*", "dv/top"], "feed": ["dv/feed/unit/*", "dv/feed/top"]}
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(?P<keys>.*)' (?P<count>\d+)$")


class Failure(Exception):
    pass


def block_of(path):
    """The feed handler owns rtl/feed; the shared parts count for the engine."""
    return "feed" if path.startswith("rtl/feed/") else "engine"


def read_csv(path):
    if not path.is_file():
        raise Failure(f"missing {path.relative_to(ROOT)}")
    with open(path, newline="") as handle:
        rows = [row for row in csv.DictReader(handle)]
    return rows


# Exclusions

class Exclusion:
    def __init__(self, row, number):
        self.pattern = (row.get("Path") or "").strip().strip("`")
        self.lines = (row.get("Lines") or "").strip()
        self.reason = (row.get("Reason") or "").strip()
        self.used = 0
        if not self.pattern or not self.reason:
            raise Failure(f"exclusions.csv row {number}: a path and a reason are needed")
        self.ranges = []
        for part in filter(None, self.lines.replace(" ", "").split(",")):
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
            if not match:
                raise Failure(f"exclusions.csv row {number}: bad line range {part}")
            first = int(match.group(1))
            self.ranges.append((first, int(match.group(2) or first)))

    def covers(self, path, line):
        if not fnmatch.fnmatch(path, self.pattern):
            return False
        return not self.ranges or any(first <= line <= last for first, last in self.ranges)

    @property
    def shown(self):
        return f"{self.pattern}:{self.lines}" if self.lines else self.pattern

    @property
    def block(self):
        return block_of(self.pattern)


def read_exclusions():
    return [Exclusion(row, number) for number, row in enumerate(read_csv(EXCLUSIONS), 2)]


# Test runs

def check_runs(summary, problems):
    """Every test module of every folder ran, passed and left its coverage file.

    A failing test that the known-issues list names counts as a known failure,
    as in make test, and is printed apart.
    """
    sys.path.insert(0, str(ROOT / "dv"))
    from run_tests import known_issue_names
    known = known_issue_names()
    data = json.loads(summary.read_text())
    runs = collections.defaultdict(list)
    for run in data["runs"]:
        runs[(run["folder"], run["module"])].append(run)
    coverage_files = []
    test_count = 0
    for folder in data["folders"]:
        modules = sorted(path.stem for path in (ROOT / folder).glob("test_*.py"))
        if not modules:
            problems.append(f"{folder}: no test module")
        for module in modules:
            if not runs[(folder, module)]:
                problems.append(f"{folder}/{module}: did not run")
            for run in runs[(folder, module)]:
                label = f"{folder}/{module}" + (f" (random state, seed {run['seed']})"
                                                if run["seed"] is not None else "")
                for error in run["errors"]:
                    problems.append(f"{label}: {error}")
                if not run["tests"]:
                    problems.append(f"{label}: ran no test")
                for test in run["tests"]:
                    test_count += 1
                    listed = test["name"] in known or f"{module}.{test['name']}" in known
                    if not test["passed"] and not test["skipped"] and listed:
                        print(f"KNOWN {label}: {test['name']} failed, a known issue")
                    elif not test["passed"] or test["skipped"]:
                        state = "skipped" if test["skipped"] else "failed"
                        problems.append(f"{label}: {test['name']} {state} {test['message']}")
                coverage = Path(run["work"]) / "coverage.dat"
                if coverage.is_file():
                    coverage_files.append(coverage)
                else:
                    problems.append(f"{label}: no coverage file {coverage}")
    return coverage_files, test_count, data["folders"]


# Coverage data

def parse_coverage(path, problems):
    points = []
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if number == 1 and text == HEADER:
            continue
        match = POINT.match(text)
        if not match:
            problems.append(f"{path}:{number}: unparsed line")
            continue
        keys = {}
        for field in match.group("keys").split("\x01")[1:]:
            key, _, value = field.partition("\x02")
            keys[key] = value
        if not {"f", "l", "t"} <= keys.keys():
            problems.append(f"{path}:{number}: point without file, line or type")
            continue
        points.append((keys, int(match.group("count"))))
    return points


def line_span(keys):
    lines = set()
    spec = keys.get("S", "")
    for part in filter(None, spec.split(",")):
        first, _, last = part.partition("-")
        if first.isdigit() and (not last or last.isdigit()):
            lines.update(range(int(first), int(last or first) + 1))
    return lines or {int(keys["l"])}


def shown_path(name):
    path = Path(name)
    if path.is_absolute() and path.is_relative_to(ROOT):
        return str(path.relative_to(ROOT))
    return name


def unit_of(path):
    return Path(path).stem


def measure(points, exclusions):
    """Fold the points of all runs and instances into lines and branches per file.

    Cover properties of the checkers come back apart, by checker and label.
    """
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    excluded = collections.Counter()
    covers = collections.Counter()
    for keys, count in points:
        path = shown_path(keys["f"])
        if not path.startswith("rtl/"):
            continue
        if keys["t"] == "user" and keys.get("page", "").startswith("v_user/"):
            # A parameterized module's page carries a suffix such as __C200
            module = keys["page"].removeprefix("v_user/").split("__")[0]
            covers[(module, keys.get("o", ""))] += count
            continue
        if keys["t"] not in ("line", "branch"):
            continue
        rule = next((rule for rule in exclusions if rule.covers(path, int(keys["l"]))), None)
        if rule:
            rule.used += 1
            excluded[path] += 1
            continue
        for line in line_span(keys):
            lines[(path, line)] += count
        if keys["t"] == "branch":
            branches[(path, int(keys["l"]), keys.get("n", ""), keys.get("o", ""))] += count
    return lines, branches, excluded, covers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def table(lines, branches):
    per_unit = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in lines.items():
        per_unit[path][1] += 1
        per_unit[path][0] += count > 0
    for (path, *_), count in branches.items():
        per_unit[path][3] += 1
        per_unit[path][2] += count > 0
    return per_unit


def cover_point_report(folders, summary, covers, problems):
    """Join the cover points of the test plan with the hits written by each run.

    A row names a test module and a point that the test counts, or a checker
    module and the label of one of its cover properties. A test module whose
    name stands in more than one test folder is named with its folder
    (dv/top/test_random), and only runs of that folder count for it.
    """
    rows = read_csv(COVER_POINTS)
    hits = collections.Counter(covers)
    checkers = {checker for checker, _ in covers}
    data = json.loads(summary.read_text())
    for run in data["runs"]:
        if run["seed"] is not None:
            continue
        for found in Path(run["work"]).glob("*cover_points.json"):
            for name, count in json.loads(found.read_text()).items():
                hits[(f"{run['folder']}/{run['module']}", name)] += count
    test_folders = collections.defaultdict(set)
    for path in (ROOT / "dv").rglob("test_*.py"):
        test_folders[path.stem].add(str(path.parent.relative_to(ROOT)))
    listed = set()
    report = []
    for number, row in enumerate(rows, 2):
        name = (row.get("Cover point") or "").strip()
        module = (row.get("Module") or "").strip()
        if not name or not module:
            problems.append(f"cover_points.csv row {number}: a module and a name are needed")
            continue
        if (module, name) in listed:
            problems.append(f"cover_points.csv row {number}: {name} listed twice")
        listed.add((module, name))
        if module.startswith("gft_"):
            block = "feed" if module.startswith("gft_feed") else "engine"
            report.append((module, name, hits[(module, name)], module in checkers, block))
            continue
        folder, _, stem = module.rpartition("/")
        homes = sorted(home for home in test_folders[stem] if not folder or home == folder)
        if len(homes) != 1:
            where = f"in {len(homes)} test folders ({', '.join(homes)}), name its folder" \
                if homes else "not found"
            problems.append(f"cover_points.csv row {number}: test module {module} {where}")
            continue
        key = f"{homes[0]}/{stem}"
        ran = any(f"{run['folder']}/{run['module']}" == key for run in data["runs"])
        report.append((module, name, hits[(key, name)], ran, folder_block(homes[0])))
    return report


def listed_points(block):
    """Names in double backquotes in the block's known-issues list."""
    path = KNOWN_ISSUES[block]
    if not path.is_file():
        raise Failure(f"missing {path.relative_to(ROOT)}")
    return set(re.findall(r"``([^`]+)``", path.read_text()))


def folder_block(folder):
    return "feed" if folder.startswith("dv/feed/") else "engine"


def full_run(block, folders):
    """Every test folder of the block ran, as in make coverage without TESTS."""
    expected = set()
    for pattern in DEFAULT_FOLDERS[block]:
        expected |= {str(path.relative_to(ROOT)) for path in ROOT.glob(pattern) if path.is_dir()}
    return expected <= set(folders)


def judge_cover_points(cover_points, judged, known, folders, problems):
    """Print every point. A missed one fails unless its block's known issues name it,
    as ``name`` or ``module: name``.

    A point whose test did not run fails in a run of all the block's folders. In a
    run of some folders only, it is printed as not run and not judged.
    """
    complete = {block: full_run(block, folders) for block in judged}
    missed = [row for row in cover_points if not row[2]]
    print(f"\nCover points: {len(cover_points) - len(missed)} of {len(cover_points)} hit")
    not_judged = 0
    for module, name, count, ran, block in cover_points:
        if count:
            state = f"{count} hits"
        elif block not in judged or (not ran and not complete[block]):
            state = "MISSED, not judged" if ran else "not run, not judged"
            not_judged += 1
        elif name in known[block] or f"{module}: {name}" in known[block]:
            state = "MISSED, a known issue"
        else:
            state = "MISSED" if ran else "MISSED (test not run)"
            problems.append(f"cover point {name} of {module} missed and not in the known issues")
        print(f"  {module:34} {name:40} {state}")
    if not_judged:
        print(f"  {not_judged} points of blocks or tests outside this run not judged")
    return len(cover_points) - not_judged


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/coverage", help="coverage build folder")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--block", action="append", choices=sorted(BLOCKS),
                        help="judge only this block (may be given twice; default every block "
                             "with a test folder in the run)")
    arguments = parser.parse_args()
    judged = arguments.block or list(BLOCKS)

    build = Path(arguments.build)
    build = build if build.is_absolute() else ROOT / build
    summary = build / "summary.json"
    problems = []
    try:
        if not summary.is_file():
            raise Failure(f"no run summary {summary}")
        exclusions = read_exclusions()
        coverage_files, test_count, folders = check_runs(summary, problems)
        if not arguments.block:
            judged = [block for block in BLOCKS if any(folder_block(f) == block for f in folders)]
        if not coverage_files:
            raise Failure("no coverage file")

        # Merge with the tool, then read the merged file
        merged = build / "merged.dat"
        merge = [arguments.verilator_coverage, "--write", str(merged)]
        subprocess.run(merge + [str(path) for path in coverage_files], check=True,
                       stdout=subprocess.DEVNULL)
        annotated = build / "annotated"
        subprocess.run([arguments.verilator_coverage, "--annotate", str(annotated),
                        "--annotate-min", "1", str(merged)], check=True,
                       stdout=subprocess.DEVNULL)
        points = parse_coverage(merged, problems)
        lines, branches, excluded, covers = measure(points, exclusions)
        cover_points = cover_point_report(folders, summary, covers, problems)
        known = {block: listed_points(block) for block in judged}
    except (Failure, OSError, ValueError, subprocess.CalledProcessError) as error:
        print(f"FAIL {error}")
        print("coverage: 0 passed, 1 failed")
        return 1

    per_unit = table(lines, branches)
    print(f"{'Unit':28} {'Lines':>15} {'Branches':>15}")
    for path in sorted(per_unit, key=lambda name: (str(Path(name).parent), name)):
        line_hit, line_all, branch_hit, branch_all = per_unit[path]
        print(f"{unit_of(path):28} {line_hit:5}/{line_all:<5} {percent(line_hit, line_all):5.1f}% "
              f"{branch_hit:5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f}%")
    areas = collections.defaultdict(lambda: [0, 0, 0, 0])
    for path, values in per_unit.items():
        for index, value in enumerate(values):
            areas[str(Path(path).parent)][index] += value
    for area in sorted(areas):
        line_hit, line_all, branch_hit, branch_all = areas[area]
        print(f"{area + '/':28} {line_hit:5}/{line_all:<5} {percent(line_hit, line_all):5.1f}% "
              f"{branch_hit:5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f}%")
    totals = {}
    for block, title in BLOCKS.items():
        values = [sum(counts[index] for path, counts in per_unit.items() if block_of(path) == block)
                  for index in range(4)]
        line_hit, line_all, branch_hit, branch_all = values
        totals[block] = (percent(line_hit, line_all), percent(branch_hit, branch_all), line_all)
        print(f"{title:28} {line_hit:5}/{line_all:<5} {totals[block][0]:5.1f}% "
              f"{branch_hit:5}/{branch_all:<5} {totals[block][1]:5.1f}%"
              f"{'' if block in judged else '  (not judged)'}")

    print(f"\nExclusions ({sum(excluded.values())} points):")
    for rule in exclusions:
        print(f"  {rule.shown}: {rule.used} points, {rule.reason}")
        if not rule.used and rule.block in judged:
            problems.append(f"exclusion {rule.shown} matches no coverage point")

    points_judged = judge_cover_points(cover_points, judged, known, folders, problems)

    # Missed lines and branches, for finding tests to add
    with open(build / "missed.txt", "w") as report:
        for (path, line), count in sorted(lines.items()):
            if not count:
                report.write(f"line {path}:{line}\n")
        for (path, line, column, kind), count in sorted(branches.items()):
            if not count:
                report.write(f"branch {path}:{line}:{column} {kind}\n")

    print(f"\n{test_count} test runs, {len(set(coverage_files))} coverage files, "
          f"missed lines and branches in {(build / 'missed.txt').relative_to(ROOT)}")
    # An empty block would pass on nothing, so it fails
    for block in judged:
        line_percent, branch_percent, line_all = totals[block]
        title = BLOCKS[block].lower()
        if not line_all:
            problems.append(f"no line of the {title} was measured")
        for target, value in (("line", line_percent), ("branch", branch_percent)):
            if value < TARGET_PERCENT:
                problems.append(f"{title} {target} coverage {value:.1f}% is below "
                                f"{TARGET_PERCENT:.0f}%")
    for problem in problems:
        print(f"FAIL {problem}")
    for block in judged:
        line_percent, branch_percent, _ = totals[block]
        print(f"{BLOCKS[block].lower()}: line {line_percent:.1f}%, branch {branch_percent:.1f}%, "
              f"target {TARGET_PERCENT:.0f}%")
    print(f"coverage {'FAILED' if problems else 'passed'}")
    # Test runs, two targets per block and the judged cover points, each a check
    checks = test_count + 2 * len(judged) + points_judged
    print(f"coverage: {max(0, checks - len(problems))} passed, {len(problems)} failed")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
