#!/usr/bin/env python3
"""Run one SymbiYosys task of the read engine proof and report its result."""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
BUILD = os.environ.get("VMD_BUILD", os.path.join(ROOT, "build"))
sys.path.insert(0, os.path.dirname(HERE))
import sby_task  # noqa: E402

LIMITS_DEFAULT = 1800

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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("task", choices=sorted(CLAIMS))
    parser.add_argument("--timeout", type=int, default=LIMITS_DEFAULT,
                        help="wall-clock limit in seconds; expiry fails the test")
    args = parser.parse_args()

    sby_file = os.path.join(HERE, "rd_engine.sby")
    workdir = os.path.join(BUILD, "formal", "rd_engine", args.task)
    claim = CLAIMS[args.task].format(depth=sby_task.depth(sby_file, args.task))
    if sby_task.run(sby_file, args.task, workdir, args.timeout, cwd=ROOT):
        print(f"PASS: rd_engine {args.task}: {claim}")
        return 0
    print(f"FAIL: rd_engine {args.task} did not pass: {claim}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
