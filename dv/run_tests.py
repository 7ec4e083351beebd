#!/usr/bin/env python3
"""Test runner"""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import os
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TARGETS = {
    "sv": "sim-sv",
    "sv-verilator": "sim-sv-verilator",
    "cocotb": "sim-cocotb-tb",
    "cocotb-verilator": "sim-cocotb-verilator",
    "cocotb-random-init": "sim-cocotb-random-init",
    "pytest": "py-test",
}
COCOTB_KINDS = {"cocotb", "cocotb-verilator", "cocotb-random-init"}

# Kinds whose testbench is built once per run and shared by every test of the same top and file
# list. The simulator keeps no compile of a random-init run, so each of those still compiles alone.
BUILD_TARGETS = {
    "cocotb": "sim-cocotb-tb-build",
    "cocotb-verilator": "sim-cocotb-verilator-build",
}
DEFAULT_TIMEOUT = 900

# Output folder of a run, and make variables added to every build and test command
OUT_DIR = ROOT / "build"
MAKE_VARS = []


def results_file():
    """Verdict of each test at the last run here, with what it ran on, for --reuse."""
    return OUT_DIR / "test-results.tsv"


def times_file():
    """Seconds each test and shared build took at its last run here, for the order of the next run."""
    return OUT_DIR / "test-times.tsv"


@dataclass
class Test:
    name: str
    kind: str
    files: str
    top: str
    seed: int
    options: dict = field(default_factory=dict)
    known_issue: str = ""


@dataclass
class Result:
    test: Test
    passed: bool
    reason: str
    seconds: float
    log: Path


@dataclass
class Build:
    kind: str
    files: str
    top: str
    seed: int
    folder: Path
    timeout: int = DEFAULT_TIMEOUT
    passed: bool = False
    reason: str = ""
    seconds: float = 0.0
    done: bool = False
    lock: threading.Lock = field(default_factory=threading.Lock)

    @property
    def log(self):
        return self.folder / "build.log"


def parse_list(path):
    """Read the test list and collect every line that does not parse."""
    tests = []
    errors = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        known_issue = ""
        if "known-issue:" in text:
            text, known_issue = (part.strip() for part in text.split("known-issue:", 1))
            if not known_issue:
                errors.append(f"{path}:{number}: known-issue needs a reason")
                continue
        words = shlex.split(text)
        if len(words) < 5:
            errors.append(f"{path}:{number}: expected name, kind, files, top and seed")
            continue
        name, kind, files, top, seed = words[:5]
        options = {}
        for word in words[5:]:
            key, equals, value = word.partition("=")
            if not equals or not value:
                errors.append(f"{path}:{number}: option '{word}' is not key=value")
            options[key] = value
        if kind not in TARGETS:
            errors.append(f"{path}:{number}: unknown kind '{kind}'")
        if not seed.isdigit():
            errors.append(f"{path}:{number}: seed '{seed}' is not a number")
            continue
        if kind in COCOTB_KINDS and "module" not in options:
            errors.append(f"{path}:{number}: a cocotb test needs module=PATH")
        for key in ("timeout", "cost"):
            if key in options and not options[key].isdigit():
                errors.append(f"{path}:{number}: {key} '{options[key]}' is not a number of seconds")
                options.pop(key)
        unknown = set(options) - {"module", "timeout", "testcase", "cost"}
        if unknown:
            errors.append(f"{path}:{number}: unknown options {sorted(unknown)}")
        if any(test.name == name for test in tests):
            errors.append(f"{path}:{number}: test '{name}' listed twice")
        tests.append(Test(name, kind, files, top, int(seed), options, known_issue))
    return tests, errors


def read_cocotb_results(path):
    """Return None when every test case passed, else the reason."""
    if not path.is_file():
        return "no results file"
    try:
        tree = ElementTree.parse(path)
    except ElementTree.ParseError as error:
        return f"results file does not parse ({error})"
    cases = list(tree.getroot().iter("testcase"))
    if not cases:
        return "results file holds no test case"
    bad = []
    for case in cases:
        for outcome in ("failure", "error", "skipped"):
            if case.find(outcome) is not None:
                bad.append(f"{case.get('name')} {outcome}")
    if bad:
        return f"{len(bad)} of {len(cases)} cases: " + ", ".join(bad)
    return None


