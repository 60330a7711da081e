#!/usr/bin/env python3
"""Build and run the register file testbench on a list of seeds."""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
import simlib  # noqa: E402

SOURCES = ["rtl/vmd_regs.f", "dv/checkers/vmd_regs.f", "dv/units/regs/tb_regs.sv"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cycles", type=int, default=100000)
    parser.add_argument("--contexts", type=int, default=1)
    parser.add_argument("--mode", choices=["random", "pages"], default="random")
    parser.add_argument("seeds", nargs="+", type=int)
    args = parser.parse_args()
    name = "regs" if args.contexts == 1 else f"regs_ctx{args.contexts}"
    flags = ["-I" + os.path.join(simlib.ROOT, "dv", "units", "regs"),
             f"-GCONTEXTS={args.contexts}"]
    binary = simlib.build(name, "tb_regs", SOURCES, flags=flags)
    failed = 0
    for seed in args.seeds:
        print(f"regs {args.mode}, {args.contexts} contexts, seed {seed}", flush=True)
        plusargs = [f"+cycles={args.cycles}", f"+mode={args.mode}"]
        if simlib.run(binary, plusargs, seed=seed) != 0:
            failed += 1
    if failed:
        print(f"FAIL: {failed} of {len(args.seeds)} regs runs")
        return 1
    print(f"PASS: regs {args.mode}, {args.contexts} contexts, {len(args.seeds)} seeds")
    return 0


if __name__ == "__main__":
    sys.exit(main())
