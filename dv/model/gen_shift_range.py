#!/usr/bin/env python3
"""Search a 14-layer channel whose pass shifts fall out of range."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from vmd_model import numerics as nm  # noqa: E402
from vmd_model.casegen import shift_range_block  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
OUT = os.path.join(ROOT, "dv", "tests", "cases", "channels", "shift_range.txt")
LAYERS = 14
ANTENNAS = 64
ENTRIES = [0, 1, -1, 1j, -1j, 1 + 1j, 1 - 1j, -1 + 1j, -1 - 1j]


def solve_channel(h):
    """(e, solver pivot, t) of one block of zero noise holding h [antenna][layer]."""
    re = np.zeros((ANTENNAS, 16), dtype=np.int64)
    im = np.zeros((ANTENNAS, 16), dtype=np.int64)
    re[:, :h.shape[1]] = h.real.astype(np.int64)
    im[:, :h.shape[1]] = h.imag.astype(np.int64)
    normalized, e, sigma2, _ = nm.condition([(re, im)], [nm.WEIGHT_ONE] * ANTENNAS, 0, h.shape[1])
    g_re, g_im = nm.gram(*normalized[0], h.shape[1])
    solved = nm.solve(g_re, g_im, sigma2, h.shape[1], [1] * h.shape[1])
    return e, solved.pivot, solved.exponent


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--steps", type=int, default=1500)
    parser.add_argument("--out", default=OUT)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # Start from a reversed band matrix at t = e + 12
    h = shift_range_block("band2", ANTENNAS, LAYERS)
    e, pivot, t = solve_channel(h)
    print(f"start: e {e}, t {t}, pivot {pivot}", flush=True)

    # Change one entry at a time and keep changes that lower t without a pivot flag
    for step in range(args.steps):
        trial = h.copy()
        trial[rng.integers(0, LAYERS + 2), rng.integers(0, LAYERS)] = ENTRIES[rng.integers(0, len(ENTRIES))]
        e_trial, pivot_trial, t_trial = solve_channel(trial)
        if pivot_trial or e_trial != 14 or t_trial > t:
            continue
        if t_trial < t:
            print(f"step {step}: t {t_trial}", flush=True)
        h, t = trial, t_trial
    e, pivot, t = solve_channel(h)
    if pivot or t >= e + 12:
        print(f"FAIL: no channel found, best t {t} at e {e}")
        return 1

    # Write the nonzero entries
    with open(args.out, "w") as handle:
        handle.write("# Written by dv/model/gen_shift_range.py: a 14-layer channel block at\n")
        handle.write(f"# e = {e} whose solve gives t = {t} without a pivot flag, so t < e + 12.\n")
        handle.write("# Lines: antenna layer I Q\n")
        for a, l in zip(*np.nonzero(h)):
            handle.write(f"{a} {l} {int(h[a, l].real)} {int(h[a, l].imag)}\n")
    print(f"PASS: e {e}, t {t}, written to {os.path.relpath(args.out, ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
