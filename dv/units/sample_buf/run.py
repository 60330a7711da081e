#!/usr/bin/env python3
"""Build and run the sample buffer and RAM wrapper unit tests."""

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
    "dv/units/sample_buf/tb_sample_buf.sv",
]


RAM_SOURCES = [
    "rtl/vmd_common.f",
    "dv/tb/vmd_axi_mem.f",
    "dv/units/sample_buf/tb_ram_wrappers.sv",
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--seeds", default="", help="first:last seed range")
    parser.add_argument("--ram", action="store_true", help="run the RAM wrapper test instead")
    args = parser.parse_args()
    if args.ram:
        binary = simlib.build("ram_wrappers", "tb_ram_wrappers", RAM_SOURCES)
        return simlib.run(binary, seed=args.seed)
    binary = simlib.build("sample_buf", "tb_sample_buf", SOURCES)

    if not args.seeds:
        return simlib.run(binary, seed=args.seed)

    first, last = (int(x) for x in args.seeds.split(":"))
    failed = [seed for seed in range(first, last + 1) if simlib.run(binary, seed=seed) != 0]
    if failed:
        print("FAIL: sample buffer seeds " + ", ".join(str(s) for s in failed))
        return 1
    print(f"PASS: sample buffer over seeds {first} to {last}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
