#!/usr/bin/env python3
"""Write demapper stimulus and expected LLR words from the reference model."""

import argparse
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from vmd_model import numerics as nm  # noqa: E402

LAYERS = 16
RES = 12


def random_estimate(rng, kind):
    """One Q3.12 component: mostly near the constellation, sometimes anywhere."""
    if kind == "full":
        return rng.randint(-32768, 32767)
    return max(-32768, min(32767, int(rng.gauss(0, 4096))))


def random_item(rng, mods, layers):
    """Item parameters: unbiasing gains, LLR weight codes, SINRs and the pivot flag."""
    pivot = rng.random() < 0.1
    unbias, scale, sinrs = [], [], []
    for layer in range(LAYERS):
        if pivot or layer >= layers:
            unbias.append(0)
            scale.append(0)
            sinrs.append(0)
            continue
        mod = mods[layer]
        # Gains near 1/d with occasional saturation, and SINR from -5 to 60 dB
        gain = int(nm.INV_D[mod] / 16 * rng.uniform(0.9, 1.6))
        if rng.random() < 0.05:
            gain = (1 << 18) - 1
        sinr = int(4096 * 10 ** (rng.uniform(-5, 60) / 10))
        if rng.random() < 0.03:
            sinr = (1 << 32) - 1
        unbias.append(min(gain, (1 << 18) - 1))
        scale.append(nm.llr_scale_from_sinr(sinr, mod))
        sinrs.append(sinr)
    return pivot, unbias, scale, sinrs


def ue_mods(rng, layers):
    """Modulations per layer with contiguous UEs."""
    mods, layer = [], 0
    while layer < layers:
        size = rng.randint(1, layers - layer)
        mods += [rng.randint(1, 4)] * size
        layer += size
    return mods + [1] * (LAYERS - layers)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--groups", type=int, default=120)
    parser.add_argument("--out", required=True)
    parser.add_argument("--rate", action="store_true",
                        help="16-layer jobs of 20 PRBs, two items of three groups each, no drops")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    stim, expect, dump = [], [], []
    slot = 0
    groups_left = args.groups
    while groups_left > 0:
        # One job per slot in turn, PRBs of one or more hold intervals
        layers = 16 if args.rate else rng.randint(1, 16)
        mods = ue_mods(rng, layers)
        stim.append(f"job {slot} {layers} " + " ".join(str(m) for m in mods))
        for prb in range(20 if args.rate else rng.randint(1, 3)):
            symbol = 0
            for _ in range(2 if args.rate else rng.randint(1, 3)):
                pivot, unbias, scale, sinrs = random_item(rng, mods, layers)
                stim.append(f"item {int(pivot)} " + " ".join(str(v) for v in unbias) + " " +
                            " ".join(str(v) for v in scale) + " " + " ".join(str(v) for v in sinrs))
                for index in range(3 if args.rate else rng.randint(1, 3)):
                    drop = rng.random() < 0.05 and not args.rate
                    group_pivot = int(rng.random() < 0.03)
                    kind = "full" if rng.random() < 0.2 else "near"
                    x = np.array([[random_estimate(rng, kind) for _ in range(RES)]
                                  for _ in range(2 * LAYERS)], dtype=np.int64)
                    stim.append(f"group {slot} {prb} {symbol} {int(index == 0)} {int(drop)} "
                                f"{group_pivot}")
                    for re in range(RES):
                        words = []
                        for layer in range(LAYERS):
                            i_value = int(x[2 * layer][re]) & 0xFFFF
                            q_value = int(x[2 * layer + 1][re]) & 0xFFFF
                            words.append(f"{(q_value << 16) | i_value:08x}")
                        stim.append("est " + " ".join(words))
                    groups_left -= 1
                    zeroed = pivot or group_pivot
                    symbol += 1
                    if drop:
                        continue
                    for re in range(RES):
                        for layer in range(layers):
                            dump.append(f"0 {prb} {symbol - 1} {re} {layer} {x[2 * layer][re]} "
                                        f"{x[2 * layer + 1][re]}")
                    # Expected LLR words, eight layers per word
                    out = np.zeros((RES, LAYERS, 8), dtype=np.int64)
                    for layer in range(layers):
                        if zeroed:
                            continue
                        r_re, r_im = nm.unbiased(x[2 * layer], x[2 * layer + 1], unbias[layer])
                        values = nm.llrs(r_re, r_im, scale[layer], mods[layer])
                        out[:, layer, :values.shape[1]] = values
                    for re in range(RES):
                        for layer0 in (0, 8):
                            if layer0 >= layers:
                                continue
                            count = min(8, layers - layer0)
                            data = 0
                            for j in range(count):
                                for b in range(8):
                                    data |= (int(out[re][layer0 + j][b]) & 0xFF) << (64 * j + 8 * b)
                            last = int(re == RES - 1 and layer0 + 8 >= layers)
                            expect.append(f"llr {slot} {prb} {symbol - 1} {re} {layer0} {count} "
                                          f"{last} {data:0128x}")
        stim.append(f"end {slot}")
        expect.append(f"end {slot}")
        slot = (slot + 1) % 3

    with open(os.path.join(args.out, "stimulus.txt"), "w") as handle:
        handle.write("\n".join(stim) + "\n")
    with open(os.path.join(args.out, "expect.txt"), "w") as handle:
        handle.write("\n".join(expect) + "\n")
    with open(os.path.join(args.out, "estimates.txt"), "w") as handle:
        handle.write("\n".join(dump) + "\n")
    print(f"wrote {args.groups} groups and {len(expect)} expected words to {args.out}")


if __name__ == "__main__":
    main()
