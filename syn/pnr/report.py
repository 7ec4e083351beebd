#!/usr/bin/env python3
"""Unit layout summary"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
ASYNC_CHECKS = ("recovery", "removal")
PLATFORM = "asap7"
VARIANT = "base"

SLACK_LINE = re.compile(r"slack (\w+) (setup|hold) worst (-?[\d.]+) total (-?[\d.]+)$")
ASYNC_PINS_LINE = re.compile(r"async pins (\d+)$")
ASYNC_SLACK_LINE = re.compile(r"slack (\w+) (recovery|removal) (?:worst (-?[\d.]+)|(none|unconstrained))$")
NETS_LINE = re.compile(r"nets signal (\d+) unrouted (\d+)$")
UNROUTED_LINE = re.compile(r"unrouted \S+$")
CELLS_LINE = re.compile(r"cells logic (\d+) macros (\d+)$")
ROUTE_VIOLATIONS = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
UNCOUNTED = re.compile(r"\[WARNING DRT-9916\] (\d+) violation\(s\) among cells")
DRC_ENTRY = re.compile(r"violation type:")
DRC_DETAIL = re.compile(r"\s*(srcs:|bbox\s*=|layer\s*:|congestion information)")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def read_figures(path):
    """Read the figures ahead of the path listing of the unit report."""
    text = read_text(path)
    slacks = {}
    async_slacks = {}
    async_pins = nets = cells = None
    for number, line in enumerate(text.splitlines(), 1):
        line = line.strip()
        if line.startswith("paths "):
            break
        if match := SLACK_LINE.match(line):
            corner, check, worst, total = match.groups()
            slacks[(corner, check)] = (float(worst), float(total))
        elif match := ASYNC_PINS_LINE.match(line):
            async_pins = int(match.group(1))
        elif match := ASYNC_SLACK_LINE.match(line):
            corner, check, worst, word = match.groups()
            async_slacks[(corner, check)] = float(worst) if worst is not None else word
        elif match := NETS_LINE.match(line):
            nets = tuple(int(value) for value in match.groups())
        elif UNROUTED_LINE.match(line):
            continue
        elif match := CELLS_LINE.match(line):
            cells = tuple(int(value) for value in match.groups())
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    ended = text.rstrip().endswith("end")
    missing = [f"slack {c} {k}" for c in CORNERS for k in CHECKS if (c, k) not in slacks]
    missing += [f"slack {c} {k}" for c in CORNERS for k in ASYNC_CHECKS if (c, k) not in async_slacks]
    if async_pins is None:
        missing.append("async pins")
    if nets is None:
        missing.append("nets")
    if cells is None:
        missing.append("cells")
    if not ended:
        missing.append("end")
    if missing:
        raise ReportError(f"{path}: missing sections: {', '.join(missing)}")
    return slacks, async_pins, async_slacks, nets, cells


def read_drc(log_path, drc_path):
    """Take the router's last violation count and check it against its DRC report."""
    counts = ROUTE_VIOLATIONS.findall(read_text(log_path))
    if not counts:
        raise ReportError(f"{log_path}: no violation count from the router")
    entries = 0
    for number, line in enumerate(read_text(drc_path).splitlines(), 1):
        if not line.strip():
            continue
        if DRC_ENTRY.match(line):
            entries += 1
        elif not DRC_DETAIL.match(line):
            raise ReportError(f"{drc_path}:{number}: unparsed line: {line}")
    final = int(counts[-1])
    if final != entries:
        raise ReportError(f"{log_path}: {final} violations, but {entries} in {drc_path}")

    # Add the violations that the router leaves out of its count
    # It warns only where there are some, such as a supply wire across a blockage.
    uncounted = UNCOUNTED.findall(read_text(log_path))
    return final + (int(uncounted[-1]) if uncounted else 0)


def read_seconds(path):
    text = read_text(path).strip()
    if not text.isdigit():
        raise ReportError(f"{path}: unparsed run time: {text}")
    return int(text)


def read_equivalence(folder):
    status = read_text(folder / "exit_status").strip()
    if not status.isdigit():
        raise ReportError(f"{folder}/exit_status: unparsed exit status: {status}")
    golden_x = read_text(folder / "golden_x").strip()
    if golden_x not in ("free", "dont_care"):
        raise ReportError(f"{folder}/golden_x: unparsed x rule: {golden_x}")
    return int(status), golden_x


def summarize(folder, unit):
    work = folder / unit
    reports = work / "reports" / PLATFORM / unit / VARIANT
    logs = work / "logs" / PLATFORM / unit / VARIANT
    slacks, async_pins, async_slacks, nets, cells = read_figures(reports / "6_unit.rpt")
    drc = read_drc(logs / "5_2_route.log", reports / "5_route_drc.rpt")
    seconds = read_seconds(work / "flow_seconds")
    equivalence, golden_x = read_equivalence(work / "equiv")

    faults = []
    if nets[1]:
        faults.append(f"{nets[1]} unrouted nets")
    if drc:
        faults.append(f"{drc} DRC violations")
    for (corner, check), (worst, _) in sorted(slacks.items()):
        if worst < 0:
            faults.append(f"{check} slack {worst:.2f} ps at {corner}")

    # A unit without asynchronous pins has no recovery or removal check, any other must have both
    for (corner, check), worst in sorted(async_slacks.items()):
        if worst == "none" and async_pins:
            faults.append(f"no {check} figure at {corner} for {async_pins} asynchronous pins")
        elif worst == "unconstrained":
            faults.append(f"{check} at {corner} unconstrained")
        elif worst != "none" and worst < 0:
            faults.append(f"{check} slack {worst:.2f} ps at {corner}")
    if equivalence:
        faults.append(f"equivalence not proved (exit {equivalence})")
    row = [unit, str(cells[0]), str(cells[1]), str(nets[0]), str(nets[1]), str(drc)]
    row += [f"{slacks[(corner, check)][0]:.1f}" for corner in CORNERS for check in CHECKS]
    for corner in CORNERS:
        for check in ASYNC_CHECKS:
            worst = async_slacks[(corner, check)]
            row.append(worst if isinstance(worst, str) else f"{worst:.1f}")
    row.append(str(seconds))
    if equivalence:
        row.append(f"exit {equivalence}")
    else:
        row.append("proved" if golden_x == "free" else "proved, x as don't care")
    return row, faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", type=Path, required=True, help="folder of the unit work folders")
    parser.add_argument("units", nargs="+")
    arguments = parser.parse_args()

    header = ["unit", "cells", "macros", "nets", "unrouted", "DRC"]
    header += [f"{corner} {check}" for corner in CORNERS for check in CHECKS]
    header += [f"{corner} {check}" for corner in CORNERS for check in ASYNC_CHECKS]
    header += ["flow s", "equivalence"]
    rows = [header]
    failed = False

    # Read every unit, so one failure still shows the others
    for unit in arguments.units:
        print(f"pnr: reading the reports of {unit}")
        try:
            row, faults = summarize(arguments.dir, unit)
        except ReportError as error:
            print(f"pnr: {unit} FAILED: {error}")
            rows.append([unit] + ["-"] * (len(header) - 1))
            failed = True
            continue
        for fault in faults:
            print(f"pnr: {unit} FAILED: {fault}")
        failed |= bool(faults)
        rows.append(row)

    # Print the table, slacks in ps
    widths = [max(len(row[column]) for row in rows) for column in range(len(header))]
    for row in rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    print(f"pnr: {'FAILED' if failed else 'passed'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
