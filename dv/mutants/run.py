#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the repository and run its unit's tests."""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
# Table, unit test folders and known-issues list of each block
BLOCKS = {
    "engine": (ROOT / "dv" / "mutants" / "mutants.csv", "dv/unit",
               ROOT / "doc" / "known_issues.rst"),
    "feed": (ROOT / "dv" / "mutants" / "feed_mutants.csv", "dv/feed/unit",
             ROOT / "doc" / "feed" / "known_issues.rst"),
}
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status"]
MAX_WAIVED = 2
MUTANT_TIMEOUT_S = 480
SLOWDOWN = 3
SLOWDOWN_MARGIN_S = 60
POLL_S = 1.0

# Lines that cocotb's regression manager writes as each test starts and ends
RUNNING = re.compile(r"cocotb\.regression\s+running (\S+) \(")
FINISHED = re.compile(r"cocotb\.regression\s+(\S+) (passed|failed)")
# Checker messages of this project start with the module name
CHECKER_MESSAGE = re.compile(r"\bgft_\w+: ")
FOLDER_FAIL = re.compile(r"^\s+FAIL\s+(\S+?)(:| \(known issue\)|$)")
FOLDER_ERROR = re.compile(r"^\s+ERROR (.*)")


def known_issue_names(known_issues):
    if not known_issues.is_file():
        return set()
    return set(re.findall(r"``([\w.]+)``", known_issues.read_text()))


def copy_repository(source, target):
    def ignored(folder, names):
        skip = {"__pycache__", ".git"}
        if Path(folder).resolve() == ROOT:
            skip |= {"build"}
        return [name for name in names if name in skip]

    shutil.copytree(source, target, ignore=ignored, symlinks=True)


def stop(process):
    """End the make run and every simulator below it."""
    try:
        os.killpg(process.pid, signal.SIGTERM)
        process.wait(timeout=10)
    except ProcessLookupError:
        return
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()


class Run:
    """One `make test` of a unit folder in a repository copy, watched while it runs."""

    def __init__(self, name, unit, tests, work):
        self.name = name
        self.unit = unit
        self.folder = f"{tests}/{unit}"
        self.work = work
        self.repository = work / "repo"
        self.build = work / "build"
        self.folder_build = self.build / "test" / self.folder
        self.log = work / "make.log"
        self.process = None
        self.done = threading.Event()
        self.seconds = 0.0
        self.timed_out = False

        # Baseline results, filled in when the unmutated run ends
        self.failures = set()
        self.unlisted = []
        self.errors = ["did not run"]
        self.usable = False
        self.check_fired_unmutated = False
        self.final_progress = {}

    def start(self):
        # One simulator per run, so that the campaign's workers alone set the
        # load. A folder's modules in parallel under every worker overloaded
        # the machine and pushed slow kills past the wall-clock limit.
        command = ["make", "--no-print-directory", "-C", str(self.repository), "test",
                   f"TESTS={self.folder} --jobs 1", f"BUILD={self.build}"]
        self.started = time.monotonic()
        with open(self.log, "w") as log:
            self.process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                            stdin=subprocess.DEVNULL, start_new_session=True)

    def finished(self):
        return self.process.poll() is not None

    def finish(self, timed_out=False):
        if not self.finished():
            stop(self.process)
        self.timed_out = timed_out
        self.seconds = time.monotonic() - self.started

    def logs(self, name):
        """Files of one name that the test runner wrote for the folder, reruns left out."""
        if not self.folder_build.is_dir():
            return []
        return sorted(path for path in self.folder_build.rglob(name)
                      if "alone" not in path.relative_to(self.folder_build).parts)

    def sim_log(self):
        text = []
        for path in self.logs("sim.log"):
            try:
                text.append(path.read_text(errors="replace"))
            except OSError:
                pass
        return "\n".join(text)

    def progress(self):
        """Per test so far: whether it ended, whether it passed, whether a check fired."""
        tests = {}
        current = None
        for line in self.sim_log().splitlines():
            running = RUNNING.search(line)
            finished = FINISHED.search(line)
            if running:
                current = tests.setdefault(running.group(1), {"ended": False, "passed": None,
                                                              "fired": False})
            elif finished and finished.group(1) in tests:
                tests[finished.group(1)].update(ended=True, passed=finished.group(2) == "passed")
                current = None
            elif current is not None and CHECKER_MESSAGE.search(line):
                current["fired"] = True
        return tests

    def check_fired(self):
        """A simulator run exited non-zero with results written, so a check fired.

        The test runner then reruns the tests alone, each in a folder of its own.
        """
        return self.folder_build.is_dir() and any(
            path.is_dir() for path in self.folder_build.rglob("alone"))

    def summary(self):
        """Failed tests, folder errors and whether the simulator started, from the log."""
        failed = []
        errors = []
        for line in self.log.read_text(errors="replace").splitlines():
            fail = FOLDER_FAIL.match(line)
            error = FOLDER_ERROR.match(line)
            if fail:
                failed.append((fail.group(1), "known issue" in line))
            elif error:
                errors.append(error.group(1))
        started = bool(RUNNING.search(self.sim_log()))
        tests = 0
        for results in self.logs("results.xml"):
            try:
                tests += sum(1 for _ in ElementTree.parse(results).iter("testcase"))
            except ElementTree.ParseError:
                pass
        return failed, errors, started, tests


