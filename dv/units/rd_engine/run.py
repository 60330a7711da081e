#!/usr/bin/env python3
"""Build and run read engine unit tests."""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
import simlib  # noqa: E402

SOURCES = [
    "rtl/vmd_common.f",
    "rtl/vmd_rd_engine.f",
    "dv/checkers/vmd_common.f",
    "dv/checkers/vmd_rd_engine.f",
    "dv/tb/vmd_axi_mem.f",
    "dv/units/rd_engine/tb_rd_engine.sv",
]

SWEEP_TESTS = ["random", "short", "errors", "abort", "reset"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", help="test name, or sweep for every random test over --seeds")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--seeds", default="", help="first:last seed range for a sweep")
    parser.add_argument("--antennas", type=int, default=64, help="antennas of a group stream")
    args = parser.parse_args()
    binary = simlib.build("rd_engine", "tb_rd_engine", SOURCES)

    if args.test != "sweep":
        return simlib.run(binary, [f"+test={args.test}", f"+antennas={args.antennas}"],
                          seed=args.seed)

    first, last = (int(x) for x in args.seeds.split(":"))
    failed = []
    for seed in range(first, last + 1):
        for test in SWEEP_TESTS:
            if simlib.run(binary, [f"+test={test}"], seed=seed) != 0:
                failed.append(f"{test} seed {seed}")
    if failed:
        print("FAIL: " + ", ".join(failed))
        return 1
    print(f"PASS: read engine sweep of {len(SWEEP_TESTS)} tests over seeds {first} to {last}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
