#!/usr/bin/env python3
"""Measure rows of the rate table at the top level and compare them with the plan."""

import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
SLOT_CYCLES = 245760
CARRIER_PRBS = 273

# Test, configuration and the planned PRBs per slot of "Rate by configuration"
ROWS = [
    ("top_throughput", "64 x 16, hold, one interval, 1 PRB", 273),
    ("top_rate_a32", "32 x 16, hold, one interval, 1 PRB", 273),
    ("top_rate_a16", "16 x 16, hold, one interval, 1 PRB", 273),
    ("top_rate_a8", "8 x 8, hold, one interval, 1 PRB", 273),
    ("top_rate_hold_two", "64 x 16, hold, two intervals, 1 PRB", 205),
    ("top_rate_interp1_l1", "64 x 1, interpolated, 1 PRB", 273),
    ("top_rate_interp1_a32", "32 x 1, interpolated, 1 PRB", 273),
    ("top_rate_interp1_l4", "64 x 4, interpolated, 1 PRB", 123),
    ("top_rate_interp1_l8", "64 x 8, interpolated, 1 PRB", 65),
    ("top_rate_interp1_l16", "64 x 16, interpolated, 1 PRB", 31),
    ("top_rate_interp4_l1", "64 x 1, interpolated, 4 PRBs", 273),
    ("top_rate_interp4_l4", "64 x 4, interpolated, 4 PRBs", 273),
    ("top_rate_interp4_l8", "64 x 8, interpolated, 4 PRBs", 261),
    ("top_rate_interp4_l16", "64 x 16, interpolated, 4 PRBs", 126),
]


def parse_log(path):
    """(PRB_COUNT, CYCLES of every job, bytes and checks passed) from one test log, or None."""
    if not os.path.exists(path):
        return None
    text = open(path).read()
    counts = re.findall(r"^draw \d+: .*\bprb_count=(\d+)", text, re.M)
    cycles = [int(c) for c in re.findall(r"^case: job \d+ status 0, (\d+) cycles", text, re.M)]
    if not counts or len(cycles) != len(counts):
        return None
    # Judge the run without its CYCLES limit, which the table reports on its own
    failures = [line for line in re.findall(r"^FAIL\b.*$", text, re.M)
                if not re.search(r"CYCLES \d+ of job \d+ above|^FAIL: 1 checks failed", line)]
    over = re.search(r"CYCLES \d+ of job \d+ above", text) is not None
    checked = re.search(r"^PASS\b", text, re.M) is not None or over
    return int(counts[0]), cycles, checked and not failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--no-run", action="store_true", help="read the logs of an earlier run")
    args = parser.parse_args()
    logdir = os.path.join(os.environ.get("VMD_BUILD", os.path.join(ROOT, "build")), "logs")

    # Run the rate tests of the long suite
    if not args.no_run:
        for pattern in ("top_rate_", "top_throughput"):
            print(f"running the long tests matching {pattern} on {args.jobs} jobs", flush=True)
            subprocess.run([sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), "long",
                            "-k", pattern, "-j", str(args.jobs)], cwd=ROOT, check=False)

    # Compare each job's CYCLES with the slot
    failures = 0
    header = (f"{'Configuration':38s} {'Planned':>7s} {'Run':>5s} {'CYCLES':>9s} {'Measured':>8s} "
              f"{'Uncapped':>8s}  Result")
    print(header)
    print("-" * len(header))
    for name, label, planned in ROWS:
        parsed = parse_log(os.path.join(logdir, name + ".log"))
        if parsed is None:
            print(f"{label:38s} {planned:7d} {'':>5s} {'':>9s} {'':>8s} {'':>8s}  no result in {name}.log")
            failures += 1
            continue
        prbs, cycles, passed = parsed
        worst = max(cycles)
        uncapped = prbs * SLOT_CYCLES // worst
        measured = min(CARRIER_PRBS, uncapped)
        if not passed:
            result = "bytes or other checks failed"
        elif worst > SLOT_CYCLES:
            result = f"missed by {worst - SLOT_CYCLES} cycles"
        else:
            result = "met"
        failures += result != "met"
        print(f"{label:38s} {planned:7d} {prbs:5d} {worst:9,d} {measured:8d} {uncapped:8d}  {result} ({name})")
    print(f"Measured is PRB_COUNT x {SLOT_CYCLES:,} / CYCLES, capped at {CARRIER_PRBS}, "
          f"with CYCLES of the slowest job of the test")
    if failures:
        print(f"FAIL: {failures} of {len(ROWS)} rows not met")
        return 1
    print(f"PASS: {len(ROWS)} rows met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
