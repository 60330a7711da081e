#!/usr/bin/env python3
"""Reciprocal square root unit test against the model's rsqrt."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import simlib  # noqa: E402
from vmd_model.fixed import rsqrt  # noqa: E402


def make_values(rng, count):
    """Edge values, every seed interval at several bit lengths, then random values."""
    values = [1, 2, 3, 4, 5, 7, 8, (1 << 32) - 1, (1 << 31) - 1, 1 << 31, (1 << 30) - 1]
    values += [1 << k for k in range(32)] + [(1 << k) + 1 for k in range(1, 32)]
    for index in range(256):
        low = index < 128
        for length in (10, 20, 32) if low else (9, 19, 31):
            top = 1 << (length - 1)
            step = top >> 8 if low else top >> 7
            base = (1 << (length - 2)) + index * step if low else top + (index - 128) * step
            values += [base, base + step - 1, base + step // 2]
    lengths = rng.integers(1, 33, size=count)
    values += [int(rng.integers(1 << (n - 1), 1 << n)) if n > 1 else 1 for n in lengths]
    return [v for v in values if 0 < v < 1 << 32]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=4000)
    parser.add_argument("--gap", type=int, default=0)
    parser.add_argument("--disturb", choices=["none", "reset", "flush"], default="none")
    args = parser.parse_args()
    binary = simlib.build("rsqrt", "tb_rsqrt", ["rtl/vmd_rsqrt.v", "dv/checkers/vmd_rsqrt.f",
                                                "dv/units/chan_cond/tb_rsqrt.sv"])
    workdir = os.path.dirname(binary)
    rng = np.random.default_rng(args.seed)
    values = make_values(rng, args.count)
    stim = os.path.join(workdir, f"stim_{args.seed}.txt")
    out = os.path.join(workdir, f"out_{args.seed}.txt")
    with open(stim, "w") as handle:
        handle.write("\n".join(f"{v:08x}" for v in values) + "\n")
    if os.path.exists(out):
        os.remove(out)
    disturb = ["none", "reset", "flush"].index(args.disturb)
    code = simlib.run(binary, [f"+stim={stim}", f"+out={out}", f"+gap={args.gap}",
                               f"+disturb={disturb}"], seed=args.seed)
    if code != 0 or not os.path.exists(out):
        print(f"FAIL: simulation exited with {code}")
        return 1
    with open(out) as handle:
        results = [tuple(int(f) for f in line.split()) for line in handle if line.strip()]
    if len(results) != len(values):
        print(f"FAIL: {len(results)} results for {len(values)} values")
        return 1
    failures = 0
    for index, (value, (_, y, n)) in enumerate(zip(values, results)):
        expected = rsqrt(value)
        if (y, n) != expected:
            failures += 1
            if failures <= 10:
                print(f"FAIL: rsqrt({value:#x}) gave ({y}, {n}), expected {expected}")
    worst = max(abs(y * 2.0 ** -(30 + n / 2) * v ** 0.5 - 1) for v, (_, y, n) in zip(values, results))
    print(f"{len(values)} values, worst relative error {worst:.2e}")
    if failures:
        print(f"FAIL: {failures} results differ from the model")
        return 1
    print(f"PASS: reciprocal square root, seed {args.seed}, {len(values)} values")
    return 0


if __name__ == "__main__":
    sys.exit(main())
