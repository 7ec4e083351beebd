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
SKIP_COPY = {".git", "build", "__pycache__"}


@dataclass
class Outcome:
    row: object
    status: str
    detail: str = ""
    seconds: float = 0.0
    log: str = ""


def copy_tree(destination):
    """Copy the source tree (no .git, no build) so the test runner and file lists work unchanged."""
    shutil.rmtree(destination, ignore_errors=True)

    def ignore(directory, names):
        top = Path(directory).resolve() == ROOT
        return [name for name in names
                if name == "__pycache__" or (top and name in SKIP_COPY)]

    shutil.copytree(ROOT, destination, ignore=ignore, symlinks=True)


def load_runner(tree):
    """Load the test runner from a copied tree, so that it runs tests inside that tree."""
    spec = importlib.util.spec_from_file_location(f"run_tests_{tree.name}",
                                                  tree / "dv" / "run_tests.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    if Path(module.ROOT).resolve() != tree.resolve():
        raise TableError(f"the test runner in {tree} runs from {module.ROOT}, not from its copy")
    return module


def find_test(runner, tree, name):
    tests, errors = runner.parse_list(tree / "dv" / "tests.list")
    if errors:
        raise TableError("dv/tests.list does not parse: " + "; ".join(errors))
    for test in tests:
        if test.name == name:
            return test
    return None


def compiled_sources(tree, filelist):
    """Source files named by a file list and the lists it includes, as real paths."""
    sources = set()

    def read(path):
        for text in path.read_text().splitlines():
            text = re.split(r"//|#", text, maxsplit=1)[0].strip()
            if not text:
                continue
            words = text.split()
            if words[0] in ("-f", "-F") and len(words) > 1:
                base = tree if words[0] == "-f" else path.parent
                read(Path(os.path.realpath(base / words[1])))
            elif not words[0].startswith(("-", "+")):
                sources.add(os.path.realpath(tree / words[0]))

    read(tree / filelist)
    return sources


def locate(lines, row, strict):
    """Line index of the row's old text: at its line, else (unless strict) the only other place."""
    index = row.line - 1
    if 0 <= index < len(lines) and lines[index].strip() == row.old:
        return index, ""
    if strict:
        return None, "old text is not at its line"
    matches = [number for number, text in enumerate(lines) if text.strip() == row.old]
    if len(matches) == 1:
        return matches[0], f"old text moved to line {matches[0] + 1}"
    if matches:
        return None, f"old text is not at its line and appears {len(matches)} times"
    return None, "old text is gone from the file"


def make(tree, target, test, outdir, timeout):
    """Run one make target in a copied tree; return (exit code or None on a time-out, log)."""
    outdir.mkdir(parents=True, exist_ok=True)
    log = outdir / f"{target}.log"
    command = [shutil.which("make") or "make", "-s", target, f"TEST={test.name}",
               f"FILELIST={test.files}", f"TOP={test.top}", f"SEED={test.seed}",
               f"OUTDIR={outdir.relative_to(tree)}"]
    with log.open("w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        process = subprocess.Popen(command, cwd=tree, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, log


def run_baseline(name, tree):
    """Build and run one test on the unchanged copy; return (seconds, error or None)."""
    runner = load_runner(tree)
    test = find_test(runner, tree, name)
    if test is None:
        return 0.0, f"test {name} is not in dv/tests.list"
    code, log = make(tree, BUILD_TARGETS[test.kind], test,
                     tree / "build" / "mutant-build" / name, BUILD_TIMEOUT)
    if code != 0:
        return 0.0, (f"the build check fails on the unchanged source "
                     f"({'time-out' if code is None else f'exit code {code}'}), see {log}")
    result = runner.run_test(test, shutil.which("make") or "make")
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
    text = target.read_text()
    lines = text.splitlines(keepends=True)
    index, note = locate([line.rstrip("\n") for line in lines], row, strict)
    if index is None:
        return Outcome(row, "line-gone", note)
    original = lines[index]
    indent = original[:len(original) - len(original.lstrip())]
    ending = original[len(original.rstrip("\r\n")):]
    lines[index] = indent + row.new + ending
    target.write_text("".join(lines))
    (tree / "MUTANT").write_text(f"{row.id}: deliberate test bug in {row.file}:{index + 1}\n"
                                 f"old: {row.old}\nnew: {row.new}\n")

    # Check that the test compiles the changed file
    runner = load_runner(tree)
    test = find_test(runner, tree, row.test)
    if test is None:
        return Outcome(row, "error", f"test {row.test} is not in dv/tests.list")
    if os.path.realpath(target) not in compiled_sources(tree, test.files):
        return Outcome(row, "error", f"test {row.test} does not compile {row.file}")

    # Build only, so that a build error is never taken for a kill
    code, log = make(tree, BUILD_TARGETS[test.kind], test, tree / "build" / "mutant-build" /
                     test.name, BUILD_TIMEOUT)
    if code is None:
        return Outcome(row, "error", f"build check timed out after {BUILD_TIMEOUT} s", log=str(log))
    if code != 0:
        return Outcome(row, "no-build", note, time.monotonic() - start, str(log))

    # Run the test with a time-out scaled from its clean run
    limit = int(test.options.get("timeout", runner.DEFAULT_TIMEOUT))
    limit = min(limit, max(MIN_TIMEOUT, int(TIMEOUT_FACTOR * baseline_seconds)))
    test = dataclasses.replace(test, options={**test.options, "timeout": str(limit)})
    result = runner.run_test(test, shutil.which("make") or "make")
    seconds = time.monotonic() - start
    if result.passed:
        return Outcome(row, "survived", note, seconds, str(result.log))
    if result.reason.startswith("timed out"):
        return Outcome(row, "timeout", f"{result.reason}, not a kill", seconds, str(result.log))
    detail = result.reason + (f", {note}" if note else "")
    return Outcome(row, "killed", detail, seconds, str(result.log))


def update_table(path, outcomes):
    """Write each run row's status into the table, leaving every other byte as it was."""
    status = {outcome.row.id: outcome.status for outcome in outcomes}
    lines = path.read_text().splitlines(keepends=True)
    header_seen = False
    for number, text in enumerate(lines):
        if text.startswith("#") or not text.strip():
            continue
        if not header_seen:
            header_seen = True
            continue
        cells = text.rstrip("\n").split("\t")
        if cells[0] in status:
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
        unknown = [unit for unit in units if unit not in UNITS]
        if unknown:
            raise TableError(f"unknown units {unknown}")
        _, rows = read_table(args.table)
        missing = [row_id for row_id in wanted if row_id not in {row.id for row in rows}]
        if missing:
            raise TableError(f"no rows {missing} in {args.table}")
    except TableError as error:
        print(f"error: {error}")
        print("0 killed, 0 survived, 0 no-build")
        return 1

    selected = [row for row in rows if row.unit in units and (not wanted or row.id in wanted)]
    if not selected:
        print(f"error: no row selected (units: {' '.join(units) or 'none'})")
        print("0 killed, 0 survived, 0 no-build")
        return 1
    waivers = sum(1 for row in rows if row.waiver)
    print(f"running {len(selected)} of {len(rows)} mutants (units: {' '.join(units)}), "
          f"{waivers} of at most {MAX_WAIVERS} waivers in the table, {args.jobs} jobs", flush=True)

    outcomes = []
    runnable = []
    for row in selected:
        if not row.test:
            outcomes.append(Outcome(row, "error", "no test assigned"))
        else:
            runnable.append(row)

    # Run every test once on the unchanged source
    baselines = {}
    names = sorted({row.test for row in runnable})
    if names:
        base = BUILD / "base"
        copy_tree(base)
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
            futures = {pool.submit(run_baseline, name, base): name for name in names}
            for future in concurrent.futures.as_completed(futures):
                name = futures[future]
                try:
                    seconds, error = future.result()
                except (TableError, OSError) as problem:
                    seconds, error = 0.0, str(problem)
                baselines[name] = (seconds, error)
                verdict = f"error: {error}" if error else f"passes ({seconds:.1f} s)"
                print(f"clean run of {name} ... {verdict}", flush=True)

    # Run the mutants
    total = len(selected)
    done = len(outcomes)
    for outcome in outcomes:
        print(f"[{outcomes.index(outcome) + 1}/{total}] {outcome.row.id} ... error: "
              f"{outcome.detail}", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        futures = {}
        for row in runnable:
            seconds, error = baselines[row.test]
            if error:
                outcome = Outcome(row, "error", f"not run, {error}")
                outcomes.append(outcome)
                done += 1
                print(f"[{done}/{total}] {row.id} ... error: {outcome.detail}", flush=True)
                continue
            futures[pool.submit(run_row, row, seconds, args.strict_lines)] = row
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            try:
                outcome = future.result()
            except (TableError, OSError) as problem:
                outcome = Outcome(row, "error", str(problem))
            outcomes.append(outcome)
            done += 1
            verdict = outcome.status
            if outcome.status == "survived" and row.waiver:
                verdict += f" (waived: {row.waiver})"
            detail = f": {outcome.detail}" if outcome.detail else ""
            log = f", see {Path(outcome.log).relative_to(ROOT)}" if outcome.log else ""
            print(f"[{done}/{total}] {row.id} {row.unit} {row.kind} {row.file}:{row.line} "
                  f"{row.operator} with {row.test} ... {verdict} ({outcome.seconds:.1f} s)"
                  f"{detail}{log}", flush=True)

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

    def count(status):
        return sum(1 for outcome in outcomes if outcome.status == status)

    failing = [outcome for outcome in outcomes
               if outcome.status not in ("killed", "survived")
               or (outcome.status == "survived" and not outcome.row.waiver)]
    for outcome in failing:
        print(f"failed: {outcome.row.id} {outcome.status}"
              + (f" ({outcome.detail})" if outcome.detail else ""))
    summary = (f"{count('killed')} killed, {count('survived')} survived, "
               f"{count('no-build')} no-build")
    extra = [f"{count(status)} {label}" for status, label in
             (("line-gone", "line gone"), ("timeout", "timed out"), ("error", "not run"))
             if count(status)]
    print(", ".join([summary] + extra))
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
