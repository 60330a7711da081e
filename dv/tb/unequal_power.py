#!/usr/bin/env python3
"""Iterative mode with one strong UE: model error against MMSE, RTL against the model."""

import argparse
import os
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))
sys.path.insert(0, os.path.join(os.path.dirname(HERE), "model"))
sys.path.insert(0, HERE)

import simlib  # noqa: E402
import run_tb  # noqa: E402
from accuracy_rtl import (compare_estimates, mmse_estimates, read_estimates,  # noqa: E402
                          rebuild_case, run_rtl)
from vmd_model import job, numerics as nm  # noqa: E402
from vmd_model.descriptor import unpack  # noqa: E402

CASE = "tb_iter_unequal"
LOSS_DB = 0.3


def layer_errors(memory, raw, truth):
    """Per-layer error of the model's unbiased estimates and of exact MMSE, in dB."""
    desc = unpack(raw)
    result = job.run_job(memory, raw, keep_items=True)
    layers = desc["LAYERS"]
    sigma2 = desc["NOISE"][0] / 256.0
    data_symbols = [s for s in range(job.SYMBOLS) if desc["SYMBOL_MASK"] >> s & 1]
    items = {item["block"]: item for item in result.items}
    if len(items) != len(result.items) or desc["BLOCK"] != 0 or desc["MODE"] != 1:
        raise SystemExit("FAIL: the case needs one iterative item per one-PRB block")
    x = {line[:4]: line[4:] for line in result.estimates}

    model_err = np.zeros(layers)
    mmse_err = np.zeros(layers)
    for prb in range(desc["PRB_COUNT"]):
        unbias = items[prb]["solve"].unbias
        mmse = mmse_estimates(memory, desc, prb, sigma2)
        for d, s in enumerate(data_symbols):
            z_true = mmse(s)
            for l in range(layers):
                d_mod = 1 / np.sqrt(nm.MOD_NORM[desc["LAYER_MOD"][l]])
                x_re = np.array([x[(prb, d, re, l)][0] for re in range(12)])
                x_im = np.array([x[(prb, d, re, l)][1] for re in range(12)])
                r_re, r_im = nm.unbiased(x_re, x_im, unbias[l])
                z_model = (r_re + 1j * r_im) / 4096 * d_mod
                model_err[l] += np.sum(np.abs(z_model - truth[(s, prb)][l]) ** 2)
                mmse_err[l] += np.sum(np.abs(z_true[l] - truth[(s, prb)][l]) ** 2)
    count = desc["PRB_COUNT"] * len(data_symbols) * 12
    return 10 * np.log10(model_err / count), 10 * np.log10(mmse_err / count), result.pivot_items


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    out = os.path.join(simlib.BUILD, "unequal_power")
    os.makedirs(out, exist_ok=True)
    failures = []

    # Run the case on the RTL with the estimate dump
    simlib.build("tb_top", "vmd_tb_top", run_tb.top_sources())
    dump = os.path.join(out, CASE + "_est.txt")
    log = os.path.join(out, CASE + ".log")
    problems, folder, _, cycles = run_rtl(CASE, args.seed, dump, log)
    print(f"RTL run: {cycles} cycles, log {os.path.relpath(log, simlib.ROOT)}", flush=True)
    if not problems:
        problems = compare_estimates(read_estimates(dump),
                                     read_estimates(os.path.join(folder, "estimates.txt")))
    for problem in problems:
        print(f"  {problem}")
    if problems:
        failures.append("the RTL does not equal the model")
    else:
        print("RTL run passed, bytes and estimates equal to the model", flush=True)

    # Generate the folder here when the run wrote none
    if not folder:
        folder = os.path.join(out, "cases", CASE)
        subprocess.run([sys.executable, os.path.join(simlib.ROOT, "dv", "model", "gen_cases.py"), CASE,
                        "--out", os.path.dirname(folder), "--unsupported", ""], check=True)

    # Compare each layer's model error with exact MMSE plus the iterative loss
    memory, raw, truth = rebuild_case(CASE, folder)
    model_db, mmse_db, pivots = layer_errors(memory, raw, truth)
    print(f"{'layer':>5} {'MMSE err dB':>12} {'model err dB':>13} {'loss dB':>8}")
    for l, (m, e) in enumerate(zip(mmse_db, model_db)):
        flag = "" if e - m <= LOSS_DB else "  MISS"
        print(f"{l:>5} {m:>12.2f} {e:>13.2f} {e - m:>8.3f}{flag}", flush=True)
    if pivots:
        failures.append(f"{pivots} pivot-flagged items")
    misses = int(np.sum(model_db - mmse_db > LOSS_DB))
    if misses:
        failures.append(f"{misses} layers lose more than {LOSS_DB} dB against MMSE")

    for failure in failures:
        print(f"FAIL: {failure}")
    if failures:
        return 1
    print(f"PASS: every layer within {LOSS_DB} dB of MMSE, RTL equal to the model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
