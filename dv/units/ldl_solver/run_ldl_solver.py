#!/usr/bin/env python3
"""Direct solver unit test: Gram matrices in, A^-1 and per-layer values out."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import simlib  # noqa: E402
from vmd_model import numerics  # noqa: E402

MASK40 = (1 << 40) - 1
KINDS = ["iid", "corr", "ill", "rankdef", "lowpower", "noisy", "square", "zero", "maxnoise"]
BUDGET = 600


def channel(rng, antennas, layers, kind):
    """Normalized 16-bit channel [antenna][layer] of one kind."""
    shape = (antennas, layers)
    h = rng.standard_normal(shape) + 1j * rng.standard_normal(shape)
    if kind == "corr":
        rho = rng.choice([0.5, 0.9, 0.99])
        idx = np.arange(layers)
        corr = rho ** np.abs(idx[:, None] - idx[None, :])
        h = h @ np.linalg.cholesky(corr).T
    elif kind == "ill" and layers > 1:
        a, b = rng.choice(layers, 2, replace=False)
        h[:, b] = h[:, a] + 1e-3 * (rng.standard_normal(antennas) + 1j * rng.standard_normal(antennas))
    elif kind == "rankdef" and layers > 1:
        a, b = rng.choice(layers, 2, replace=False)
        h[:, b] = h[:, a] * rng.choice([1, -1, 1j])
    elif kind == "rankdef":
        h[:, 0] = 0
    elif kind == "zero":
        h[:, :] = 0
    peak = max(np.max(np.abs(h.real)), np.max(np.abs(h.imag)), 1e-12)
    scale = rng.uniform(16384, 32767) / peak
    if kind == "lowpower":
        scale /= 2 ** rng.integers(4, 12)
    h_re = np.clip(np.round(h.real * scale), -32768, 32767).astype(np.int64)
    h_im = np.clip(np.round(h.imag * scale), -32768, 32767).astype(np.int64)
    return h_re, h_im


def make_cases(rng, count, layer_list):
    cases = []
    for number in range(count):
        layers = layer_list[number % len(layer_list)] if layer_list else int(rng.integers(1, 17))
        kind = KINDS[number % len(KINDS)]
        antennas = int(rng.choice([a for a in range(8, 65, 8) if a >= layers]))
        if kind == "square":
            antennas = layers
        h_re, h_im = channel(rng, antennas, layers, kind)
        g_re, g_im = numerics.gram(h_re, h_im, layers)
        power = float(np.mean(h_re.astype(float) ** 2 + h_im.astype(float) ** 2))
        if kind in ("rankdef",) or number % 7 == 3:
            sigma2 = 0
        elif kind == "noisy":
            sigma2 = int(power * 10 ** (rng.uniform(-1, 1)))
        elif kind == "maxnoise":
            sigma2 = numerics.SIGMA2_MAX
        elif kind == "zero":
            sigma2 = int(rng.choice([0, 1, 1 << 20]))
        else:
            sigma2 = int(power / 10 ** (rng.uniform(0.5, 4.0)))
        sigma2 = min(sigma2, numerics.SIGMA2_MAX)
        mods = [int(rng.integers(1, 5)) for _ in range(layers)]
        cases.append({"layers": layers, "kind": kind, "antennas": antennas,
                      "g_re": g_re, "g_im": g_im, "sigma2": sigma2, "mods": mods})
    return cases


def write_stimulus(path, cases):
    with open(path, "w") as handle:
        handle.write(f"{len(cases)}\n")
        for case in cases:
            mods = sum(m << (4 * l) for l, m in enumerate(case["mods"]))
            handle.write(f"{case['layers']} {case['sigma2']:x} {mods:x}\n")
            for i in range(16):
                for j in range(i + 1):
                    if i < case["layers"]:
                        re = int(case["g_re"][i, j]) & MASK40
                        im = int(case["g_im"][i, j]) & MASK40
                    else:
                        re = im = 0
                    handle.write(f"{re:x} {im:x}\n")


def signed16(value):
    return ((value & 0xFFFF) ^ 0x8000) - 0x8000


def fields(word, width, count):
    return [(word >> (width * i)) & ((1 << width) - 1) for i in range(count)]


def compare(path, cases, isolated):
    done = {}
    ainv = {}
    items = {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if parts[0] == "D":
                number, buf, pivot, shift, latency = map(int, parts[1:])
                done[number] = (pivot, shift, latency)
            elif parts[0] == "A":
                number, row, col = map(int, parts[1:4])
                word = int(parts[4], 16)
                ainv[(number, row, col)] = (signed16(word), signed16(word >> 16))
            elif parts[0] == "I":
                number, pivot = int(parts[1]), int(parts[2])
                items[number] = (pivot, fields(int(parts[3], 16), 18, 16),
                                 fields(int(parts[4], 16), 18, 16), fields(int(parts[5], 16), 32, 16))
    failures = 0
    latencies = {}
    for number, case in enumerate(cases):
        n = case["layers"]
        res = numerics.solve(case["g_re"], case["g_im"], case["sigma2"], n,
                             case["mods"] + [1] * (16 - n))
        label = f"case {number} ({n} layers, {case['kind']}, sigma2 {case['sigma2']})"
        if number not in done or number not in items:
            print(f"FAIL: {label} produced no completion or no item")
            failures += 1
            continue
        pivot, shift, latency = done[number]
        latencies.setdefault(n, []).append(latency)
        errors = []
        if pivot != int(res.pivot):
            errors.append(f"pivot {pivot}, expected {int(res.pivot)}")
        if shift != (res.exponent & 63):
            errors.append(f"shift {shift}, expected {res.exponent}")
        wrong = 0
        for row in range(16):
            for col in range(16):
                want = (int(res.ainv_re[row, col]), int(res.ainv_im[row, col]))
                got = ainv.get((number, row, col))
                if got != want:
                    if wrong < 3:
                        errors.append(f"A^-1[{row}][{col}] {got}, expected {want}")
                    wrong += 1
        if wrong:
            errors.append(f"{wrong} A^-1 entries wrong")
        item_pivot, unbias, llr, sinr = items[number]
        if item_pivot != int(res.pivot):
            errors.append(f"item pivot {item_pivot}")
        for name, got, want in (("unbias", unbias, res.unbias), ("llr_scale", llr, res.llr_scale),
                                ("sinr", sinr, res.sinr)):
            if list(got) != [int(v) for v in want]:
                errors.append(f"{name} {list(got)[:n]}, expected {[int(v) for v in want][:n]}")
        if errors:
            failures += 1
            print(f"FAIL: {label}: " + "; ".join(errors))
        else:
            print(f"{label}: pivot {int(res.pivot)}, exponent {res.exponent}, "
                  f"{latency} cycles from the last Gram beat, matches the model")
    for n in sorted(latencies):
        mode = "isolated" if isolated else "back to back"
        print(f"solve cycles at {n} layers ({mode}): max {max(latencies[n])}, "
              f"min {min(latencies[n])}")
    return failures, latencies


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--cases", type=int, default=24)
    parser.add_argument("--layers", default="", help="comma list cycled over the cases")
    parser.add_argument("--isolated", type=int, default=0)
    parser.add_argument("--item-stall", type=int, default=30)
    parser.add_argument("--budget", action="store_true", help="fail above the cycle budget")
    parser.add_argument("--disrupt", type=int, default=0,
                        help="cut a first solve short: 1 with a flush, 2 with a reset, "
                             "3 with a reset a set number of cycles after its last Gram beat")
    parser.add_argument("--reset-after", default="8",
                        help="comma list of those numbers of cycles, one run each")
    args = parser.parse_args()

    sources = ["rtl/vmd_common.f", "rtl/vmd_ldl_solver.f", "dv/checkers/vmd_ldl_solver.f",
               "dv/units/ldl_solver/tb_ldl_solver.sv"]
    binary = simlib.build("ldl_solver", "tb_ldl_solver", sources)
    workdir = os.path.dirname(binary)
    layer_list = [int(v) for v in args.layers.split(",")] if args.layers else []
    failures = 0
    over = []
    delays = [int(v) for v in args.reset_after.split(",")] if args.disrupt == 3 else [None]
    runs = [(int(s), d) for s in args.seeds.split(",") for d in delays]
    for seed, delay in runs:
        where = "" if delay is None else f", reset {delay} cycles after the first solve's last Gram beat"
        print(f"seed {seed}: {args.cases} cases{where}", flush=True)
        rng = np.random.default_rng(seed)
        cases = make_cases(rng, args.cases, layer_list)
        stim = os.path.join(workdir, f"stim_{seed}_{args.isolated}.txt")
        out = os.path.join(workdir, f"out_{seed}_{args.isolated}_{delay}.txt")
        write_stimulus(stim, cases)
        if os.path.exists(out):
            os.remove(out)
        plusargs = [f"+stim={stim}", f"+out={out}", f"+isolated={args.isolated}",
                    f"+item_stall={args.item_stall}", f"+disrupt={args.disrupt}"]
        if delay is not None:
            plusargs.append(f"+reset_after={delay}")
        code = simlib.run(binary, plusargs, seed=seed)
        if code != 0 or not os.path.exists(out):
            print(f"FAIL: seed {seed} simulation exited with {code}")
            failures += 1
            continue
        count, latencies = compare(out, cases, args.isolated)
        failures += count
        for n, values in latencies.items():
            if max(values) > BUDGET:
                over.append(f"{n} layers: {max(values)} cycles")
    if args.budget and over:
        print(f"FAIL: solve cycles above the {BUDGET}-cycle budget: " + ", ".join(over))
        failures += 1
    if failures:
        print(f"FAIL: {failures} failures")
        return 1
    print(f"PASS: direct solver, seeds {args.seeds}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
