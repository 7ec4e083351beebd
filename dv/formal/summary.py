#!/usr/bin/env python3
"""Count the formal results"""

import argparse
import sys
from pathlib import Path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir", type=Path)
    parser.add_argument("jobs", nargs="+")
    args = parser.parse_args()

    # Treat a job that left no result as failed
    passed = 0
    failed = 0
    for name in args.jobs:
        result_file = args.outdir / f"{name}.result"
        line = result_file.read_text().strip() if result_file.exists() else ""
        if line.startswith(f"formal: {name} proved"):
            passed += 1
        else:
            failed += 1
            if not line:
                print(f"formal: {name} failed (no result)")
    print(f"formal: {passed} passed, {failed} failed")
    return 0 if failed == 0 and passed == len(args.jobs) else 1


if __name__ == "__main__":
    sys.exit(main())
