#!/usr/bin/env python3
"""Run the job scheduler proof tasks with SymbiYosys and summarize them."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
BUILD = os.environ.get("VMD_BUILD", os.path.join(ROOT, "build"))
sys.path.insert(0, os.path.dirname(HERE))
import sby_task  # noqa: E402

TASKS = sys.argv[1:] or ["prove", "order", "bound", "reach", "ctx_order", "ctx_bound", "ctx_reach",
                         "ctx_reach_fault", "ctx_reach_ok", "ctx_pair", "ctx_prove",
                         "ctx_bound_prove"]
# Wall-clock limit of each task in seconds; expiry fails the test
LIMITS = {"prove": 600, "order": 1800, "bound": 1800, "reach": 1800, "ctx_order": 1800,
          "ctx_bound": 2400, "ctx_reach": 1800, "ctx_reach_fault": 1800, "ctx_reach_ok": 1800,
          "ctx_pair": 1800, "ctx_prove": 600, "ctx_bound_prove": 600}


def main():
    # abc can hang with a long TMPDIR, so leave the system default in force
    env = dict(os.environ)
    env.pop("TMPDIR", None)
    sby_file = os.path.join(HERE, "job_sched.sby")
    failed = [task for task in TASKS
              if not sby_task.run(sby_file, task, os.path.join(BUILD, "formal", "job_sched_" + task),
                                  LIMITS[task], env=env)]
    if failed:
        print(f"FAIL: job_sched proof tasks {', '.join(failed)} of {', '.join(TASKS)}")
        return 1
    print("PASS: job_sched proof tasks " + ", ".join(TASKS))
    return 0


if __name__ == "__main__":
    sys.exit(main())
