#!/usr/bin/env python3
"""Run one SymbiYosys task of the read engine proof and report its result."""

import argparse
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
BUILD = os.environ.get("VMD_BUILD", os.path.join(ROOT, "build"))

# What each task shows, and how far
CLAIMS = {
    "bound": "read beats in flight never exceed MAX_OUTSTANDING x BURST_BEATS and bursts never "
             "exceed twice MAX_OUTSTANDING (unbounded proof, abc pdr)",
    "control": "beats delivered once, in order, with their slot and last flags, "
               "and every beat delivered at quiet (bounded, depth {depth})",
    "data": "the tracked byte and its error flag delivered in place, bytes past the end zero "
            "(bounded, depth {depth})",
    "reach": "every cover point of the checked situations is reached within depth {depth}",
}


def task_depth(task):
    with open(os.path.join(HERE, "rd_engine.sby")) as handle:
        for line in handle:
            match = re.match(rf"\s*{task}:\s*depth\s+(\d+)", line)
            if match:
                return int(match.group(1))
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("task", choices=sorted(CLAIMS))
    parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()

    if shutil.which("sby") is None:
        print("FAIL: sby is not on PATH")
        return 1
    workdir = os.path.join(BUILD, "formal", "rd_engine", args.task)
    os.makedirs(os.path.dirname(workdir), exist_ok=True)
    shutil.rmtree(workdir, ignore_errors=True)
    command = ["sby", "-f", "-d", workdir, os.path.join(HERE, "rd_engine.sby"), args.task]
    print("run " + " ".join(command), flush=True)
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=args.timeout,
                                cwd=ROOT)
    except subprocess.TimeoutExpired:
        print(f"FAIL: rd_engine {args.task} undecided after {args.timeout} s")
        return 1
    output = result.stdout + result.stderr
    for line in output.splitlines():
        if "summary" in line or "DONE" in line or "failed assertion" in line:
            print(line.split("] ", 1)[-1])
    claim = CLAIMS[args.task].format(depth=task_depth(args.task))
    if result.returncode == 0 and re.search(r"DONE \(PASS", output):
        print(f"PASS: rd_engine {args.task}: {claim}")
        return 0
    print(f"FAIL: rd_engine {args.task} did not pass: {claim}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
