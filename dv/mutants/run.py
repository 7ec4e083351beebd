#!/usr/bin/env python3
"""Mutant runner"""

import argparse
import concurrent.futures
import dataclasses
import importlib.util
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from dataclasses import dataclass
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from table import COLUMNS, DEFAULT_TABLE, MAX_WAIVERS, ROOT, UNITS, TableError, read_table

BUILD = ROOT / "build" / "mutants"
BUILD_TARGETS = {"sv": "sim-sv-build", "sv-verilator": "sim-sv-verilator-build",
                 "cocotb": "sim-sv-build"}
BUILD_TIMEOUT = 600
MIN_TIMEOUT = 120
TIMEOUT_FACTOR = 10
MAKE = shutil.which("make") or "make"


@dataclass
class Outcome:
    row: object
    status: str
    detail: str = ""
    seconds: float = 0.0
    log: str = ""


def copy_tree(destination):
    """Copy the source tree without .git and build, so that file lists work unchanged."""
    shutil.rmtree(destination, ignore_errors=True)
    shutil.copytree(ROOT, destination, symlinks=True, ignore=lambda directory, names: [
        name for name in names if name == "__pycache__"
        or Path(directory).resolve() == ROOT and name in (".git", "build")])


def load_test(tree, name):
    """Load the test runner of a copied tree, so that it runs inside it, and find one test."""
    spec = importlib.util.spec_from_file_location(f"run_tests_{tree.name}",
                                                  tree / "dv" / "run_tests.py")
    runner = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(runner)
    if Path(runner.ROOT).resolve() != tree.resolve():
        raise TableError(f"the test runner in {tree} runs from {runner.ROOT}, not from its copy")
    tests, errors = runner.parse_list(tree / "dv" / "tests.list")
    if errors:
        raise TableError("dv/tests.list does not parse: " + "; ".join(errors))
    return runner, next((test for test in tests if test.name == name), None)


def compiled_sources(tree, filelist):
    """Real paths of the sources named by a file list and the lists it includes."""
    sources = set()
    for text in (tree / filelist).read_text().splitlines():
        words = re.split(r"//|#", text, maxsplit=1)[0].split()
        if words[:1] in (["-f"], ["-F"]) and len(words) > 1:
            base = tree if words[0] == "-f" else (tree / filelist).parent
            sources |= compiled_sources(tree, os.path.relpath(os.path.realpath(base / words[1]),
                                                              tree))
        elif words and not words[0].startswith(("-", "+")):
            sources.add(os.path.realpath(tree / words[0]))
    return sources


def locate(lines, row, strict):
    """Index of the row's old text: at its line, else (unless strict) its only other place."""
    if 0 < row.line <= len(lines) and lines[row.line - 1].strip() == row.old:
        return row.line - 1, ""
    matches = [index for index, text in enumerate(lines) if text.strip() == row.old]
    if strict:
        return None, "old text is not at its line"
    if len(matches) == 1:
        return matches[0], f"old text moved to line {matches[0] + 1}"
    if matches:
        return None, f"old text is not at its line and appears {len(matches)} times"
    return None, "old text is gone from the file"


