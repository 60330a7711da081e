#!/usr/bin/env python3
"""Generate SINR report vectors from the model and run the testbench on them."""

import argparse
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", ".."))
import simlib  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--jobs", type=int, default=40)
    parser.add_argument("--max-prbs", type=int, default=24)
    parser.add_argument("--ready", type=int, default=70)
    parser.add_argument("--stall", type=int, default=2)
    args = parser.parse_args()

    binary = simlib.build("sinr_report", "tb_sinr_report",
                          ["rtl/vmd_common.f", "rtl/vmd_sinr_report.f", "dv/checkers/vmd_common.f",
                           "dv/checkers/vmd_sinr_report.f",
                           "dv/units/sinr_report/tb_sinr_report.sv"])
    failed = 0
    for seed in [int(s) for s in args.seeds.split(",")]:
        folder = os.path.join(simlib.BUILD, "sinr_report", f"seed{seed}")
        print(f"seed {seed}: model vectors in {os.path.relpath(folder, simlib.ROOT)}", flush=True)
        result = subprocess.run([sys.executable, os.path.join(HERE, "gen_sinr_report.py"),
                                 "--seed", str(seed), "--jobs", str(args.jobs),
                                 "--max-prbs", str(args.max_prbs), "--out", folder])
        if result.returncode != 0:
            print("FAIL: vector generation")
            return 1
        code = simlib.run(binary, [f"+vectors={folder}", f"+ready={args.ready}",
                                   f"+stall={args.stall}"], seed=seed)
        failed += code != 0
    if failed:
        print(f"FAIL: {failed} SINR report runs exited with an error")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
