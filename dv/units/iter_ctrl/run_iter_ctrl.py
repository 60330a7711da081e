#!/usr/bin/env python3
"""Iterative control unit test: Gram entries and exact sums in, Aq, item
parameters and estimates out, against the bit-accurate model."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import simlib  # noqa: E402
from vmd_model import numerics as nm  # noqa: E402

MASK40 = (1 << 40) - 1
KINDS = ["iid", "strong", "corr", "noisy", "lowpower", "dead", "zero", "extreme", "square"]
QAM_LEVELS = {1: 2, 2: 4, 3: 8, 4: 16}


def channel(rng, antennas, layers, kind):
    """Normalized 16-bit channel [antenna][layer] of one kind."""
    shape = (antennas, layers)
    h = rng.standard_normal(shape) + 1j * rng.standard_normal(shape)
    if kind == "strong":
        h[:, 0] *= 10 ** 0.5
    elif kind == "corr" and layers > 1:
        idx = np.arange(layers)
        corr = 0.7 ** np.abs(idx[:, None] - idx[None, :])
        h = h @ np.linalg.cholesky(corr).T
    elif kind == "dead":
        h[:, rng.integers(layers)] = 0
    elif kind == "zero":
        h[:, :] = 0
    peak = max(np.max(np.abs(h.real)), np.max(np.abs(h.imag)), 1e-12)
    scale = rng.uniform(16384, 32767) / peak
    if kind == "lowpower":
        scale /= 2 ** rng.integers(6, 14)
    h_re = np.clip(np.round(h.real * scale), -32768, 32767).astype(np.int64)
    h_im = np.clip(np.round(h.imag * scale), -32768, 32767).astype(np.int64)
    return h_re, h_im


def symbols(rng, mods, count):
    out = np.zeros((len(mods), count), dtype=complex)
    for layer, mod in enumerate(mods):
        m = QAM_LEVELS[mod]
        levels = 2 * rng.integers(0, m, (2, count)) - (m - 1)
        out[layer] = (levels[0] + 1j * levels[1]) * (nm.MOD_NORM[mod] ** -0.5)
    return out


def make_items(rng, count, layer_list, iters_list, groups_list, antenna_list):
    items = []
    for number in range(count):
        layers = layer_list[number % len(layer_list)]
        kind = KINDS[number % len(KINDS)]
        choices = [a for a in antenna_list if a >= layers]
        antennas = int(rng.choice(choices)) if choices else layers
        if kind == "square":
            antennas = max(8, -(-layers // 8) * 8)
            layers = min(layers, antennas)
        iters = int(iters_list[number % len(iters_list)])
        groups = int(groups_list[number % len(groups_list)])
        mods = [int(rng.integers(1, 5)) for _ in range(layers)]
        h_re, h_im = channel(rng, antennas, layers, kind)
        g_re, g_im = nm.gram(h_re, h_im, layers)
        exponent = int(rng.integers(5, 9))
        noise_var = 10 ** rng.uniform(0, 3)
        if kind in ("dead", "zero") or number % 11 == 5:
            noise_var = 0.0
        if kind == "noisy":
            noise_var = 10 ** rng.uniform(4, 6)
        if kind == "extreme":
            exponent = int(rng.choice([0, 1, 14, 15]))
        sigma2 = min(int(round(noise_var)), nm.SIGMA2_MAX)
        group_list = []
        for _ in range(groups):
            s = symbols(rng, mods, 12)
            h = h_re + 1j * h_im
            y = h @ s / 2 ** exponent
            y += (rng.standard_normal(y.shape) + 1j * rng.standard_normal(y.shape)) * \
                (noise_var / 2) ** 0.5
            y_re = np.clip(np.round(y.real), -32768, 32767).astype(np.int64)
            y_im = np.clip(np.round(y.imag), -32768, 32767).astype(np.int64)
            group_list.append(nm.matched_filter(h_re, h_im, y_re, y_im, layers))
        items.append({"antennas": antennas, "layers": layers, "iters": iters, "kind": kind,
                      "mods": mods, "g_re": g_re, "g_im": g_im, "sigma2": sigma2,
                      "exponent": exponent, "groups": group_list})
    return items


def write_stimulus(path, items, prefix_items, prefix_groups):
    groups = sum(len(item["groups"]) for item in items)
    with open(path, "w") as handle:
        handle.write(f"{len(items)} {groups} {prefix_items} {prefix_groups}\n")
        for item in items:
            mods = sum(m << (4 * l) for l, m in enumerate(item["mods"]))
            handle.write(f"{item['antennas']} {item['layers']} {item['iters']} {item['sigma2']:x} "
                         f"{item['exponent']} {mods:x} {len(item['groups'])}\n")
            for i in range(16):
                for j in range(i + 1):
                    if i < item["layers"]:
                        re = int(item["g_re"][i, j]) & MASK40
                        im = int(item["g_im"][i, j]) & MASK40
                    else:
                        re = im = 0
                    handle.write(f"{re:x} {im:x}\n")
            for mf_re, mf_im in item["groups"]:
                for r in range(12):
                    for l in range(16):
                        if l < item["layers"]:
                            re = int(mf_re[l, r]) & MASK40
                            im = int(mf_im[l, r]) & MASK40
                        else:
                            re = im = 0
                        handle.write(f"{re:x} {im:x}\n")


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def fields(word, width, count):
    return [(word >> (width * i)) & ((1 << width) - 1) for i in range(count)]


def compare(path, items, prefix_items, prefix_groups):
    aq, est, reports, done = {}, {}, {}, {}
    start = finish = None
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if parts[0] == "A":
                word = int(parts[3], 16)
                aq[(int(parts[1]), int(parts[2]))] = [(signed(word >> (32 * r), 16),
                                                       signed(word >> (32 * r + 16), 16))
                                                      for r in range(16)]
            elif parts[0] == "E":
                word = int(parts[4], 16)
                est[(int(parts[1]), int(parts[2]), int(parts[3]))] = (signed(word, 16),
                                                                      signed(word >> 16, 16))
            elif parts[0] == "I":
                reports[int(parts[1])] = (int(parts[2]), fields(int(parts[3], 16), 18, 16),
                                          fields(int(parts[4], 16), 18, 16),
                                          fields(int(parts[5], 16), 32, 16))
            elif parts[0] == "T":
                done[int(parts[1])] = int(parts[2])
            elif parts[0] == "S":
                start = int(parts[1])
            elif parts[0] == "F":
                finish = int(parts[1])
    failures = 0
    group = 0
    for number, item in enumerate(items):
        first_group = group
        group += len(item["groups"])
        if number < prefix_items:
            continue
        n = item["layers"]
        params = nm.iter_prepare(item["g_re"], item["g_im"], item["sigma2"], n,
                                 item["antennas"], item["mods"])
        label = (f"item {number} ({item['antennas']} x {n}, {item['kind']}, ITERS {item['iters']}, "
                 f"sigma2 {item['sigma2']}, e {item['exponent']})")
        errors = []
        if not params.pivot:
            wrong = 0
            for col in range(16):
                got = aq.get((number, col))
                want = [(int(params.aq_re[r, col]), int(params.aq_im[r, col])) for r in range(16)]
                if got != want:
                    if wrong < 2:
                        errors.append(f"Aq column {col} {got}, expected {want}")
                    wrong += 1
        report = reports.get(number)
        if report is None:
            errors.append("no item parameters")
        else:
            pivot, unbias, llr, sinr = report
            if pivot != int(params.pivot):
                errors.append(f"pivot {pivot}, expected {int(params.pivot)}")
            for name, got, want in (("unbias", unbias, params.unbias),
                                    ("llr_scale", llr, params.llr_scale),
                                    ("sinr", sinr, params.sinr)):
                if list(got) != [int(v) for v in want]:
                    errors.append(f"{name} {list(got)[:n]}, expected {[int(v) for v in want][:n]}")
        wrong = 0
        for index, (mf_re, mf_im) in enumerate(item["groups"]):
            g = first_group + index
            x_re, x_im = nm.iter_detect(params, mf_re, mf_im, item["exponent"], item["iters"])
            for r in range(12):
                for l in range(n):
                    want = (int(x_re[l, r]), int(x_im[l, r]))
                    got = est.get((g, r, l))
                    if got != want:
                        if wrong < 3:
                            errors.append(f"group {g} RE {r} layer {l}: {got}, expected {want}")
                        wrong += 1
        if wrong:
            errors.append(f"{wrong} estimates wrong")
        if errors:
            failures += 1
            print(f"FAIL: {label}: " + "; ".join(errors))
        else:
            print(f"{label}: pivot {int(params.pivot)}, {len(item['groups'])} groups match the model")
    groups = group - prefix_groups
    if start is not None and finish is not None and groups:
        last = max(done.values()) if done else finish
        print(f"{len(items) - prefix_items} items, {groups} groups in {last - start} cycles, "
              f"{(last - start) / max(1, len(items) - prefix_items):.1f} cycles per item")
    return failures, done, start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--items", type=int, default=24)
    parser.add_argument("--layers", default="1,2,4,8,16,3,12")
    parser.add_argument("--iters", default="1,2,3,4")
    parser.add_argument("--groups", default="1,2,1,3")
    parser.add_argument("--antennas", default="8,16,24,32,40,48,56,64")
    parser.add_argument("--item-stall", type=int, default=20)
    parser.add_argument("--group-hold", type=int, default=0,
                        help="percent of first groups sent only after their item is reported")
    parser.add_argument("--packed", type=int, default=0)
    parser.add_argument("--disrupt", type=int, default=0,
                        help="cut a first workload short: 1 with a flush, 2 with a reset")
    parser.add_argument("--rate", type=float, default=0.0,
                        help="fail above this many cycles per item in steady state")
    args = parser.parse_args()

    sources = ["rtl/vmd_common.f", "rtl/vmd_ldl_solver.f", "rtl/vmd_mac_array.f",
               "rtl/vmd_iter_ctrl.f", "dv/checkers/vmd_iter_ctrl.f",
               "dv/units/iter_ctrl/tb_iter_ctrl.sv"]
    binary = simlib.build("iter_ctrl", "tb_iter_ctrl", sources)
    workdir = os.path.dirname(binary)
    layer_list = [int(v) for v in args.layers.split(",")]
    iters_list = [int(v) for v in args.iters.split(",")]
    groups_list = [int(v) for v in args.groups.split(",")]
    antenna_list = [int(v) for v in args.antennas.split(",")]
    failures = 0
    for seed in [int(s) for s in args.seeds.split(",")]:
        print(f"seed {seed}: {args.items} items", flush=True)
        rng = np.random.default_rng(seed)
        prefix = make_items(rng, 6, [16, 8], [2], [2], antenna_list) if args.disrupt else []
        items = prefix + make_items(rng, args.items, layer_list, iters_list, groups_list,
                                    antenna_list)
        prefix_groups = sum(len(item["groups"]) for item in prefix)
        stim = os.path.join(workdir, f"stim_{seed}.txt")
        out = os.path.join(workdir, f"out_{seed}.txt")
        write_stimulus(stim, items, len(prefix), prefix_groups)
        if os.path.exists(out):
            os.remove(out)
        code = simlib.run(binary, [f"+stim={stim}", f"+out={out}", f"+item_stall={args.item_stall}",
                                   f"+group_hold={args.group_hold}", f"+disrupt={args.disrupt}",
                                   f"+packed={args.packed}"], seed=seed)
        if code != 0 or not os.path.exists(out):
            print(f"FAIL: seed {seed} simulation exited with {code}")
            failures += 1
            continue
        count, done, start = compare(out, items, len(prefix), prefix_groups)
        failures += count
        if args.rate and done:
            ends = []
            group = prefix_groups
            for item in items[len(prefix):]:
                group += len(item["groups"])
                if group - 1 in done:
                    ends.append(done[group - 1])
            low, high = len(ends) // 4, 3 * len(ends) // 4
            per_item = (ends[high] - ends[low]) / max(1, high - low)
            print(f"steady state: {per_item:.1f} cycles per item between items {low} and {high}")
            if per_item > args.rate:
                print(f"FAIL: {per_item:.1f} cycles per item, above {args.rate}")
                failures += 1
    if failures:
        print(f"FAIL: {failures} failures")
        return 1
    print(f"PASS: iterative control, seeds {args.seeds}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
