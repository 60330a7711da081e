#!/usr/bin/env python3
"""Run one SymbiYosys task of the sequencer proof and report its bounded depth."""

import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
BUILD = os.environ.get("VMD_BUILD", os.path.join(ROOT, "build"))


def main():
    task = sys.argv[1]
    with open(os.path.join(HERE, "array_seq.sby")) as handle:
        depth = re.search(rf"^{task}: depth (\d+)", handle.read(), re.M).group(1)
    workdir = os.path.join(BUILD, "formal", "array_seq_" + task)
    if os.path.exists(workdir):
        subprocess.run(["rm", "-rf", workdir], check=True)
    print(f"sby task {task}, bounded model check to depth {depth}", flush=True)
    result = subprocess.run(["sby", "-f", "array_seq.sby", "-d", workdir, task], cwd=HERE,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    sys.stdout.write("".join(result.stdout.splitlines(True)[-6:]))
    if result.returncode != 0 or "DONE (PASS" not in result.stdout:
        print(f"FAIL: sby task {task} did not pass")
        return 1
    print(f"PASS: sby task {task}, no assertion fails within {depth} cycles")
    return 0


if __name__ == "__main__":
    sys.exit(main())
