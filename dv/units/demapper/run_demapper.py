#!/usr/bin/env python3
"""Generate demapper vectors from the model and run the testbench on them."""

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
    parser.add_argument("--groups", type=int, default=120)
    parser.add_argument("--stall", type=int, default=30)
    parser.add_argument("--ports", type=int, default=16)
    parser.add_argument("--iter-jobs", action="store_true",
                        help="make every second job iterative, with items on the second port")
    parser.add_argument("--rate", type=float,
                        help="16-layer jobs without stalls, at most this many cycles per group")
    args = parser.parse_args()

    binary = simlib.build("demapper", "tb_demapper",
                          ["rtl/vmd_common.f", "rtl/vmd_sinr_report.f", "rtl/vmd_demapper.f",
                           "dv/checkers/vmd_sinr_report.f", "dv/checkers/vmd_demapper.f",
                           "dv/units/demapper/tb_demapper.sv"])
    failed = 0
    for seed in [int(s) for s in args.seeds.split(",")]:
        folder = os.path.join(simlib.BUILD, "demapper", f"seed{seed}")
        print(f"seed {seed}: model vectors in {os.path.relpath(folder, simlib.ROOT)}", flush=True)
        result = subprocess.run([sys.executable, os.path.join(HERE, "gen_demapper.py"),
                                 "--seed", str(seed), "--groups", str(args.groups), "--out", folder]
                                + (["--rate"] if args.rate else []))
        if result.returncode != 0:
            print("FAIL: vector generation")
            return 1
        dump = os.path.join(folder, "dump.txt")
        code = simlib.run(binary, [f"+vectors={folder}", f"+stall={args.stall}",
                                   f"+ports={args.ports}", f"+est_dump={dump}"] +
                         (["+iter_jobs"] if args.iter_jobs else []) +
                         ([f"+max_group_cycles={args.rate}", "+full_beats"] if args.rate else []), seed=seed)
        failed += code != 0

        # Compare the monitor's estimate dump with the stimulus
        with open(os.path.join(folder, "estimates.txt")) as handle:
            expected = handle.read().split("\n")
        with open(dump) as handle:
            observed = handle.read().split("\n")
        if expected != observed:
            print(f"FAIL: estimate dump differs from the stimulus ({len(observed)} against "
                  f"{len(expected)} lines)")
            failed += 1
        else:
            print(f"estimate dump matches, {len(expected) - 1} estimates")
    if failed:
        print(f"FAIL: {failed} demapper runs failed")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
