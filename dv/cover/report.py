#!/usr/bin/env python3
"""Coverage report"""

import argparse
import fnmatch
import re
import subprocess
import sys
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

from run_tests import parse_list  # noqa: E402

# Verilator names the outcome of a decision in the comment of its line point
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
LINE_KINDS = {"line", "branch"}
EXCLUSION_PATTERN = re.compile(r'^(\S+)\s+(file|section|line)\s+(?:"([^"]*)"\s+)?(\S.*)$')


class ReportError(Exception):
    pass


@dataclass(eq=False)
class Exclusion:
    number: int
    glob: str
    kind: str
    match: str
    reason: str
    lines: int = 0


@dataclass
class FileFigures:
    lines: dict = field(default_factory=dict)
    branches: dict = field(default_factory=dict)


def read_exclusions(path):
    """Read one exclusion a line; a line without a reason does not parse."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    exclusions = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        found = EXCLUSION_PATTERN.match(text)
        if not found:
            raise ReportError(f"{path}:{number}: expected path, file|section|line, \"text\" and a reason")
        glob, kind, match, reason = found.groups()
        if (kind == "file") != (match is None):
            raise ReportError(f"{path}:{number}: {kind} {'takes no' if kind == 'file' else 'needs a'} quoted text")
        exclusions.append(Exclusion(number, glob, kind, match or "", reason))
    return exclusions


def section_lines(source, start_text):
    """Lines from each line holding start_text through its matching `endif."""
    lines = set()
    depth = 0
    for number, text in enumerate(source, start=1):
        stripped = text.strip()
        if depth == 0:
            if start_text in text:
                depth = 1
                lines.add(number)
            continue
        lines.add(number)
        if stripped.startswith(("`ifdef", "`ifndef")):
            depth += 1
        elif stripped.startswith("`endif"):
            depth -= 1
    return lines


def excluded_lines(path, exclusions):
    """Map each excluded line of one file to its exclusion; None for the whole file."""
    matching = [exclusion for exclusion in exclusions if fnmatch.fnmatch(path, exclusion.glob)]
    if not matching:
        return {}
    for exclusion in matching:
        if exclusion.kind == "file":
            return None
    source_path = ROOT / path
    if not source_path.is_file():
        raise ReportError(f"{path} is in the coverage data but not in the tree")
    source = source_path.read_text().splitlines()
    lines = {}
    for exclusion in matching:
        if exclusion.kind == "section":
            for number in section_lines(source, exclusion.match):
                lines.setdefault(number, exclusion)
        else:
            for number, text in enumerate(source, start=1):
                if exclusion.match in text:
                    lines.setdefault(number, exclusion)
    return lines


def parse_span(text):
    numbers = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def read_points(path):
    """Yield (fields, count) of every point of a Verilator coverage file."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), start=1):
        if not text or text.startswith("#"):
            continue
        found = re.match(r"^C '(.*)' (\d+)$", text)
        if not found:
            raise ReportError(f"{path}:{number}: line does not parse")
        fields = {}
        for item in found.group(1).split("\x01"):
            if not item:
                continue
            key, separator, value = item.partition("\x02")
            if not separator:
                raise ReportError(f"{path}:{number}: field '{item}' does not parse")
            fields[key] = value
        for key in ("f", "l", "t", "o"):
            if key not in fields:
                raise ReportError(f"{path}:{number}: point without '{key}'")
        yield fields, int(found.group(2))


def relative(name):
    path = Path(name)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(ROOT))
        except ValueError:
            return str(path)
    return str(Path(name))


def read_known_misses(path):
    """Cover point names with the reason each is still missed, one point a line."""
    known = {}
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 1)
        if len(parts) < 2:
            raise ReportError(f"{path.name}:{number}: a known miss needs a reason: {text}")
        known[parts[0]] = parts[1]
    return known


def read_plan(path):
    """Cover point names from the list tables of the test plan whose first header is Cover point."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    names = []
    in_table = False
    for text in path.read_text().splitlines():
        stripped = text.strip()
        if stripped.startswith(".. "):
            in_table = False
            continue
        if stripped == "* - Cover point":
            in_table = True
            continue
        if in_table:
            found = re.match(r"^\* - ``([A-Za-z0-9_]+)``", stripped)
            if found and found.group(1) not in names:
                names.append(found.group(1))
    if not names:
        raise ReportError(f"{path} lists no cover point")
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    share = f"{percent(hit, total):3.0f}%" if total else "   -"
    return f"{hit:6}/{total:<5} {share}"


