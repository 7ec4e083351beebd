#!/usr/bin/env python3
"""Count the formal results"""

import argparse
import sys
from pathlib import Path


# Read the reason of a job listed as a known issue
def known_issue(job_dir, name):
    for line in (job_dir / f"{name}.sby").read_text().splitlines():
        if line.startswith("# known-issue:"):
            return line.split(":", 1)[1].strip()
    return ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("jobdir", type=Path)
    parser.add_argument("outdir", type=Path)
    parser.add_argument("jobs", nargs="+")
    args = parser.parse_args()

    # Treat a job that left no result as failed
    passed = []
    failed = []
    known = []
    fixed = []
    for name in args.jobs:
        result_file = args.outdir / f"{name}.result"
        line = result_file.read_text().strip() if result_file.exists() else ""
        reason = known_issue(args.jobdir, name)
        if not line:
            print(f"formal: {name} failed (no result)")
        if line.startswith((f"formal: {name} proved", f"formal: {name} reached")):
            passed.append(name)
            if reason:
                fixed.append(name)
        elif reason:
            known.append(f"{name} ({reason})")
        else:
            failed.append(name)

    # Count listed known issues on their own line, outside the totals
    for name in failed:
        print(f"formal: failed: {name}")
    for name in fixed:
        print(f"formal: known issue now proved, unlist it: {name}")
    if known:
        print(f"formal: {len(known)} known issues failed, not counted below: " + ", ".join(known))
    print(f"formal: {len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
