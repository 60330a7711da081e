#!/usr/bin/env python3
"""Write engine unit tests: build the testbench once, run one test on a list of seeds."""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
import simlib  # noqa: E402

SOURCES = [
    "rtl/vmd_common.f",
    "rtl/vmd_wr_engine.f",
    "dv/checkers/vmd_common.f",
    "dv/checkers/vmd_wr_engine.f",
    "dv/tb/vmd_tb_pkg.sv",
    "dv/tb/vmd_axi_mem.sv",
    "dv/units/wr_engine/tb_wr_engine.sv",
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test")
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--plusargs", default="", help="extra plusargs, comma-separated")
    parser.add_argument("--small", action="store_true",
                        help="4-beat bursts and 4 outstanding")
    args = parser.parse_args()

    # Compile at -O0, because the runs take seconds and the compile at -O1 minutes
    if args.small:
        binary = simlib.build("wr_engine_small", "tb_wr_engine", SOURCES, {"WR_SMALL": 1}, brief=True)
    else:
        binary = simlib.build("wr_engine", "tb_wr_engine", SOURCES, brief=True)
    failed = 0
    seeds = [int(s) for s in args.seeds.split(",")]
    for seed in seeds:
        print(f"running {args.test} with seed {seed}", flush=True)
        extra = [p for p in args.plusargs.split(",") if p]
        if simlib.run(binary, [f"+test={args.test}"] + extra, seed=seed) != 0:
            failed += 1
    if failed:
        print(f"FAIL: {failed} of {len(seeds)} runs of {args.test} failed")
        return 1
    print(f"PASS: {len(seeds)} runs of {args.test}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
