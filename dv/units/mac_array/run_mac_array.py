#!/usr/bin/env python3
"""MAC array unit test: random items through Gram, filter and RE passes."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import simlib  # noqa: E402
from vmd_model import numerics  # noqa: E402

RES = 12
LAYERS = 16


def cplx_parts(words):
    """Split 32-bit I/Q words into signed (re, im) int64 arrays."""
    words = np.asarray(words, dtype=np.int64)
    real = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    imag = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return real, imag


def reference(item, iter_mode=False):
    """Gram entries and estimates, or MF and ITER sums, of one item from the model."""
    layers, antennas = item["layers"], item["antennas"]
    weights = item["weights"][:antennas]
    h_re, h_im = cplx_parts(item["h"][:antennas, :])
    a_re, a_im = cplx_parts(item["ainv"])
    g_re, g_im = numerics.gram(h_re, h_im, layers)
    gram = {}
    for i in range(layers):
        for j in range(i + 1):
            gram[i * (i + 1) // 2 + j] = (int(g_re[i, j]), int(g_im[i, j]))
    if iter_mode:
        sums = {}
        aq = numerics.IterParams(layers)
        aq.aq_re[:layers, :layers] = a_re[:layers, :layers]
        aq.aq_im[:layers, :layers] = a_im[:layers, :layers]
        for group, samples in enumerate(item["y"]):
            y_re, y_im = numerics.whiten_samples(*cplx_parts(samples[:, :antennas].T), weights)
            m_re, m_im = numerics.matched_filter(h_re, h_im, y_re, y_im, layers)
            x_re, x_im = cplx_parts(item["x"][group][:, :layers].T)
            p_re, p_im = numerics.iter_product(aq, x_re, x_im)
            for re in range(RES):
                for layer in range(layers):
                    sums[(group, 0, re, layer)] = (int(m_re[layer, re]), int(m_im[layer, re]))
                    sums[(group, 1, re, layer)] = (int(p_re[layer, re]), int(p_im[layer, re]))
        return gram, sums
    w_re, w_im = numerics.filter_w(a_re, a_im, h_re, h_im, layers, item["fshift"])
    estimates = {}
    for group, samples in enumerate(item["y"]):
        y_re, y_im = numerics.whiten_samples(*cplx_parts(samples[:, :antennas].T), weights)
        x_re, x_im = numerics.estimates(w_re, w_im, y_re, y_im, item["eshift"])
        for re in range(RES):
            for layer in range(layers):
                estimates[(group, re, layer)] = (int(x_re[layer, re]), int(x_im[layer, re]))
    return gram, estimates


def make_items(rng, pe_count, count, groups, period=False, antenna_list=None):
    items = []
    antenna_choices = list(range(8, pe_count + 1, 8)) or [pe_count]
    for number in range(count):
        layers = LAYERS if number % 3 == 0 else int(rng.integers(1, LAYERS + 1))
        antennas = pe_count if number % 2 == 0 else int(rng.choice(antenna_choices))
        if antenna_list:
            antennas = antenna_list[number % len(antenna_list)]
        layers = min(layers, antennas)
        if period:
            layers, antennas = min(LAYERS, pe_count), pe_count
        word = lambda *shape: rng.integers(0, 1 << 32, size=shape, dtype=np.int64)
        # Whitening is off for every third item and for the period test
        if period or number % 3 == 1:
            weights = [numerics.WEIGHT_ONE] * pe_count
        else:
            weights = [int(w) for w in rng.integers(1, numerics.WEIGHT_ONE + 1, size=pe_count)]
            weights[int(rng.integers(0, pe_count))] = numerics.WEIGHT_ONE
        items.append({
            "weights": weights,
            "layers": layers,
            "antennas": antennas,
            "fshift": (int(rng.integers(15, 20)) if period or number % 5 != 4
                       else int(rng.choice([0, 40]))),
            "eshift": (int(rng.integers(16, 21)) if period or number % 7 != 6
                       else int(rng.choice([2, 45]))),
            "h": word(pe_count, 16),
            "ainv": word(16, 16),
            "y": [word(RES, pe_count) for _ in range(groups)],
            "x": [word(RES, 16) for _ in range(groups)],
        })
    return items


def write_stimulus(path, items):
    with open(path, "w") as handle:
        handle.write(f"{len(items)}\n")
        for item in items:
            handle.write(f"{item['layers']} {item['antennas']} {item['fshift']} "
                         f"{item['eshift']} {len(item['y'])}\n")
            handle.write(" ".join(f"{w:05x}" for w in item["weights"]) + "\n")
            for block in [item["h"], item["ainv"]] + item["y"] + item["x"]:
                handle.write("\n".join(" ".join(f"{w:08x}" for w in row) for row in block))
                handle.write("\n")


def report_cycles(passes):
    """Print pass spans (acceptance to next acceptance) and the item period."""
    names = {0: "Gram", 1: "filter", 2: "RE", 3: "MF", 4: "ITER"}
    spans = {}
    for (kind, _, _, cycle), following in zip(passes, passes[1:]):
        spans.setdefault(kind, []).append(following[3] - cycle)
    for kind, values in sorted(spans.items()):
        print(f"cycles: {names[kind]} pass to next pass {min(values)} to {max(values)} cycles "
              f"({len(values)} passes)")
    filters = [cycle for kind, _, _, cycle in passes if kind == 1]
    periods = [b - a for a, b in zip(filters, filters[1:])]
    if periods:
        print(f"cycles: item period (filter to next filter) {min(periods)} to {max(periods)} cycles")
    print(f"cycles: {len(passes)} passes accepted in {passes[-1][3] - passes[0][3]} cycles")


def compare(path, items, iter_mode=False):
    grams = [dict() for _ in items]
    ests = [dict() for _ in items]
    passes = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "C":
                passes.append(tuple(map(int, fields[1:])))
            elif fields[0] == "G":
                item, index, real, imag = map(int, fields[1:])
                if index in grams[item]:
                    print(f"FAIL: item {item} Gram entry {index} delivered twice")
                    return 1
                grams[item][index] = (real, imag)
            elif fields[0] == "S":
                item, group, kind, re, layer, real, imag = map(int, fields[1:])
                key = (group, kind, re, layer)
                if key in ests[item]:
                    print(f"FAIL: item {item} sum {key} delivered twice")
                    return 1
                ests[item][key] = (real, imag)
            elif fields[0] == "E":
                item, group, re, layer, real, imag = map(int, fields[1:])
                key = (group, re, layer)
                if key in ests[item]:
                    print(f"FAIL: item {item} estimate {key} delivered twice")
                    return 1
                ests[item][key] = (real, imag)
    report_cycles(passes)
    failures = 0
    for number, item in enumerate(items):
        gram, estimates = reference(item, iter_mode)
        result = "MF and ITER sum" if iter_mode else "estimate"
        for name, got, want in (("Gram", grams[number], gram), (result, ests[number], estimates)):
            if got != want:
                missing = sorted(set(want) - set(got))
                extra = sorted(set(got) - set(want))
                wrong = sorted(k for k in set(got) & set(want) if got[k] != want[k])
                print(f"FAIL: item {number} ({item['layers']} layers, {item['antennas']} antennas) "
                      f"{name}: {len(missing)} missing, {len(extra)} extra, {len(wrong)} wrong")
                for key in wrong[:4]:
                    print(f"    {key}: expected {want[key]}, observed {got[key]}")
                failures += 1
        saturated = sum(1 for v in estimates.values() if 32767 in map(abs, v) or -32768 in v)
        print(f"item {number}: {item['layers']} layers, {item['antennas']} antennas, "
              f"{len(gram)} Gram entries, {len(estimates)} {result}s ({saturated} saturated) checked")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pe", type=int, default=64)
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--items", type=int, default=6)
    parser.add_argument("--groups", type=int, default=3)
    parser.add_argument("--gap", type=int, default=0)
    parser.add_argument("--reset-at", type=int, default=0,
                        help="reset this many cycles into an RE pass before the run")
    parser.add_argument("--antennas", default="",
                        help="comma-separated antenna counts, used in turn by the items")
    parser.add_argument("--iter", action="store_true",
                        help="iterative passes: Gram, then MF and ITER of every group")
    parser.add_argument("--period", action="store_true",
                        help="items of 16 layers at full antennas with 13 groups each")
    args = parser.parse_args()
    if args.period:
        args.items, args.groups = 4, 13

    sources = ["rtl/vmd_mac_array.f", "rtl/vmd_data_lane.v", "dv/checkers/vmd_mac_array.f",
               "dv/units/mac_array/tb_mac_array.sv"]
    # Keep the PEs as separate classes; inlining 64 of them makes the C++ huge.
    # Compile at -O0, because each run takes under a second at -O1.
    binary = simlib.build(f"mac_array_pe{args.pe}", "tb_mac_array", sources,
                          defines={"PE_COUNT": args.pe}, flags=["-fno-inline"], brief=True)
    workdir = os.path.dirname(binary)
    failures = 0
    for seed in [int(s) for s in args.seeds.split(",")]:
        print(f"seed {seed}: {args.items} items at {args.pe} PEs", flush=True)
        rng = np.random.default_rng(seed)
        antenna_list = [int(a) for a in args.antennas.split(",") if a]
        items = make_items(rng, args.pe, args.items, args.groups, args.period, antenna_list)
        # Name the files by process, since several tests share one build folder
        stim = os.path.join(workdir, f"stim_{os.getpid()}_{seed}.txt")
        out = os.path.join(workdir, f"out_{os.getpid()}_{seed}.txt")
        write_stimulus(stim, items)
        if os.path.exists(out):
            os.remove(out)
        plusargs = [f"+stim={stim}", f"+out={out}", f"+gap={args.gap}", f"+reset_at={args.reset_at}"]
        if args.iter:
            plusargs.append("+iter")
        code = simlib.run(binary, plusargs, seed=seed)
        if code != 0 or not os.path.exists(out):
            print(f"FAIL: seed {seed} simulation exited with {code}")
            failures += 1
            continue
        failures += compare(out, items, args.iter)
    if failures:
        print(f"FAIL: {failures} mismatching results")
        return 1
    mode = "iterative passes" if args.iter else "direct passes"
    print(f"PASS: MAC array {mode} at {args.pe} PEs, seeds {args.seeds}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