class Campaign:
    def __init__(self, rows, tests, known_issues, build, jobs, timeout, keep):
        self.rows = rows
        self.tests = tests
        self.build = build
        self.jobs = jobs
        self.timeout = timeout
        self.keep = keep
        self.known = known_issue_names(known_issues)
        self.baselines = {}
        self.snapshot = build / "snapshot"

    def workspace(self, name):
        return Path(tempfile.mkdtemp(prefix=f"{name}-", dir=self.build))

    def limit(self, run):
        """Wall-clock limit of a run, tightened for a mutant once its baseline is done.

        A fault that makes the tests run several times longer than unmutated
        has hung them, so we stop it there rather than at the fixed limit.
        """
        base = self.baselines.get(run.unit)
        if run is base or base is None or not base.done.is_set() or not base.usable:
            return self.timeout
        return min(self.timeout, SLOWDOWN * base.seconds + SLOWDOWN_MARGIN_S)

    def watch(self, run, verdict):
        """Poll a run until verdict() decides it or make ends or time runs out."""
        while True:
            decided = verdict(run)
            if decided:
                run.finish()
                return decided
            if run.finished():
                run.finish()
                return None
            if time.monotonic() - run.started > self.limit(run):
                run.finish(timed_out=True)
                return None
            time.sleep(POLL_S)

    def baseline(self, unit):
        """Unmutated run of a unit folder, for the tests that already fail."""
        run = self.baselines[unit]
        try:
            copy_repository(self.snapshot, run.repository)
            run.start()
            self.watch(run, lambda _: None)
            failed, errors, started, tests = run.summary()
            run.failures = {name for name, _ in failed}
            run.unlisted = sorted(name for name, known in failed if not known)
            run.errors = errors
            run.usable = started and tests > 0 and not errors and not run.timed_out
            run.check_fired_unmutated = run.check_fired()
            run.final_progress = run.progress()
        except OSError as error:
            run.errors = [str(error)]
        finally:
            run.done.set()
        if not self.keep:
            shutil.rmtree(run.work, ignore_errors=True)
        return run

    def clean_in_baseline(self, unit, test):
        """True when the test passes unmutated with no checker message, None while unknown."""
        base = self.baselines[unit]
        finished = base.done.is_set()
        seen = (base.final_progress if finished else base.progress()).get(test)
        if seen is None or not seen["ended"]:
            return (test not in base.failures) if finished else None
        return seen["passed"] and not seen["fired"] and test not in base.failures

    def is_known(self, test):
        return test in self.known or test.split(".")[-1] in self.known

    def mutant(self, row):
        try:
            return self.apply_and_run(row)
        except OSError as error:
            return "error", str(error), 0.0

    def apply_and_run(self, row):
        unit = row["unit"]
        run = Run(row["id"], unit, self.tests, self.workspace(row["id"]))
        copy_repository(self.snapshot, run.repository)
        path = run.repository / row["file"]
        lines = path.read_text().splitlines(keepends=True)
        number = int(row["line"])

        # A line that moved keeps its row when its text is still unique
        if number > len(lines) or lines[number - 1].strip() != row["old"]:
            matches = [n for n, text in enumerate(lines, start=1) if text.strip() == row["old"]]
            if len(matches) != 1:
                shutil.rmtree(run.work, ignore_errors=True)
                return "line gone", "", 0.0
            number = matches[0]
            row["line"] = str(number)
        original = lines[number - 1]
        indent = original[:len(original) - len(original.lstrip())]
        lines[number - 1] = indent + row["new"] + "\n"
        path.write_text("".join(lines))

        run.start()
        killer = self.watch(run, self.early_kill)
        base = self.baselines[unit]
        base.done.wait()
        if killer:
            outcome = ("killed", killer)
        elif run.timed_out:
            outcome = ("timeout", "")
        else:
            outcome = self.judge(run, base)
        if not self.keep:
            shutil.rmtree(run.work, ignore_errors=True)
        return (*outcome, run.seconds)

    def early_kill(self, run):
        """A test that is clean unmutated has failed or fired a check, so stop now."""
        base = self.baselines[run.unit]
        for test, seen in run.progress().items():
            failed = seen["ended"] and not seen["passed"]
            if not (failed or seen["fired"]) or self.is_known(test):
                continue
            verdict = self.clean_in_baseline(run.unit, test)
            while verdict is None:
                base.done.wait(POLL_S)
                verdict = self.clean_in_baseline(run.unit, test)
            if verdict:
                return test if failed else f"{test} (assertion)"
        if run.check_fired():
            base.done.wait()
            if not base.check_fired_unmutated:
                return "folder run (assertion)"
        return None

    def judge(self, run, base):
        failed, errors, started, tests = run.summary()
        new_failures = [name for name, known in failed if not known and name not in base.failures]
        if new_failures:
            return "killed", new_failures[0]
        if not started:
            return "no build", ""
        if errors or tests == 0:
            return "error", errors[0] if errors else "no test ran"
        return "survived", ""

    def run(self):
        """Baselines first, then mutants, on one queue of as many workers as jobs.

        A mutant can wait for its unit's baseline, and every baseline leaves
        the queue before any mutant does, so this cannot deadlock.
        """
        shutil.rmtree(self.snapshot, ignore_errors=True)
        copy_repository(ROOT, self.snapshot)
        units = sorted({row["unit"] for row in self.rows},
                       key=lambda unit: -sum(row["unit"] == unit for row in self.rows))
        for unit in units:
            self.baselines[unit] = Run(f"baseline-{unit}", unit, self.tests,
                                       self.workspace(f"baseline-{unit}"))
        outcomes = {}
        with concurrent.futures.ThreadPoolExecutor(max_workers=self.jobs) as pool:
            base_jobs = {unit: pool.submit(self.baseline, unit) for unit in units}
            mutant_jobs = {pool.submit(self.mutant, row): row for row in self.rows}
            for job in concurrent.futures.as_completed(mutant_jobs):
                row = mutant_jobs[job]
                outcomes[row["id"]] = job.result()
                status, test, seconds = outcomes[row["id"]]
                print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}: "
                      f"{status}{' by ' + test if test else ''} ({seconds:.0f} s)", flush=True)
            bases = {unit: job.result() for unit, job in base_jobs.items()}
        if not self.keep:
            shutil.rmtree(self.snapshot, ignore_errors=True)
        return outcomes, bases


