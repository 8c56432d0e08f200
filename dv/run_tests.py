#!/usr/bin/env python3
"""Run the cocotb test folders on the simulator, or under Verilator, and sum up their results."""

import argparse
import concurrent.futures
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
KNOWN_ISSUES = [ROOT / "doc" / "known_issues.rst", ROOT / "doc" / "feed" / "known_issues.rst"]
DEFAULT_FOLDERS = ["dv/unit/*", "dv/top", "dv/feed/unit/*", "dv/feed/top"]
ASSERTION_GATE = ROOT / "dv" / "coverage" / "gft_assertion_gate.sv"
RUN_TIMEOUT_S = 1800
BUILD_TIMEOUT_S = 1800


class ListError(Exception):
    pass


def shown(path):
    path = Path(path)
    return str(path.relative_to(ROOT)) if path.is_relative_to(ROOT) else str(path)


def read_file_list(path, parents=()):
    """Flatten a file list into words with absolute paths.

    Paths in a list count from the repository root, like every tool run from
    the Makefile. Nested lists are expanded, so the simulator gets one flat list.
    """
    path = Path(path)
    if not path.is_absolute():
        path = ROOT / path
    if path in parents:
        raise ListError(f"{shown(path)} includes itself")
    if not path.is_file():
        where = f" (listed in {shown(parents[-1])})" if parents else ""
        raise ListError(f"missing file list {shown(path)}{where}")

    text = re.sub(r"/\*.*?\*/", " ", path.read_text(), flags=re.S)
    words = []
    for line in text.splitlines():
        words += shlex.split(re.sub(r"(//|#).*", "", line))

    def source(word):
        resolved = Path(word) if Path(word).is_absolute() else ROOT / word
        if not resolved.exists():
            raise ListError(f"missing {word} (listed in {shown(path)})")
        return str(resolved)

    flat = []
    missing = []
    position = 0
    while position < len(words):
        word = words[position]
        position += 1
        try:
            if word in ("-f", "-F"):
                nested = words[position]
                position += 1
                if word == "-F" and not Path(nested).is_absolute():
                    nested = str(path.parent / nested)
                flat += read_file_list(nested, parents + (path,))
            elif word in ("-v", "-y", "-I"):
                flat += [word, source(words[position])]
                position += 1
            elif word.startswith("+incdir+"):
                folders = [source(folder) for folder in word[8:].split("+") if folder]
                flat.append("+incdir+" + "+".join(folders))
            elif word.startswith(("-", "+")):
                flat.append(word)
            else:
                flat.append(source(word))
        except ListError as error:
            missing.append(str(error))
    if missing:
        raise ListError("\n".join(missing))
    return flat


def known_issue_names():
    names = set()
    for path in KNOWN_ISSUES:
        if path.is_file():
            names |= set(re.findall(r"``([\w.]+)``", path.read_text()))
    return names


@dataclass
class TestResult:
    module: str
    name: str
    passed: bool
    skipped: bool = False
    message: str = ""
    variant: str = ""

    @property
    def full_name(self):
        return f"{self.module}.{self.name}"

    @property
    def shown_name(self):
        return f"{self.full_name} [{self.variant}]" if self.variant else self.full_name


@dataclass
class FolderResult:
    folder: str
    tests: list = field(default_factory=list)
    errors: list = field(default_factory=list)
    seconds: float = 0.0


def first_line(text):
    return (text or "").strip().split("\n")[0]


def read_results(results_file):
    tree = ElementTree.parse(results_file)
    tests = []
    for case in tree.iter("testcase"):
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        tests.append(
            TestResult(
                module=case.get("classname", ""),
                name=case.get("name", ""),
                passed=failure is None,
                skipped=case.find("skipped") is not None,
                message=first_line(failure.get("message")) if failure is not None else "",
            )
        )
    return tests