def main():
    parser = argparse.ArgumentParser(description="Merge the coverage of the runs and judge it.")
    parser.add_argument("--list", type=Path, required=True)
    parser.add_argument("--runs", type=Path, required=True)
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--plan", type=Path, required=True)
    parser.add_argument("--minimum", type=float, required=True, help="percent of lines and of branches")
    parser.add_argument("--known-misses", type=Path, help="cover points that may be missed, each with its reason")
    args = parser.parse_args()

    failures = []
    try:
        # Merge the runs
        tests, errors = parse_list(args.list)
        if errors:
            raise ReportError("; ".join(errors))
        files = [args.runs / "test" / test.name / "coverage.dat" for test in tests]
        missing = [path for path in files if not path.is_file()]
        if missing:
            failures.append(f"{len(missing)} runs left no coverage file: "
                            + ", ".join(path.parent.name for path in missing))
            files = [path for path in files if path.is_file()]
        if not files:
            raise ReportError("no run left a coverage file")
        # Check every file, because the merge tool passes over lines that it cannot read
        for path in files:
            if not path.read_text(errors="replace").startswith("# SystemC::Coverage-3"):
                raise ReportError(f"{path} is not a Verilator coverage file")
            if sum(1 for _ in read_points(path)) == 0:
                raise ReportError(f"{path} holds no coverage point")
        merged = args.runs / "merged.dat"
        print(f"coverage: merging {len(files)} runs into {merged}", flush=True)
        subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in files],
                       check=True, stdout=subprocess.DEVNULL)
        subprocess.run(["verilator_coverage", "--annotate", str(args.runs / "annotated"), "--annotate-min", "1",
                        str(merged)], check=True, stdout=subprocess.DEVNULL)

        # Collect lines, branches and cover points
        exclusions = read_exclusions(args.exclusions)
        figures = {}
        covers = {}
        excluded = {}
        for fields, count in read_points(merged):
            kind = fields["t"]
            if kind == "user":
                covers[fields["o"]] = covers.get(fields["o"], 0) + count
                continue
            if kind not in LINE_KINDS:
                raise ReportError(f"point of unexpected type '{kind}' in {merged}")
            path = relative(fields["f"])
            if not path.startswith("rtl/"):
                continue
            if path not in excluded:
                excluded[path] = excluded_lines(path, exclusions)
            skip = excluded[path]
            if skip is None:
                continue
            entry = figures.setdefault(path, FileFigures())
            for number in parse_span(fields.get("S", fields["l"])):
                if number not in skip:
                    entry.lines[number] = entry.lines.get(number, 0) + count
            line = int(fields["l"])
            if fields["o"] in BRANCH_KINDS and line not in skip:
                key = (line, fields.get("n", ""), fields["o"])
                entry.branches[key] = entry.branches.get(key, 0) + count
    except (ReportError, subprocess.CalledProcessError, OSError) as error:
        print(f"coverage: error: {error}")
        print("coverage: FAILED")
        return 1

    # Count what each exclusion removed
    for path, skip in excluded.items():
        if skip is None:
            for exclusion in exclusions:
                if exclusion.kind == "file" and fnmatch.fnmatch(path, exclusion.glob):
                    exclusion.lines += 1
                    break
            continue
        for exclusion in set(skip.values()):
            exclusion.lines += sum(1 for value in skip.values() if value is exclusion)

    # Report each file
    out = []
    out.append(f"{'file':36} {'lines':>17} {'branches':>17}")
    line_hit = line_total = branch_hit = branch_total = 0
    for path in sorted(figures):
        entry = figures[path]
        hit_lines = sum(1 for count in entry.lines.values() if count)
        hit_branches = sum(1 for count in entry.branches.values() if count)
        line_hit += hit_lines
        line_total += len(entry.lines)
        branch_hit += hit_branches
        branch_total += len(entry.branches)
        out.append(f"{path:36} {figure(hit_lines, len(entry.lines))} {figure(hit_branches, len(entry.branches))}")
    out.append("")
    for exclusion in exclusions:
        unit = "files" if exclusion.kind == "file" else "lines"
        note = "" if exclusion.lines else ", matches nothing measured"
        out.append(f"exclusion {args.exclusions.name}:{exclusion.number} {exclusion.glob} {exclusion.kind}"
                   f" ({exclusion.lines} {unit}{note})")

    # Judge the cover points of the plan
    out.append("")
    try:
        planned = read_plan(args.plan)
        known = read_known_misses(args.known_misses) if args.known_misses else {}
    except (ReportError, OSError) as error:
        print(f"coverage: error: {error}")
        print("coverage: FAILED")
        return 1
    try:
        stray = sorted(set(known) - set(planned))
        if stray:
            raise ReportError("known misses that the plan does not list: " + ", ".join(stray))
    except ReportError as error:
        print(f"coverage: error: {error}")
        print("coverage: FAILED")
        return 1
    absent = [name for name in planned if name not in covers]
    missed = [name for name in planned if covers.get(name) == 0 and name not in known]
    excused = [name for name in planned if covers.get(name) == 0 and name in known]
    stale = [name for name in planned if covers.get(name, 0) > 0 and name in known]
    unplanned = sorted(set(covers) - set(planned))
    for name in planned:
        if name in absent:
            out.append(f"cover {name}: MISSING, not in the coverage data")
        elif name in missed:
            out.append(f"cover {name}: MISSED")
        elif name in excused:
            out.append(f"cover {name}: MISSED, known miss: {known[name]}")
        else:
            out.append(f"cover {name}: hit {covers[name]}")
    for name in unplanned:
        out.append(f"cover {name}: NOT IN THE PLAN ({covers[name]})")
    if absent:
        failures.append(f"{len(absent)} cover points of the plan are not in the coverage data: " + ", ".join(absent))
    if missed:
        failures.append(f"{len(missed)} cover points missed: " + ", ".join(missed))
    # Keep the list of known misses current
    if stale:
        failures.append(f"{len(stale)} known misses are hit, so must leave the list: " + ", ".join(stale))
    if unplanned:
        failures.append(f"{len(unplanned)} cover points are not in {args.plan}: " + ", ".join(unplanned))

    # Judge the totals
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    hit_covers = sum(1 for name in planned if covers.get(name, 0) > 0)
    out.append("")
    out.append(f"coverage: lines {line_hit}/{line_total} ({line_percent:.1f}%), "
               f"branches {branch_hit}/{branch_total} ({branch_percent:.1f}%), "
               f"cover points {hit_covers}/{len(planned)}, minimum {args.minimum:.0f}%")
    if line_total == 0 or line_percent < args.minimum:
        failures.append(f"line coverage {line_percent:.1f}% is under {args.minimum:.0f}%")
    if branch_total == 0 or branch_percent < args.minimum:
        failures.append(f"branch coverage {branch_percent:.1f}% is under {args.minimum:.0f}%")
    for failure in failures:
        out.append(f"coverage: failed: {failure}")
    if excused:
        out.append(f"coverage: {len(excused)} known misses, not counted as failures: " + ", ".join(excused))
    out.append("coverage: FAILED" if failures else "coverage: passed")

    text = "\n".join(out) + "\n"
    (args.runs / "report.txt").write_text(text)
    print(text, end="")
    print(f"coverage: report in {args.runs / 'report.txt'}, annotated sources in {args.runs / 'annotated'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
