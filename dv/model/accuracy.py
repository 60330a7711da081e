#!/usr/bin/env python3
"""Fixed-point accuracy of the model against double-precision MMSE."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from vmd_model import casegen, job, numerics as nm  # noqa: E402
from vmd_model.descriptor import pack  # noqa: E402
from vmd_model.memory import Memory  # noqa: E402

TARGET_DB = 15.0
CHANNELS = ["rayleigh", "corr0.3", "corr0.5"]
SNRS = [10, 20, 30]


def run_point(channel, snr, prbs, seed, level=0.0, antennas=64, fullscale=0, sinr_errors=None):
    """Errors of one point: one job of one-PRB blocks in one data symbol.

    sinr_errors, if given, receives the error in dB of every layer's SINR
    against exact MMSE.
    """
    rng = np.random.default_rng([seed, int(snr), CHANNELS.index(channel) if channel in CHANNELS else 9])
    params = dict(casegen.JOB_DEFAULTS)
    params.update({"antennas": antennas, "layers": 16, "mods": "4", "prb_count": prbs, "mask": "0x1",
                   "block": 1, "snr": snr, "channel": channel, "level": level, "fullscale": fullscale})
    memory = Memory()
    truth = {}
    desc = casegen.build_job(rng, params, casegen.Allocator(rng), memory, 1, truth)
    raw = pack(desc)
    result = job.run_job(memory, raw, keep_items=True)
    d_mod = 1 / np.sqrt(nm.MOD_NORM[4])
    sigma2 = desc["NOISE"][0] / 256.0

    est = {}
    for prb, _, re, layer, i_value, q_value in result.estimates:
        est[(prb, re, layer)] = (i_value, q_value)
    mmse_err = []
    model_err = []
    # Compare r * d with unbiased MMSE on the same 16-bit inputs
    for prb in range(prbs):
        item = result.items[prb]
        h_re, h_im = job.read_channel(memory, desc, prb, 0)
        h = (h_re + 1j * h_im)[:, :16].astype(complex)
        y_re, y_im = job.read_group(memory, desc, 0, prb)
        y = (y_re + 1j * y_im).astype(complex)
        a = h.conj().T @ h + sigma2 * np.eye(16)
        x_true = np.linalg.solve(a, h.conj().T @ y)
        mu = 1 - sigma2 * np.real(np.diag(np.linalg.inv(a)))
        z_true = x_true / mu[:, None]
        if sinr_errors is not None and not item["flagged"]:
            sinr = np.array(item["solve"].sinr[:16]) / 4096
            sinr_errors += list(10 * np.log10(sinr * (1 - mu) / mu))
        x_re = np.array([[est[(prb, re, l)][0] for re in range(12)] for l in range(16)])
        x_im = np.array([[est[(prb, re, l)][1] for re in range(12)] for l in range(16)])
        z_model = np.zeros((16, 12), dtype=complex)
        for l in range(16):
            r_re, r_im = nm.unbiased(x_re[l], x_im[l], item["solve"].unbias[l])
            z_model[l] = (r_re + 1j * r_im) / 4096 * d_mod
        symbols = truth[(0, prb)]
        mmse_err.append(np.abs(z_true - symbols) ** 2)
        model_err.append(np.abs(z_model - z_true) ** 2)
    mmse_db = 10 * np.log10(np.mean(mmse_err))
    model_db = 10 * np.log10(np.mean(model_err))
    return mmse_db, model_db, result.pivot_items


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--prbs", type=int, default=167)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--level", type=float, default=0.0, help="sample level in dB")
    args = parser.parse_args()
    print(f"accuracy: 64 x 16, 256QAM, {args.prbs * 12} REs per point, sample level {args.level} dB", flush=True)
    print(f"{'channel':<10} {'SNR dB':>6} {'MMSE err dB':>12} {'model-MMSE dB':>14} {'margin dB':>10}", flush=True)
    misses = 0
    for channel in CHANNELS:
        for snr in SNRS:
            mmse_db, model_db, pivots = run_point(channel, snr, args.prbs, args.seed, args.level)
            margin = mmse_db - model_db
            flag = "" if margin >= TARGET_DB and pivots == 0 else "  MISS"
            misses += bool(flag)
            print(f"{channel:<10} {snr:>6} {mmse_db:>12.2f} {model_db:>14.2f} {margin:>10.2f}{flag}", flush=True)
    if misses:
        print(f"FAIL: {misses} of {len(CHANNELS) * len(SNRS)} points below the {TARGET_DB} dB margin")
        return 1
    print(f"PASS: every point at least {TARGET_DB} dB below the MMSE error")
    return 0


if __name__ == "__main__":
    sys.exit(main())