def run_command(command, log, timeout):
    """Run a make command into a log; return its exit code, or None after a time-out."""
    with log.open("a") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        process = subprocess.Popen(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # Stop the simulator too, not only make
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def source_digest():
    """Digest of the files that the tests read, so that a recorded pass is only reused on the same tree."""
    digest = hashlib.sha1()
    paths = [ROOT / "Makefile"] + sorted(path for folder in ("rtl", "dv", "syn", "tools")
                                         for path in (ROOT / folder).rglob("*")
                                         if path.is_file() and "__pycache__" not in path.parts)
    for path in paths:
        digest.update(str(path.relative_to(ROOT)).encode() + b"\0" + path.read_bytes() + b"\0")
    return digest.hexdigest()


def run_key(test):
    """What a test runs: a pass of another list's test with the same key counts for it."""
    return "\0".join([test.kind, test.files, test.top, str(test.seed), test.options.get("module", ""),
                      test.options.get("testcase", "")])


def write_results(path, results, digest):
    lines = [f"{result.test.name}\t{run_key(result.test).replace(chr(0), ' ')}\t{shlex.join(MAKE_VARS)}\t"
             f"{digest}\t{'pass' if result.passed else 'fail'}\t{result.seconds:.1f}\n" for result in results]
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("".join(lines))


def read_reusable(folder, digest):
    """Passing runs of another output folder on this tree, by test name, with their seconds.

    A run counts only if it had this run's make variables and, beside them, only coverage's."""
    reusable = {}
    path = folder / "test-results.tsv"
    if not path.is_file():
        return reusable
    own = set(MAKE_VARS)
    for line in path.read_text().splitlines():
        cells = line.split("\t")
        if len(cells) != 6 or cells[3] != digest or cells[4] != "pass":
            continue
        settings = set(shlex.split(cells[2]))
        if own - settings or any(not setting.startswith("VERILATOR_COVERAGE=") for setting in settings - own):
            continue
        reusable[cells[0]] = (cells[1], float(cells[5]))
    return reusable


def build_key(test):
    return (test.kind, test.files, test.top)


def plan_builds(tests):
    """One build for each (kind, file list, top) that a build target serves."""
    builds = {}
    for test in tests:
        key = build_key(test)
        if test.kind not in BUILD_TARGETS:
            continue
        timeout = int(test.options.get("timeout", DEFAULT_TIMEOUT))
        if key in builds:
            builds[key].timeout = max(builds[key].timeout, timeout)
            continue
        digest = hashlib.sha1("\0".join(key).encode()).hexdigest()[:8]
        folder = OUT_DIR / "sim" / f"{test.top}-{test.kind}-{digest}"
        builds[key] = Build(test.kind, test.files, test.top, test.seed, folder, timeout)
    return builds


def build_name(build):
    return f"build:{build.folder.name}"


def read_times(path):
    """Read the recorded seconds of earlier runs; a damaged file only loses the order."""
    times = {}
    if not path.is_file():
        return times
    for line in path.read_text().splitlines():
        name, _, seconds = line.partition("\t")
        try:
            times[name] = float(seconds)
        except ValueError:
            continue
    return times


def write_times(path, times):
    path.parent.mkdir(parents=True, exist_ok=True)
    text = "".join(f"{name}\t{seconds:.1f}\n" for name, seconds in sorted(times.items()))
    temporary = path.with_suffix(f".{os.getpid()}.tmp")
    temporary.write_text(text)
    temporary.replace(path)


def expected_seconds(test, build, times):
    """Expected seconds of a test and the build it waits for, from the last run, else the list."""
    seconds = times.get(test.name)
    if seconds is None and "cost" in test.options:
        seconds = float(test.options["cost"])
    if seconds is None:
        # A test without a cost runs for about a thirtieth of its time-out, well below the costs
        # that the long tests carry, so that these start first on a clean tree
        seconds = int(test.options.get("timeout", DEFAULT_TIMEOUT)) / 30
    if build is not None:
        seconds += times.get(build_name(build), 0.0)
    return seconds


def run_build(build, make):
    """Compile one testbench top into its build folder, once; later callers wait for the first."""
    with build.lock:
        if build.done:
            return build
        shutil.rmtree(build.folder, ignore_errors=True)
        build.folder.mkdir(parents=True)
        command = [
            make, "-s", BUILD_TARGETS[build.kind],
            f"FILELIST={build.files}",
            f"TOP={build.top}",
            f"SEED={build.seed}",
            f"SIM_BUILD_DIR={build.folder.relative_to(ROOT)}",
        ] + MAKE_VARS
        start = time.monotonic()
        try:
            code = run_command(command, build.log, build.timeout)
        except Exception as error:  # noqa: BLE001
            code = -1
            build.reason = f"runner error: {error!r}"
        build.seconds = time.monotonic() - start
        if code is None:
            build.reason = f"build timed out after {build.timeout} s"
        elif code > 0:
            build.reason = f"build exit code {code}"
        build.passed = code == 0
        build.done = True
        verdict = "done" if build.passed else f"FAILED: {build.reason}, see {build.log.relative_to(ROOT)}"
        print(f"build {build.top} ({build.kind}) ... {verdict} ({build.seconds:.1f} s)", flush=True)
        return build


def run_test(test, make, build=None):
    """Run one test through its make target and judge it."""
    outdir = OUT_DIR / "test" / test.name
    shutil.rmtree(outdir, ignore_errors=True)
    outdir.mkdir(parents=True)
    log = outdir / "run.log"
    if build is not None:
        run_build(build, make)
    if build is not None and not build.passed:
        log.write_text(f"no run: {build.reason}, see {build.log.relative_to(ROOT)}\n")
        return Result(test, False, f"{build.reason}, see {build.log.relative_to(ROOT)}", 0.0, log)
    command = [
        make, "-s", TARGETS[test.kind],
        f"TEST={test.name}",
        f"FILELIST={test.files}",
        f"TOP={test.top}",
        f"SEED={test.seed}",
        f"OUTDIR={outdir.relative_to(ROOT)}",
    ] + MAKE_VARS
    if build is not None:
        command.append(f"SIM_BUILD_DIR={build.folder.relative_to(ROOT)}")
    if test.kind in COCOTB_KINDS:
        module = Path(test.options["module"])
        command += [f"MODULE={module.stem}", f"MODULE_DIR={module.parent}"]
        if "testcase" in test.options:
            command.append(f"TESTCASE={test.options['testcase']}")
    timeout = int(test.options.get("timeout", DEFAULT_TIMEOUT))
    start = time.monotonic()
    code = run_command(command, log, timeout)
    seconds = time.monotonic() - start
    if code is None:
        return Result(test, False, f"timed out after {timeout} s", seconds, log)
    if code != 0:
        return Result(test, False, f"exit code {code}", seconds, log)
    if test.kind in COCOTB_KINDS:
        reason = read_cocotb_results(outdir / "results.xml")
        if reason:
            return Result(test, False, reason, seconds, log)
    return Result(test, True, "", seconds, log)


def guarded(function, test, *args):
    """Turn an exception of the runner into a failed result, so the run still ends."""
    try:
        return function(test, *args)
    except Exception as error:  # noqa: BLE001
        log = OUT_DIR / "test" / test.name / "run.log"
        return Result(test, False, f"runner error: {error!r}", 0.0, log)


def main():
    parser = argparse.ArgumentParser(description="Run the tests of a test list.")
    parser.add_argument("--list", type=Path, default=ROOT / "dv" / "tests.list")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--filter", default="*", help="glob over test names")
    parser.add_argument("--out", type=Path, default=ROOT / "build", help="folder under the tree for builds and logs")
    parser.add_argument("--make-var", action="append", default=[], metavar="NAME=VALUE",
                        help="make variable for every build and test, may repeat")
    parser.add_argument("--reuse", type=Path, metavar="FOLDER",
                        help="take the passing runs of another output folder (make coverage's) on this tree "
                             "for the tests that run the same")
    args = parser.parse_args()

    global OUT_DIR
    OUT_DIR = args.out.resolve()
    if not OUT_DIR.is_relative_to(ROOT):
        print(f"error: --out {args.out} is outside the tree")
        print("0 passed, 1 failed")
        return 1
    for setting in args.make_var:
        if "=" not in setting:
            print(f"error: --make-var '{setting}' is not NAME=VALUE")
            print("0 passed, 1 failed")
            return 1
    MAKE_VARS.extend(args.make_var)

    tests, errors = parse_list(args.list)
    for error in errors:
        print(f"error: {error}")
    tests = [test for test in tests if fnmatch.fnmatch(test.name, args.filter)]
    if errors or not tests:
        if not tests:
            print("error: no test selected")
        print(f"0 passed, {max(len(tests) + len(errors), 1)} failed")
        return 1

    make = shutil.which("make") or "make"
    total = len(tests)
    results = []
    digest = source_digest()

    # Count the passing runs of the same tests in another folder, and run the others
    reused = []
    if args.reuse:
        folder = args.reuse.resolve()
        reusable = read_reusable(folder, digest)
        for test in tests:
            recorded = reusable.get(test.name)
            if recorded and recorded[0] == run_key(test).replace(chr(0), " "):
                log = folder / "test" / test.name / "run.log"
                reused.append(Result(test, True, "", recorded[1], log))
        print(f"{len(reused)} tests passed in {args.reuse} on this tree and are not run again", flush=True)
        for result in reused:
            results.append(result)
            print(f"[{len(results)}/{total}] {result.test.name} ... PASS (run by {args.reuse},"
                  f" {result.seconds:.1f} s)", flush=True)
    done = {result.test.name for result in reused}
    tests_to_run = [test for test in tests if test.name not in done]
    builds = plan_builds(tests_to_run)
    times = read_times(times_file())

    # Start the longest tests first, so that the last to finish are short ones
    order = sorted(tests_to_run, key=lambda test: -expected_seconds(test, builds.get(build_key(test)), times))
    print(f"running {len(order)} tests on {args.jobs} jobs, {len(builds)} shared builds", flush=True)
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        futures = [pool.submit(guarded, run_test, test, make, builds.get(build_key(test))) for test in order]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results.append(result)
            verdict = "PASS" if result.passed else "FAIL"
            if result.test.known_issue:
                verdict += " (known issue)"
            detail = "" if result.passed else f": {result.reason}, see {result.log.relative_to(ROOT)}"
            print(f"[{len(results)}/{total}] {result.test.name} ... {verdict}"
                  f" ({result.seconds:.1f} s){detail}", flush=True)

    wall = time.monotonic() - start

    # Record this run's times for the next order, over what other runs wrote meanwhile
    times = read_times(times_file())
    for result in results:
        if result.seconds > 0 and result.test.name not in done:
            times[result.test.name] = result.seconds
    for build in builds.values():
        if build.done and build.passed:
            times[build_name(build)] = build.seconds
    try:
        write_times(times_file(), times)
    except OSError as error:
        print(f"warning: test times not recorded ({error})")
    try:
        write_results(results_file(), [result for result in results if result.test.name not in done], digest)
    except OSError as error:
        print(f"warning: test results not recorded ({error})")

    ran = [result for result in results if result.test.name not in done]
    slowest = sorted(ran, key=lambda result: -result.seconds)[:10]
    print("slowest tests: " + ", ".join(f"{result.test.name} {result.seconds:.0f} s" for result in slowest))
    print(f"wall clock {wall:.0f} s for {len(order)} tests on {args.jobs} jobs")

    results.sort(key=lambda result: tests.index(result.test))
    passed = [result for result in results if result.passed]
    failed = [result for result in results if not result.passed]
    known = [result for result in failed if result.test.known_issue]
    unexpected = [result for result in failed if not result.test.known_issue]
    fixed = [result for result in passed if result.test.known_issue]

    for result in unexpected:
        print(f"failed: {result.test.name} ({result.reason})")
    for result in fixed:
        print(f"known issue now passes, unlist it: {result.test.name}")
    if known:
        # Listed known issues fail without failing the run, so they are counted on their own line
        print(f"{len(known)} known issues failed, not counted below: " + ", ".join(
            f"{result.test.name} ({result.test.known_issue})" for result in known))
    print(f"{len(passed)} passed, {len(unexpected)} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
