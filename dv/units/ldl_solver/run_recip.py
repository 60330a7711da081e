#!/usr/bin/env python3
"""Reciprocal unit test: every result against the model's recip()."""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import simlib  # noqa: E402
from vmd_model.fixed import recip  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seeds", default="1")
    args = parser.parse_args()
    binary = simlib.build("recip", "tb_recip", ["rtl/vmd_recip.v", "dv/units/ldl_solver/tb_recip.sv"])
    failures = 0
    for seed in [int(s) for s in args.seeds.split(",")]:
        out = os.path.join(os.path.dirname(binary), f"recip_{seed}.txt")
        if os.path.exists(out):
            os.remove(out)
        code = simlib.run(binary, [f"+out={out}"], seed=seed)
        if code != 0 or not os.path.exists(out):
            print(f"FAIL: seed {seed} simulation exited with {code}")
            failures += 1
            continue
        checked = wrong = 0
        widths = {}
        with open(out) as handle:
            for line in handle:
                value, y, n, width = map(int, line.split())
                checked += 1
                widths[width] = widths.get(width, 0) + 1
                if recip(value, width) != (y, n):
                    wrong += 1
                    if wrong <= 5:
                        print(f"FAIL: recip({value}, {width}) = ({y}, {n}), expected {recip(value, width)}")
        print(f"seed {seed}: {checked} reciprocals checked, {wrong} wrong, "
              + ", ".join(f"{count} at {width} bits" for width, count in sorted(widths.items())))
        if widths.get(32, 0) < 4096 or len(widths) < 2 or wrong:
            failures += 1
    if failures:
        print(f"FAIL: {failures} failing seeds")
        return 1
    print(f"PASS: reciprocal, seeds {args.seeds}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