def read_table(path):
    with path.open(newline="") as handle:
        return list(csv.DictReader(handle))


def write_table(path, rows):
    with path.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="*", help="unit test folders whose rows run (default all)")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="engine")
    parser.add_argument("--table", type=Path, help="default: the block's own table")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=MUTANT_TIMEOUT_S,
                        help="wall-clock limit of one mutant run, in seconds")
    parser.add_argument("--keep", action="store_true", help="keep the repository copies")
    args = parser.parse_args()

    started = time.monotonic()
    default_table, tests, known_issues = BLOCKS[args.block]
    args.table = args.table or default_table
    if not args.table.is_file():
        print(f"no mutant table {args.table}", file=sys.stderr)
        print("0 passed, 1 failed")
        return 1
    table = read_table(args.table)
    unknown = set(args.units) - {row["unit"] for row in table}
    if unknown:
        print(f"no rows for {', '.join(sorted(unknown))}", file=sys.stderr)
        return 2
    rows = [row for row in table if not args.units or row["unit"] in args.units]
    if not rows:
        print("no mutant to run", file=sys.stderr)
        print("0 passed, 1 failed")
        return 1
    args.build = args.build.resolve()
    args.build.mkdir(parents=True, exist_ok=True)

    campaign = Campaign(rows, tests, known_issues, args.build, args.jobs, args.timeout, args.keep)
    outcomes, bases = campaign.run()

    # A unit whose tests do not run unmutated gives no verdict on its rows.
    # Where some of them only fail, kills by the others still count.
    broken = set()
    for unit, base in sorted(bases.items()):
        if not base.usable:
            reason = base.errors[0] if base.errors else "timed out"
            print(f"{unit}: unit tests do not run unmutated ({reason}), its rows are not judged")
            broken.add(unit)
        elif base.unlisted:
            print(f"{unit}: {', '.join(base.unlisted)} fails unmutated and is not a known issue")
    failing_units = {unit for unit, base in bases.items() if base.unlisted}

    kept = []
    counts = {}
    failures = 0
    unkilled = 0
    for row in table:
        if row["id"] not in outcomes:
            kept.append(row)
            continue
        status, test, _ = outcomes[row["id"]]
        if row["unit"] in broken:
            status = "not judged"
        counts[status] = counts.get(status, 0) + 1
        unkilled += status != "killed"
        if status == "not judged":
            kept.append(row)
            continue
        if status == "survived" and row["status"].startswith(("waived:", "equivalent:")):
            status = row["status"]
        elif status == "survived" and campaign.is_known(row["id"]):
            status = "survived, known issue"
        elif status in ("survived", "timeout", "error", "line gone", "no build"):
            failures += 1
        row["status"] = status
        row["test"] = test
        kept.append(row)
    write_table(args.table, kept)

    for unit in sorted({row["unit"] for row in rows}):
        shares = [outcomes[row["id"]][0] for row in rows if row["unit"] == unit]
        print(f"{unit}: " + ", ".join(f"{shares.count(status)} {status}"
                                        for status in sorted(set(shares))))
    print(", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    print(f"run time {time.monotonic() - started:.0f} s")
    # A row that no longer applies stays until it is moved to its code or retired
    for row in kept:
        if row["id"] in outcomes and row["status"] in ("line gone", "no build"):
            print(f"{row['id']} {row['file']}: {row['status']}, re-target the row at the same fault "
                  f"or retire it with draw.py --retire")
    waived = [row["id"] for row in kept if row["status"].startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        print(f"{len(waived)} rows are waived ({', '.join(waived)}), at most {MAX_WAIVED} may be")
        failures += 1
    # Killed rows and rows proved equivalent or waived pass; every other row fails
    excused = sum(1 for row in kept
                  if row["id"] in outcomes and row["status"].startswith(("waived:", "equivalent:")))
    print(f"{counts.get('killed', 0) + excused} passed, {unkilled - excused} failed")
    return 1 if failures or broken or failing_units else 0


if __name__ == "__main__":
    sys.exit(main())
