#!/usr/bin/env python3
"""Run the job scheduler proof tasks with SymbiYosys and summarize them."""

import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
BUILD = os.environ.get("VMD_BUILD", os.path.join(ROOT, "build"))
TASKS = sys.argv[1:] or ["prove", "order", "reach"]


def main():
    # abc can hang with a long TMPDIR, so leave the system default in force
    env = dict(os.environ)
    env.pop("TMPDIR", None)
    failed = 0
    for task in TASKS:
        workdir = os.path.join(BUILD, "formal", "job_sched_" + task)
        os.makedirs(os.path.dirname(workdir), exist_ok=True)
        print(f"sby task {task}", flush=True)
        try:
            result = subprocess.run(["sby", "-f", "-d", workdir, "job_sched.sby", task], cwd=HERE,
                                    env=env, capture_output=True, text=True, timeout=3000)
            text = result.stdout + result.stderr
        except FileNotFoundError:
            print("FAIL: sby not found")
            return 1
        except subprocess.TimeoutExpired:
            print(f"FAIL: task {task} timed out, which counts as undecided")
            failed += 1
            continue
        for line in text.splitlines():
            if re.search(r"summary:|DONE|Assert|Unreached|reached cover", line):
                print("  " + line.split("] ", 1)[-1])
        if not re.search(r"DONE \(PASS, rc=0\)", text):
            print(f"FAIL: task {task} did not pass")
            failed += 1
    if failed:
        print(f"FAIL: {failed} of {len(TASKS)} proof tasks")
        return 1
    print("PASS: job_sched proof tasks " + ", ".join(TASKS))
    return 0


if __name__ == "__main__":
    sys.exit(main())
