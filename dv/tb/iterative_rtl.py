#!/usr/bin/env python3
"""Iterative mode on the RTL against the model, and the model's loss against exact MMSE."""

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

LOSS_DB = 0.3


def layer_errors(memory, raw, truth):
    """Per-layer mean square error of the model's unbiased estimates and of exact MMSE."""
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
    return model_err / count, mmse_err / count, result.pivot_items


def check_layers(model_err, mmse_err):
    """Every layer's error within the loss of exact MMSE; the failures found."""
    model_db = 10 * np.log10(model_err)
    mmse_db = 10 * np.log10(mmse_err)
    print(f"{'layer':>5} {'MMSE err dB':>12} {'model err dB':>13} {'loss dB':>8}")
    for l, (m, e) in enumerate(zip(mmse_db, model_db)):
        flag = "" if e - m <= LOSS_DB else "  MISS"
        print(f"{l:>5} {m:>12.2f} {e:>13.2f} {e - m:>8.3f}{flag}", flush=True)
    misses = int(np.sum(model_db - mmse_db > LOSS_DB))
    return [f"{misses} layers lose more than {LOSS_DB} dB against MMSE"] if misses else []


def check_mean_sinr(model_err, mmse_err):
    """Mean post-equalization SINR over the layers within the loss of exact MMSE."""
    model_db = 10 * np.log10(np.mean(1 / model_err))
    mmse_db = 10 * np.log10(np.mean(1 / mmse_err))
    loss = mmse_db - model_db
    print(f"mean SINR: MMSE {mmse_db:.3f} dB, model {model_db:.3f} dB, loss {loss:.3f} dB", flush=True)
    return [f"mean SINR {loss:.3f} dB below MMSE, more than {LOSS_DB} dB"] if loss > LOSS_DB else []


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case of one iterative job with one estimate per 1-PRB block")
    parser.add_argument("--check", choices=["layers", "mean", "report"], default="layers",
                        help="every layer's error, the mean SINR over the layers, or the mean "
                             "SINR reported without the loss target (fewer iterations than the target's)")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    case = args.case
    out = os.path.join(simlib.BUILD, "iterative_rtl", case)
    os.makedirs(out, exist_ok=True)
    failures = []

    # Run the case on the RTL with the estimate dump
    simlib.build("tb_top", "vmd_tb_top", run_tb.top_sources())
    dump = os.path.join(out, case + "_est.txt")
    log = os.path.join(out, case + ".log")
    problems, folder, _, cycles = run_rtl(case, args.seed, dump, log)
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
        folder = os.path.join(out, "cases", case)
        subprocess.run([sys.executable, os.path.join(simlib.ROOT, "dv", "model", "gen_cases.py"), case,
                        "--out", os.path.dirname(folder), "--unsupported", ""], check=True)

    # Compare the model's error with exact MMSE plus the iterative loss
    memory, raw, truth = rebuild_case(case, folder)
    model_err, mmse_err, pivots = layer_errors(memory, raw, truth)
    if pivots:
        failures.append(f"{pivots} pivot-flagged items")
    if args.check == "layers":
        failures += check_layers(model_err, mmse_err)
    elif args.check == "mean":
        failures += check_mean_sinr(model_err, mmse_err)
    else:
        check_mean_sinr(model_err, mmse_err)

    for failure in failures:
        print(f"FAIL: {failure}")
    if failures:
        return 1
    if args.check == "report":
        print(f"PASS: {case} RTL equal to the model, loss reported only")
    else:
        print(f"PASS: {case} within {LOSS_DB} dB of MMSE, RTL equal to the model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
