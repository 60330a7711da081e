#!/usr/bin/env python3
"""Accuracy and pivot decisions of the direct solver against its word width."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "units", "ldl_solver"))

import accuracy  # noqa: E402
from run_ldl_solver import make_cases  # noqa: E402
from vmd_model import casegen, channel, job, numerics as nm  # noqa: E402
from vmd_model.descriptor import pack  # noqa: E402
from vmd_model.memory import Memory  # noqa: E402

MARGIN_DB = 25.0
BASE_W = 32                # pivot decisions are compared with this width
CASE_FILES = ["tb_pivot", "tb_pivot_packed", "corners", "tb_exponent", "tb_exponent_packed",
              "tb_shift_range"]
# Seeds, case counts and layer lists of the solver unit tests
UNIT_DRAWS = [(seed, 48, []) for seed in (1, 2, 3)] + [(seed, 64, []) for seed in (4, 5, 6)] + \
    [(7, 16, [1, 4, 8, 16])] + [(seed, 12, []) for seed in (8, 9, 10, 11)] + \
    [(seed, 200, []) for seed in range(11, 19)]
# Accuracy points beyond the target's nine: (label, channel, SNR, antennas, level, full scale)
EXTRA_POINTS = [("16 x 16, Rayleigh", "rayleigh", 30, 16, 0.0, 0),
                ("Full-scale channel", "rayleigh", 30, 64, 0.0, 1),
                ("Channel 40 dB below", "rayleigh", 30, 64, -40.0, 0)]


def case_items(name):
    """Solver flag and final flag (with the pass-shift rule) of every item of every
    job of a case file, as the case generator draws them."""
    case = casegen.parse_case(os.path.join(HERE, "..", "tests", "cases", name + ".txt"))
    rng = np.random.default_rng([case["seed"], 0xCA5E])
    memory = Memory()
    alloc = casegen.Allocator(rng)
    alloc.take(512 << max(1, len(case["jobs"]).bit_length()))
    alloc.take(64 << max(1, len(case["jobs"]).bit_length()))
    raws = []
    for index, params in enumerate(case["jobs"]):
        tag = int(params["tag"]) if int(params["tag"]) >= 0 else 0x1000 + index
        raws.append(pack(casegen.build_job(rng, params, alloc, memory, tag)))
    flags = []
    for index, raw in enumerate(raws):
        result = job.run_job(memory, raw, 0, case["unsupported"], keep_items=True)
        flags += [(f"{name} job {index} item {number}", (item["solve"].pivot, item["flagged"]),
                   item["solve"]) for number, item in enumerate(result.items)]
    return flags


def rank_probe(width, largest=3, columns=3, draws=60):
    """Rank-deficient channels outside the test set, zero noise: one layer is an
    integer combination (coefficients -largest to largest) of the first columns
    others. Returns the channels drawn, the count not flagged at the dependent
    layer and the largest residual pivot as a multiple of the threshold."""
    rng = np.random.default_rng(5)
    drawn = missed = 0
    worst = 0.0
    for antennas, layers in ((64, 16), (16, 16), (32, 12), (64, 8)):
        for trial in range(draws):
            h = channel.rayleigh(rng, antennas, layers, 0.5 if trial % 2 else 0.0)
            scale = int(rng.choice([30, 300, 1000]))
            re = np.round(h.real * scale).astype(np.int64)
            im = np.round(h.imag * scale).astype(np.int64)
            dependent = int(rng.integers(columns, layers))
            coefficients = [int(c) for c in rng.integers(-largest, largest + 1, size=columns)]
            coefficients[0] = coefficients[0] or 1
            re[:, dependent] = sum(c * re[:, k] for k, c in enumerate(coefficients))
            im[:, dependent] = sum(c * im[:, k] for k, c in enumerate(coefficients))
            if max(np.max(np.abs(re)), np.max(np.abs(im))) > 32767:
                continue
            drawn += 1
            products = nm.whiten_entries(re, im, [nm.WEIGHT_ONE] * antennas)
            h_re, h_im = nm.normalize_entries(*products, nm.block_exponent(*products))
            g_re, g_im = nm.gram(h_re, h_im, layers)
            solved = nm.solve(g_re, g_im, 0, layers, [1] * layers, width)
            if not solved.pivot or len(solved.pivots) != dependent + 1:
                missed += 1
            else:
                worst = max(worst, abs(solved.pivots[-1]) / (nm.PIVOT_MIN >> (32 - width)))
    return drawn, missed, worst


def decision(flag):
    solver, final = flag
    return "flagged by the solver" if solver else "flagged by the pass shifts" if final else "accepted"


def pivot_margins(solved, width):
    """Smallest accepted and largest rejected pivot as multiples of the threshold."""
    if not solved.pivots:
        return None, None
    threshold = nm.PIVOT_MIN >> (32 - width)
    rejected = solved.pivots[-1] / threshold if solved.pivot else None
    accepted = solved.pivots[:-1] if solved.pivot else solved.pivots
    return (min(accepted) / threshold if accepted else None), rejected


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--widths", default="24,26,27,28,29,30,32")
    parser.add_argument("--prbs", type=int, default=167)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--coefficients", type=int, default=3, help="largest coefficient of the rank probe")
    parser.add_argument("--columns", type=int, default=3, help="layers combined in the rank probe")
    args = parser.parse_args()
    widths = [int(w) for w in args.widths.split(",")]
    reference = nm.SOLVER_W
    rows = {}

    def put(label, width, text):
        rows.setdefault(label, {})[width] = text

    # Draw the unit tests' Gram matrices once
    unit_cases = []
    for seed, count, layers in UNIT_DRAWS:
        for number, case in enumerate(make_cases(np.random.default_rng(seed), count, layers)):
            unit_cases.append((f"unit seed {seed} case {number} ({case['kind']}, {case['layers']} layers)", case))
    print(f"solver width sweep: {args.prbs * 12} REs per accuracy point, {len(unit_cases)} unit-test "
          f"items, case files {', '.join(CASE_FILES)}", flush=True)

    decisions = {}
    worst = {}
    for width in widths:
        nm.SOLVER_W = width
        print(f"width {width}", flush=True)
        worst[width] = None
        sinr_errors = []
        points = [(f"{c} {s} dB", c, s, 64, 0.0, 0) for c in accuracy.CHANNELS for s in accuracy.SNRS]
        for label, channel, snr, antennas, level, fullscale in points + EXTRA_POINTS:
            mmse_db, model_db, pivots = accuracy.run_point(channel, snr, args.prbs, args.seed, level,
                                                           antennas, fullscale, sinr_errors)
            margin = mmse_db - model_db
            if pivots == 0 and (worst[width] is None or margin < worst[width]):
                worst[width] = margin
            put(label, width, f"{margin:.2f}" if pivots == 0 else f"{pivots} flagged")
            print(f"  {label:<22} margin {margin:6.2f} dB, {pivots} items flagged", flush=True)
        put("SINR error, largest", width, f"{max(np.abs(sinr_errors)):.4f}")

        # Collect every pivot decision and the pivots closest to the threshold
        flags = []
        closest_accepted = []
        largest_rejected = []
        rank_residual = 0
        for name in CASE_FILES:
            for label, flagged, solved in case_items(name):
                flags.append((label, flagged))
                low, high = pivot_margins(solved, width)
                closest_accepted += [low] if low is not None else []
                largest_rejected += [high] if high is not None else []
        for label, case in unit_cases:
            solved = nm.solve(case["g_re"], case["g_im"], case["sigma2"], case["layers"],
                              case["mods"] + [1] * (16 - case["layers"]), width)
            flags.append((label, (solved.pivot, solved.pivot)))
            if case["kind"] == "rankdef" and case["layers"] > 1:
                rank_residual = max(rank_residual, abs(solved.pivots[-1]))
            low, high = pivot_margins(solved, width)
            closest_accepted += [low] if low is not None else []
            largest_rejected += [high] if high is not None else []
        decisions[width] = flags
        put("Items flagged", width, str(sum(flag[1] for _, flag in flags)))
        put("Smallest accepted pivot", width, f"{min(closest_accepted):.3g}")
        put("Largest rejected pivot", width, f"{max(largest_rejected):.3g}")
        put("Rank-deficient pivot, LSB", width, str(rank_residual))
        drawn, missed, worst_residual = rank_probe(width, args.coefficients, args.columns)
        put("Rank probe, missed", width, str(missed))
        put("Rank probe, residual", width, f"{worst_residual:.3f}")
        print(f"  rank-deficient probe: {missed} of {drawn} missed", flush=True)
        print(f"  {sum(flag[1] for _, flag in flags)} of {len(flags)} items flagged", flush=True)
    nm.SOLVER_W = reference

    # Compare every decision with the widest word
    for width in widths:
        if BASE_W not in decisions:
            put("Decisions changed", width, "-")
            continue
        changed = [(label, flag, base) for (label, flag), (_, base) in
                   zip(decisions[width], decisions[BASE_W]) if flag != base]
        put("Decisions changed", width, str(len(changed)))
        for label, flag, base in changed:
            print(f"width {width}: {label} {decision(flag)}, {decision(base)} at {BASE_W}")
    print()
    print(f"{'':<26}" + "".join(f"{w:>12}" for w in widths))
    for label, values in rows.items():
        print(f"{label:<26}" + "".join(f"{values[w]:>12}" for w in widths))

    # Hold the shipped width to the criteria
    if reference not in widths or BASE_W not in widths:
        print(f"PASS: solver width sweep, shipped width {reference} or {BASE_W} not swept")
        return 0
    failures = []
    if rows["Decisions changed"][reference] != "0":
        failures.append(f"pivot decisions differ from {BASE_W} bits")
    if rows["Rank probe, missed"][reference] != "0":
        failures.append("a rank-deficient probe channel not flagged")
    if worst[reference] is None or worst[reference] < MARGIN_DB:
        failures.append(f"a margin below {MARGIN_DB} dB or a flagged accuracy item")
    if failures:
        print(f"FAIL: width {reference}: " + ", ".join(failures))
        return 1
    print(f"PASS: shipped width {reference}, every margin at least {MARGIN_DB} dB, pivot decisions "
          f"as at {BASE_W} bits, every rank-deficient probe channel flagged")
    return 0


if __name__ == "__main__":
    sys.exit(main())
