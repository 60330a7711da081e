#!/usr/bin/env python3
"""Run one SymbiYosys task of the sequencer proof and report its depth."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
BUILD = os.environ.get("VMD_BUILD", os.path.join(ROOT, "build"))
sys.path.insert(0, os.path.dirname(HERE))
import sby_task  # noqa: E402

# Wall-clock limit of each task in seconds; expiry fails the test
LIMITS = {"order": 1500, "bound": 1700, "reach": 1500, "pair_reach": 1500, "pair": 1500,
          "proof": 3000}
CLAIMS = {
    "order": "no assertion fails within {depth} cycles",
    "bound": "no assertion fails within {depth} cycles, and the job ends within 40",
    "reach": "every cover reached within {depth} cycles",
    "pair_reach": "the second job ends within {depth} cycles",
    "pair": "no assertion fails within {depth} cycles, and both jobs end within 32",
    "proof": "no assertion fails in any reachable state",
}


def main():
    task = sys.argv[1]
    sby_file = os.path.join(HERE, "array_seq.sby")
    workdir = os.path.join(BUILD, "formal", "array_seq_" + task)
    claim = CLAIMS[task].format(depth=sby_task.depth(sby_file, task))
    if not sby_task.run(sby_file, task, workdir, LIMITS[task]):
        print(f"FAIL: sequencer {task}: {claim}")
        return 1
    print(f"PASS: sequencer {task}: {claim}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