class Runner:
    def __init__(self, sim_command, build, timeout):
        self.sim_command = sim_command
        self.build = build
        self.timeout = timeout
        self.binaries = {}
        self.gpi_users = ";".join(
            subprocess.run(["cocotb-config", option], capture_output=True, text=True,
                           check=True).stdout.strip()
            for option in ("--libpython", "--pygpi-entry-point")
        )

    def command(self, folder, work, files, top, seed):
        (work / "files.f").write_text("\n".join(files) + "\n")
        return self.sim_command.format(files=shlex.quote(str(work / "files.f")),
                                       top=shlex.quote(top))

    def simulate(self, folder, work, files, top, modules, test_filter=None, seed=None):
        """One simulator run; returns its exit code and the results file."""
        shutil.rmtree(work, ignore_errors=True)
        work.mkdir(parents=True)
        results = work / "results.xml"
        environment = dict(
            os.environ,
            COCOTB_TEST_MODULES=",".join(modules),
            COCOTB_TOPLEVEL=top,
            COCOTB_RESULTS_FILE=str(results),
            COCOTB_RANDOM_SEED="1",
            GPI_USERS=self.gpi_users,
            PYGPI_PYTHON_BIN=sys.executable,
            PYTHONPATH=os.pathsep.join([str(folder), str(ROOT / "dv")]),
            PYTHONPYCACHEPREFIX=str(work / "pycache"),
        )
        environment.pop("COCOTB_TESTCASE", None)
        if test_filter:
            environment["COCOTB_TEST_FILTER"] = test_filter
        else:
            environment.pop("COCOTB_TEST_FILTER", None)
        command = self.command(folder, work, files, top, seed)
        # The run gets its own process group, so that a time-out stops the
        # simulator itself and not only the shell that started it.
        with open(work / "sim.log", "w") as log:
            process = subprocess.Popen(command, shell=True, cwd=work, env=environment,
                                       stdin=subprocess.DEVNULL, stdout=log,
                                       stderr=subprocess.STDOUT, start_new_session=True)
            try:
                code = process.wait(timeout=self.timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                code = None
        return code, results

    def prepare(self, folder):
        """Check a test folder; returns its result so far, top, files and modules."""
        outcome = FolderResult(str(folder.relative_to(ROOT)))
        modules = sorted(path.stem for path in folder.glob("test_*.py"))
        top_file = folder / "toplevel.txt"
        if not modules:
            outcome.errors.append("no test_*.py module")
        if not top_file.is_file() or not top_file.read_text().split():
            outcome.errors.append("no toplevel.txt")
        if outcome.errors:
            return outcome, None, None, []
        try:
            files = read_file_list(folder / "files.f")
        except ListError as error:
            outcome.errors += str(error).splitlines()
            return outcome, None, None, []
        return outcome, top_file.read_text().split()[0], files, modules

    def run_module(self, folder, top, files, module, seed=None):
        """Run one test module; returns its tests, errors, wall time and run folder."""
        started = time.monotonic()

        def elapsed():
            return time.monotonic() - started

        # A sibling folder per seed, since a run clears its own folder first
        name = module if seed is None else f"{module}_seed_{seed}"
        work = self.build / folder.relative_to(ROOT) / name
        tests, errors = self.run_in(folder, work, files, top, module, seed)
        for test in tests:
            test.variant = "" if seed is None else f"random state, seed {seed}"
        return tests, errors, elapsed(), work

    def run_in(self, folder, work, files, top, module, seed):
        errors = []
        problem = self.ready(folder)
        if problem:
            return [], [f"{module}: {problem}"]
        code, results = self.simulate(folder, work, files, top, [module], seed=seed)
        log = work / "sim.log"
        if code is None:
            return [], [f"{module}: stopped after {self.timeout} s, see {log}"]
        try:
            tests = read_results(results)
        except (OSError, ElementTree.ParseError):
            return [], [f"{module}: no results file (exit {code}), see {log}"]
        if not tests:
            return [], [f"{module}: ran no test (exit {code}), see {log}"]

        # A failed assertion or $error leaves the results file green and only
        # shows in the exit code, so the tests that passed are run again one
        # by one to find the one it belongs to.
        if code != 0:
            suspects = [test for test in tests if test.passed]
            caught = 0
            for test in suspects:
                alone = work / "alone" / test.name
                alone_code, alone_results = self.simulate(
                    folder, alone, files, top, [module],
                    test_filter=f"^{re.escape(test.full_name)}$", seed=seed)
                try:
                    (result,) = read_results(alone_results)
                except (OSError, ElementTree.ParseError, ValueError):
                    result = TestResult(test.module, test.name, False, message="no results")
                if alone_code != 0 and result.passed:
                    result.passed = False
                    result.message = f"simulator exit {alone_code}, see {alone / 'sim.log'}"
                if not result.passed:
                    caught += 1
                    test.passed = False
                    test.message = result.message
            if not caught and all(test.passed for test in tests):
                errors.append(f"{module}: simulator exit {code}, but every test passes alone, "
                              f"see {log}")
        return tests, errors

    def ready(self, folder):
        return ""


class VerilatorRunner(Runner):
    """Builds the design of each folder once with Verilator and runs every module on it.

    The build always takes --x-initial unique, so one binary serves both the
    runs from zero (the default) and those from random initial state. The
    bound checkers are built in with their assertions, as in the simulator,
    and a small module bound to the top starts them when the first reset ends.
    """

    def __init__(self, verilator, build, timeout, coverage, build_jobs):
        super().__init__(None, build, timeout)
        self.verilator = verilator
        self.coverage = coverage
        self.build_jobs = build_jobs
        self.builds = {}
        config = {}
        for option in ("--share", "--lib-dir"):
            config[option] = subprocess.run(["cocotb-config", option], capture_output=True,
                                            text=True, check=True).stdout.strip()
        self.main_cpp = Path(config["--share"]) / "lib" / "verilator" / "verilator.cpp"
        self.cocotb_libs = config["--lib-dir"]

    def build_design(self, folder, files, top):
        """Verilate and compile one folder's design; returns an error text or ""."""
        work = self.build / folder.relative_to(ROOT) / "verilator"
        shutil.rmtree(work, ignore_errors=True)
        work.mkdir(parents=True)
        # The assertion gate is bound to the folder's top, which takes rst_n
        bind = work / "assertion_gate_bind.sv"
        bind.write_text(f"bind {top} gft_assertion_gate u_assertion_gate (.rst_n(rst_n));\n")
        (work / "files.f").write_text("\n".join(files + [str(ASSERTION_GATE), str(bind)]) + "\n")
        verilate = [
            self.verilator, "--cc", "--exe", "--vpi", "--public-flat-rw",
            "--prefix", "Vtop", "--top-module", top, "-Mdir", str(work / "obj"), "-o", top,
            "--timescale", "1ns/1ps", "--assert",
            "--x-initial", "unique", "--x-assign", "unique",
            "-Wno-fatal", "-Wno-lint", "-Wno-style",
            "-LDFLAGS", f"-Wl,-rpath,{self.cocotb_libs} -L{self.cocotb_libs} "
                        "-lcocotbvpi_verilator",
        ]
        if self.coverage:
            verilate += ["--coverage-line", "--coverage-user"]
        verilate += [str(self.main_cpp), "-f", str(work / "files.f")]
        compile_ = ["make", f"-j{self.build_jobs}", "-C", str(work / "obj"), "-f", "Vtop.mk"]
        log = work / "build.log"
        with open(log, "w") as output:
            for step in (verilate, compile_):
                output.write(shlex.join(step) + "\n")
                output.flush()
                try:
                    code = subprocess.run(step, cwd=work, stdin=subprocess.DEVNULL, stdout=output,
                                          stderr=subprocess.STDOUT,
                                          timeout=BUILD_TIMEOUT_S).returncode
                except subprocess.TimeoutExpired:
                    return f"build stopped after {BUILD_TIMEOUT_S} s, see {log}"
                if code:
                    return f"build failed (exit {code}), see {log}"
        self.binaries[folder] = work / "obj" / top
        return ""

    def start_build(self, pool, folder, files, top):
        self.builds[folder] = pool.submit(self.build_design, folder, files, top)

    def ready(self, folder):
        return self.builds[folder].result()

    def command(self, folder, work, files, top, seed):
        # Verilator takes writes from Python as inertial since 5.036, as cocotb's own runner assumes
        arguments = ["env", "COCOTB_TRUST_INERTIAL_WRITES=1", str(self.binaries[folder])]
        if self.coverage:
            arguments.append(f"+verilator+coverage+file+{work / 'coverage.dat'}")
        if seed is not None:
            arguments += ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
        return shlex.join(arguments)


def find_folders(patterns):
    folders = []
    for pattern in patterns:
        matches = sorted(ROOT.glob(pattern)) if any(c in pattern for c in "*?[") else [ROOT / pattern]
        folders += [path.resolve() for path in matches if path.is_dir()]
        if not matches and not any(c in pattern for c in "*?["):
            raise SystemExit(f"no test folder {pattern}")
    return folders


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="*", help="test folders, relative to the repository root")
    parser.add_argument("--build", default="build/test", help="build folder")
    parser.add_argument("--timeout", type=int, default=RUN_TIMEOUT_S,
                        help="wall-clock limit of one simulator run, in seconds")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--check-lists", nargs="+", metavar="LIST",
                        help="only check that every file of these lists exists")
    parser.add_argument("--verilator", metavar="COMMAND",
                        help="build and run under this Verilator instead of SIM_COMMAND")
    parser.add_argument("--coverage", action="store_true",
                        help="with --verilator, build with line and branch coverage")
    parser.add_argument("--random-state", action="append", default=[], metavar="[FOLDER=]SEEDS",
                        help="with --verilator, run every module once more from random two-state "
                             "values of every flop and RAM bit, once a seed (1,2,3); FOLDER=SEEDS "
                             "gives one folder its own seeds")
    parser.add_argument("--build-jobs", type=int, default=2,
                        help="with --verilator, compile jobs of one build")
    parser.add_argument("--module", action="append", default=[],
                        help="run only this test module (may be given more than once)")
    parser.add_argument("--summary", help="write every run and its tests to this JSON file")
    arguments = parser.parse_args()

    if arguments.check_lists:
        problems = {}
        for file_list in arguments.check_lists:
            try:
                read_file_list(file_list)
            except ListError as error:
                problems.update(dict.fromkeys(str(error).splitlines()))
        for problem in problems:
            print(problem, file=sys.stderr)
        return 1 if problems else 0

    sim_command = os.environ.get("SIM_COMMAND")
    if not sim_command and not arguments.verilator:
        print("SIM_COMMAND is not set, run the tests through make test", file=sys.stderr)
        return 2
    def seed_list(text):
        return [int(seed) for seed in text.split(",") if seed.strip()]

    seeds = []
    folder_seeds = {}
    for entry in arguments.random_state:
        if "=" in entry:
            pattern, text = entry.split("=", 1)
            for folder in find_folders([pattern]):
                folder_seeds[folder] = seed_list(text)
        else:
            seeds = seed_list(entry)
    if (seeds or folder_seeds or arguments.coverage) and not arguments.verilator:
        print("--coverage and --random-state need --verilator", file=sys.stderr)
        return 2

    build = Path(arguments.build)
    build = build if build.is_absolute() else ROOT / build
    folders = find_folders(arguments.folders or DEFAULT_FOLDERS)
    if not folders:
        print("no test folder found", file=sys.stderr)
        print("0 passed, 1 failed")
        return 1

    if arguments.verilator:
        runner = VerilatorRunner(arguments.verilator, build, arguments.timeout,
                                 arguments.coverage, arguments.build_jobs)
    else:
        runner = Runner(sim_command, build, arguments.timeout)
    runs = []
    known = known_issue_names()
    passed = failed = skipped = 0
    known_failures = []
    known_passes = []
    unknown_failures = 0

    def report(outcome):
        nonlocal passed, failed, skipped, unknown_failures
        folder_passed = sum(test.passed and not test.skipped for test in outcome.tests)
        folder_failed = sum(not test.passed for test in outcome.tests) + len(outcome.errors)
        print(f"{outcome.folder}: {folder_passed} passed, {folder_failed} failed "
              f"({outcome.seconds:.0f} s)", flush=True)
        for error in outcome.errors:
            print(f"  ERROR {error}")
            unknown_failures += 1
        for test in outcome.tests:
            is_known = test.name in known or test.full_name in known
            if test.skipped:
                print(f"  SKIP  {test.shown_name}")
                skipped += 1
            elif test.passed:
                passed += 1
                if is_known:
                    known_passes.append(f"{outcome.folder}: {test.shown_name}")
                    print(f"  PASS  {test.shown_name} (listed as a known issue)")
            else:
                print(f"  FAIL  {test.shown_name}{' (known issue)' if is_known else ''}"
                      f"{': ' + test.message if test.message else ''}")
                if is_known:
                    known_failures.append(f"{outcome.folder}: {test.shown_name}")
                else:
                    unknown_failures += 1
        failed += folder_failed

    # One simulator run per test module (and seed), all folders in one pool.
    # Builds are queued ahead of every run, so a run that waits for its build
    # never holds a worker that the build needs.
    outcomes = {}
    pending = {}
    variants = {}
    # A module named on the command line that no folder holds is an error, not an empty pass
    named = set(arguments.module)
    unmatched = named - {path.stem for folder in folders for path in folder.glob("test_*.py")}
    for module in sorted(unmatched):
        print(f"error: no folder given holds the test module {module}")
        unknown_failures += 1
        failed += 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, arguments.jobs)) as pool:
        prepared = []
        for folder in folders:
            outcome, top, files, modules = runner.prepare(folder)
            if arguments.module:
                modules = [module for module in modules if module in named]
            outcomes[folder] = outcome
            variants[folder] = [None] + folder_seeds.get(folder, seeds)
            pending[folder] = len(modules) * len(variants[folder])
            if not modules:
                report(outcome)
                continue
            prepared.append((folder, top, files, modules))

        # The top level builds and runs longest, so it is queued first
        if arguments.verilator:
            for folder, top, files, _ in reversed(prepared):
                runner.start_build(pool, folder, files, top)
        jobs = {}
        for folder, top, files, modules in reversed(prepared):
            for module in modules:
                for seed in variants[folder]:
                    job = pool.submit(runner.run_module, folder, top, files, module, seed)
                    jobs[job] = (folder, module, seed)
        for job in concurrent.futures.as_completed(jobs):
            folder, module, seed = jobs[job]
            tests, errors, seconds, work = job.result()
            runs.append({
                "folder": str(folder.relative_to(ROOT)),
                "module": module,
                "seed": seed,
                "work": str(work),
                "seconds": round(seconds, 1),
                "errors": errors,
                "tests": [{"name": test.name, "passed": test.passed, "skipped": test.skipped,
                           "message": test.message} for test in tests],
            })
            outcome = outcomes[folder]
            outcome.tests += tests
            outcome.errors += errors
            outcome.seconds = max(outcome.seconds, seconds)
            pending[folder] -= 1
            if not pending[folder]:
                report(outcome)

    if skipped:
        print(f"{skipped} skipped")
    for name in sorted(known_passes):
        print(f"known issue now passes: {name}")
    if known_failures:
        print(f"{len(known_failures)} failed as known issues, "
              f"{failed - len(known_failures)} failed otherwise")
    if arguments.summary:
        summary = Path(arguments.summary)
        summary.parent.mkdir(parents=True, exist_ok=True)
        folders_run = [str(folder.relative_to(ROOT)) for folder in folders]
        summary.write_text(json.dumps({"folders": folders_run, "runs": runs}, indent=1) + "\n")
    print(f"{passed} passed, {failed} failed")
    return 1 if unknown_failures else 0


if __name__ == "__main__":
    sys.exit(main())
