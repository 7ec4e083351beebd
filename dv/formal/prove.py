#!/usr/bin/env python3
"""Run one formal proof and record its result, which the summary counts"""

import argparse
import re
import subprocess
import sys
import time
from pathlib import Path


# Read the mode, depth and engine of a job
def job_settings(sby_path):
    settings = {"mode": None, "depth": None, "engine": None}
    section = None
    for line in sby_path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        header = re.fullmatch(r"\[(\w+)\]", line)
        if header:
            section = header.group(1)
            continue
        if section == "options":
            key, _, value = line.partition(" ")
            if key in ("mode", "depth"):
                settings[key] = value.strip()
        elif section == "engines" and settings["engine"] is None:
            settings["engine"] = line
    return settings


# Describe a passed job by its method
def proved_text(settings):
    mode = settings["mode"]
    engine = settings["engine"] or ""
    depth = settings["depth"] or "20"
    if mode == "bmc":
        return f"proved to depth {depth} (bounded)"
    if mode == "prove" and engine.startswith("abc pdr"):
        return "proved (pdr, unbounded)"
    if mode == "prove":
        return f"proved (k-induction, k = {depth})"
    if mode == "cover":
        return f"reached every cover (within depth {depth})"
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("job", type=Path)
    parser.add_argument("outdir", type=Path)
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    name = args.job.stem
    args.outdir = args.outdir.resolve()
    workdir = args.outdir / name
    result_file = args.outdir / f"{name}.result"
    log_file = args.outdir / f"{name}.log"
    settings = job_settings(args.job)
    args.outdir.mkdir(parents=True, exist_ok=True)
    result_file.unlink(missing_ok=True)

    # Run the job in its own folder
    start = time.monotonic()
    missing = False
    with open(log_file, "w") as log:
        try:
            subprocess.run(
                ["sby", "-f", "-d", str(workdir), args.job.name],
                cwd=args.job.parent,
                stdout=log,
                stderr=subprocess.STDOUT,
                timeout=args.timeout,
                check=False,
            )
            timed_out = False
        except subprocess.TimeoutExpired:
            timed_out = True
        except FileNotFoundError:
            timed_out = False
            missing = True
    seconds = time.monotonic() - start

    # Take the verdict from the status file alone
    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    engine_failed = "returned FAIL" in log_file.read_text()
    if missing:
        verdict = "failed (sby not found)"
    elif timed_out:
        verdict = f"failed (no answer in {args.timeout} s)"
    elif status == "PASS" and proved_text(settings):
        verdict = proved_text(settings)
    elif settings["mode"] == "cover" and status == "FAIL":
        verdict = "failed (a cover was not reached, see its log)"
    elif status == "FAIL" or engine_failed:
        verdict = "failed (counterexample, see the trace in its folder)"
    elif status == "UNKNOWN":
        verdict = "failed (undecided)"
    else:
        verdict = f"failed ({status.lower()}, see {log_file})"

    line = f"formal: {name} {verdict}, {seconds:.0f} s"
    result_file.write_text(line + "\n")
    print(line, flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