def build(tree, test):
    """Build a test in a copied tree; return (exit code or None on a time-out, log)."""
    outdir = tree / "build" / "mutant-build" / test.name
    outdir.mkdir(parents=True, exist_ok=True)
    log = outdir / f"{BUILD_TARGETS[test.kind]}.log"
    command = [MAKE, "-s", BUILD_TARGETS[test.kind], f"TEST={test.name}", f"FILELIST={test.files}",
               f"TOP={test.top}", f"SEED={test.seed}", f"OUTDIR={outdir.relative_to(tree)}"]
    with log.open("w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        process = subprocess.Popen(command, cwd=tree, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=BUILD_TIMEOUT), log
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None, log


def run_baseline(name, tree):
    """Build and run one test on the unchanged copy; return (seconds, error or None)."""
    runner, test = load_test(tree, name)
    if test is None:
        return 0.0, f"test {name} is not in dv/tests.list"
    code, log = build(tree, test)
    if code != 0:
        return 0.0, (f"the build check fails on the unchanged source "
                     f"({'time-out' if code is None else f'exit code {code}'}), see {log}")
    result = runner.run_test(test, MAKE)
    if not result.passed:
        return result.seconds, (f"test fails on the unchanged source ({result.reason}), "
                                f"see {result.log}")
    return result.seconds, None


def run_row(row, baseline_seconds, strict):
    """Apply one mutant to its own copy, check that it builds, and run its test."""
    start = time.monotonic()
    tree = BUILD / row.id
    copy_tree(tree)

    # Apply the change to the copy
    target = tree / row.file
    if not target.is_file():
        return Outcome(row, "line-gone", f"{row.file} no longer exists")
    lines = target.read_text().splitlines(keepends=True)
    index, note = locate([line.rstrip("\n") for line in lines], row, strict)
    if index is None:
        return Outcome(row, "line-gone", note)
    original = lines[index]
    lines[index] = (original[:len(original) - len(original.lstrip())] + row.new
                    + original[len(original.rstrip("\r\n")):])
    target.write_text("".join(lines))
    (tree / "MUTANT").write_text(f"{row.id}: deliberate test bug in {row.file}:{index + 1}\n"
                                 f"old: {row.old}\nnew: {row.new}\n")

    # Check that the test compiles the changed file
    runner, test = load_test(tree, row.test)
    if test is None:
        return Outcome(row, "error", f"test {row.test} is not in dv/tests.list")
    if os.path.realpath(target) not in compiled_sources(tree, test.files):
        return Outcome(row, "error", f"test {row.test} does not compile {row.file}")

    # Build only, so that a build error is never taken for a kill
    code, log = build(tree, test)
    if code is None:
        return Outcome(row, "error", f"build check timed out after {BUILD_TIMEOUT} s", log=str(log))
    if code != 0:
        return Outcome(row, "no-build", note, time.monotonic() - start, str(log))

    # Run the test with a time-out scaled from its clean run
    limit = min(int(test.options.get("timeout", runner.DEFAULT_TIMEOUT)),
                max(MIN_TIMEOUT, int(TIMEOUT_FACTOR * baseline_seconds)))
    test = dataclasses.replace(test, options={**test.options, "timeout": str(limit)})
    result = runner.run_test(test, MAKE)
    seconds = time.monotonic() - start
    if result.passed:
        return Outcome(row, "survived", note, seconds, str(result.log))
    if result.reason.startswith("timed out"):
        return Outcome(row, "timeout", f"{result.reason}, not a kill", seconds, str(result.log))
    return Outcome(row, "killed", result.reason + (f", {note}" if note else ""), seconds,
                   str(result.log))


def update_table(path, outcomes):
    """Write each run row's status into the table, leaving every other byte as it was."""
    status = {outcome.row.id: outcome.status for outcome in outcomes}
    lines = path.read_text().splitlines(keepends=True)
    for number, text in enumerate(lines):
        cells = text.rstrip("\n").split("\t")
        if not text.startswith("#") and cells[0] in status and cells != COLUMNS:
            cells[COLUMNS.index("status")] = status[cells[0]]
            lines[number] = "\t".join(cells) + "\n"
    path.write_text("".join(lines))


def main():
    parser = argparse.ArgumentParser(description="Run the mutant table's rows of enabled units.")
    parser.add_argument("--table", type=Path, default=DEFAULT_TABLE)
    parser.add_argument("--units", default="", help="enabled units, separated by spaces or commas")
    parser.add_argument("--rows", default="", help="run only these ids, separated by commas")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--strict-lines", action="store_true",
                        help="take a row whose old text left its line as gone, even if it moved")
    parser.add_argument("--update-table", action="store_true",
                        help="write the status column of the rows run")
    args = parser.parse_args()

    units = [unit for unit in re.split(r"[\s,]+", args.units) if unit]
    wanted = [row_id for row_id in re.split(r"[\s,]+", args.rows) if row_id]
    try:
        if [unit for unit in units if unit not in UNITS]:
            raise TableError(f"unknown units {[unit for unit in units if unit not in UNITS]}")
        _, rows = read_table(args.table)
        if set(wanted) - {row.id for row in rows}:
            raise TableError(f"no rows {sorted(set(wanted) - {row.id for row in rows})} in "
                             f"{args.table}")
        selected = [row for row in rows if row.unit in units and (not wanted or row.id in wanted)]
        if not selected:
            raise TableError(f"no row selected (units: {' '.join(units) or 'none'})")
    except TableError as error:
        print(f"error: {error}\n0 killed, 0 survived, 0 no-build")
        return 1
    print(f"running {len(selected)} of {len(rows)} mutants (units: {' '.join(units)}), "
          f"{sum(1 for row in rows if row.waiver)} of at most {MAX_WAIVERS} waivers in the table, "
          f"{args.jobs} jobs", flush=True)
    outcomes = []

    def report(outcome):
        outcomes.append(outcome)
        row = outcome.row
        verdict = outcome.status + (f" (waived: {row.waiver})"
                                    if outcome.status == "survived" and row.waiver else "")
        detail = f": {outcome.detail}" if outcome.detail else ""
        log = f", see {Path(outcome.log).relative_to(ROOT)}" if outcome.log else ""
        print(f"[{len(outcomes)}/{len(selected)}] {row.id} {row.unit} {row.kind} {row.file}:"
              f"{row.line} {row.operator} with {row.test or '-'} ... {verdict} "
              f"({outcome.seconds:.1f} s){detail}{log}", flush=True)

    # Run every test once on the unchanged source
    baselines = {}
    names = sorted({row.test for row in selected if row.test})
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        if names:
            copy_tree(BUILD / "base")
        futures = {pool.submit(run_baseline, name, BUILD / "base"): name for name in names}
        for future in concurrent.futures.as_completed(futures):
            try:
                baselines[futures[future]] = future.result()
            except (TableError, OSError) as problem:
                baselines[futures[future]] = (0.0, str(problem))
            seconds, error = baselines[futures[future]]
            print(f"clean run of {futures[future]} ... "
                  f"{f'error: {error}' if error else f'passes ({seconds:.1f} s)'}", flush=True)

    # Run the mutants
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        futures = {}
        for row in selected:
            seconds, error = baselines.get(row.test, (0.0, None))
            if not row.test or error:
                report(Outcome(row, "error", f"not run, {error}" if error else "no test assigned"))
            else:
                futures[pool.submit(run_row, row, seconds, args.strict_lines)] = row
        for future in concurrent.futures.as_completed(futures):
            try:
                report(future.result())
            except (TableError, OSError) as problem:
                report(Outcome(futures[future], "error", str(problem)))

    # Report
    order = {row.id: index for index, row in enumerate(rows)}
    outcomes.sort(key=lambda outcome: order[outcome.row.id])
    BUILD.mkdir(parents=True, exist_ok=True)
    with (BUILD / "results.tsv").open("w") as handle:
        handle.write("id\tunit\ttest\tstatus\tdetail\tlog\n")
        for outcome in outcomes:
            handle.write("\t".join([outcome.row.id, outcome.row.unit, outcome.row.test,
                                    outcome.status, outcome.detail, outcome.log]) + "\n")
    if args.update_table:
        update_table(args.table, outcomes)
        print(f"status written to {args.table}")
    counts = {status: sum(1 for outcome in outcomes if outcome.status == status)
              for status in ("killed", "survived", "no-build", "line-gone", "timeout", "error")}
    failing = [outcome for outcome in outcomes if outcome.status != "killed"
               and not (outcome.status == "survived" and outcome.row.waiver)]
    for outcome in failing:
        print(f"failed: {outcome.row.id} {outcome.status}"
              + (f" ({outcome.detail})" if outcome.detail else ""))
    print(", ".join([f"{counts['killed']} killed, {counts['survived']} survived, "
                     f"{counts['no-build']} no-build"]
                    + [f"{counts[status]} {label}" for status, label in
                       (("line-gone", "line gone"), ("timeout", "timed out"), ("error", "not run"))
                       if counts[status]]))
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
