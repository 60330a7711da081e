#!/usr/bin/env python3
"""Iterative-mode convergence against exact MMSE."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from vmd_model import casegen, job  # noqa: E402
from vmd_model import channel as ch  # noqa: E402
from vmd_model import iterative as it  # noqa: E402
from vmd_model import numerics as nm  # noqa: E402
from vmd_model.descriptor import pack  # noqa: E402
from vmd_model.memory import Memory  # noqa: E402

TARGET_DB = 0.3
ANTENNAS = 64
LAYERS = 8
RES = 12


def measured_sinr_db(z, symbols):
    """Mean over layers of 1 / mean |z - s|^2, in dB."""
    per_layer = 1.0 / np.mean(np.abs(z - symbols) ** 2, axis=1)
    return 10 * np.log10(np.mean(per_layer))


def target_run(rng, channels, snr_db, iters_list):
    sigma2 = LAYERS / 10 ** (snr_db / 10)
    rules = ["plan", "layer"]
    z_mmse, z_iter, z_iter_mu, sym = [], {}, {}, []
    for rule in rules:
        for k in iters_list:
            z_iter[(rule, k)] = []
            z_iter_mu[(rule, k)] = []
    for _ in range(channels):
        h = ch.rayleigh(rng, ANTENNAS, LAYERS)
        symbols = ch.modulate(ch.random_bits(rng, LAYERS * RES, 2), 2).reshape(LAYERS, RES)
        y = h @ symbols + ch.complex_noise(rng, (ANTENNAS, RES), sigma2)
        a = h.conj().T @ h + sigma2 * np.eye(LAYERS)
        y_mf = h.conj().T @ y
        inverse = np.linalg.inv(a)
        x = np.linalg.solve(a, y_mf)
        mu = 1 - sigma2 * np.real(np.diag(inverse))
        z_mmse.append(x / mu[:, None])
        sinr_diag = it.sinr_from_diagonal(a, sigma2, ANTENNAS)
        unbias = 1 + 1 / sinr_diag
        for rule in rules:
            for k in iters_list:
                xk = it.richardson(a, y_mf, sigma2, ANTENNAS, k, rule)
                z_iter[(rule, k)].append(xk * unbias[:, None])
                z_iter_mu[(rule, k)].append(xk / mu[:, None])
        sym.append(symbols)
    symbols = np.concatenate(sym, axis=1)
    mmse_db = measured_sinr_db(np.concatenate(z_mmse, axis=1), symbols)
    table = {}
    for key in z_iter:
        table[key] = (measured_sinr_db(np.concatenate(z_iter[key], axis=1), symbols),
                      measured_sinr_db(np.concatenate(z_iter_mu[key], axis=1), symbols))
    return mmse_db, table


def case_strong_layer(rng, trials=200):
    """(a) One layer 10 dB above seven others, nearly orthogonal channels, K = 3."""
    sigma2 = LAYERS / 100
    out = {"plan": [], "layer": []}
    for _ in range(trials):
        q, _ = np.linalg.qr(ch.rayleigh(rng, ANTENNAS, LAYERS))
        h = q * np.sqrt(ANTENNAS) + 0.1 * ch.rayleigh(rng, ANTENNAS, LAYERS)
        h[:, 0] *= np.sqrt(10)
        symbols = ch.modulate(ch.random_bits(rng, LAYERS * RES, 2), 2).reshape(LAYERS, RES)
        y = h @ symbols + ch.complex_noise(rng, (ANTENNAS, RES), sigma2)
        a = h.conj().T @ h + sigma2 * np.eye(LAYERS)
        y_mf = h.conj().T @ y
        exact = np.linalg.solve(a, y_mf)
        for rule in out:
            xk = it.richardson(a, y_mf, sigma2, ANTENNAS, 3, rule)
            out[rule].append(np.sum(np.abs(xk - exact) ** 2) / np.sum(np.abs(exact) ** 2))
    return {rule: 10 * np.log10(np.mean(v)) for rule, v in out.items()}


def case_zero_variance(rng, trials=300, snr_db=10):
    """(b) One antenna with zero noise variance, 63 at 10,000, whitening on."""
    variance = np.full(ANTENNAS, 10000.0)
    variance[0] = 0.0
    scale = np.sqrt(10 ** (snr_db / 10) * 10000 / LAYERS)
    rules = {"naive N_min 0": None, "bypass, sigma2 0": None, "nonzero N_min": None,
             "true covariance": None}
    errors = {name: [] for name in rules}
    reported = {name: [] for name in rules}
    for _ in range(trials):
        h = ch.rayleigh(rng, ANTENNAS, LAYERS) * scale
        symbols = ch.modulate(ch.random_bits(rng, LAYERS * RES, 2), 2).reshape(LAYERS, RES)
        noise = ch.complex_noise(rng, (ANTENNAS, RES), 1.0) * np.sqrt(variance)[:, None]
        y = h @ symbols + noise
        for name in rules:
            if name == "naive N_min 0":
                weights = np.where(variance > 0, 0.0, 1.0)
                sigma2 = 0.0
            elif name == "bypass, sigma2 0":
                weights = np.ones(ANTENNAS)
                sigma2 = 0.0
            elif name == "nonzero N_min":
                weights = np.ones(ANTENNAS)
                sigma2 = 10000.0
            else:
                weights = None
            if weights is None:
                cov = np.diag(variance + 1e-9)
                ci = np.linalg.inv(cov)
                a = h.conj().T @ ci @ h + np.eye(LAYERS)
                x = np.linalg.solve(a, h.conj().T @ ci @ y)
                mu = 1 - np.real(np.diag(np.linalg.inv(a)))
            else:
                hw = h * weights[:, None]
                yw = y * weights[:, None]
                a = hw.conj().T @ hw + sigma2 * np.eye(LAYERS)
                x = np.linalg.lstsq(a, hw.conj().T @ yw, rcond=None)[0]
                if sigma2 > 0:
                    mu = 1 - sigma2 * np.real(np.diag(np.linalg.inv(a)))
                else:
                    mu = np.ones(LAYERS)
            errors[name].append(np.abs(x / mu[:, None] - symbols) ** 2)
            # Report the SINR the block would use, capped at the 60 dB of its format
            reported[name].append(np.minimum(mu / np.maximum(1 - mu, 1e-30), 2.0 ** 20))
    return {name: (10 * np.log10(1.0 / np.mean(errors[name])),
                   10 * np.log10(np.mean(reported[name]))) for name in rules}


def case_spectrum(snr_db=20, iters=3, points=200001):
    """(c) Mean square of the residual polynomial over the Marchenko-Pastur
    spectrum at U/B = 1/8, unit-power channel."""
    beta = LAYERS / ANTENNAS
    low, high = (1 - np.sqrt(beta)) ** 2, (1 + np.sqrt(beta)) ** 2
    lam = np.linspace(low, high, points)[1:-1]
    density = np.sqrt((high - lam) * (lam - low)) / (2 * np.pi * beta * lam)
    density /= np.trapezoid(density, lam)
    sigma2 = LAYERS / 10 ** (snr_db / 10)
    eig = ANTENNAS * lam + sigma2
    diag = ANTENNAS + sigma2
    out = {}
    for rule in ("plan", "layer"):
        alphas, gamma = it.parameters(np.diag([diag] * LAYERS), sigma2, ANTENNAS, rule)
        poly = it.residual_polynomial(eig, alphas[0], gamma, iters, rule)
        out[rule] = float(np.trapezoid(poly ** 2 * density, lam))
    return out


def bit_accurate_run(seed, prbs, iters=3, mod=2):
    """Loss of the bit-accurate iterative job model against exact MMSE on
    the same 16-bit inputs: 64 x 8 Rayleigh at 20 dB, two data symbols."""
    rng = np.random.default_rng([seed, 8])
    params = dict(casegen.JOB_DEFAULTS)
    params.update({"mode": "iterative", "iters": iters, "antennas": ANTENNAS, "layers": LAYERS,
                   "mods": str(mod), "prb_count": prbs, "mask": "0x3", "block": 1, "snr": 20.0})
    memory = Memory()
    truth = {}
    desc = casegen.build_job(rng, params, casegen.Allocator(rng), memory, 1, truth)
    result = job.run_job(memory, pack(desc), keep_items=True)
    sigma2 = desc["NOISE"][0] / 256.0
    d_mod = 1 / np.sqrt(nm.MOD_NORM[mod])
    x = {}
    for prb, d, re, layer, i_value, q_value in result.estimates:
        x[(prb, d, re, layer)] = i_value + 1j * q_value
    z_model, z_exact, sent = [], [], []
    for prb in range(prbs):
        params_item = result.items[prb]["solve"]
        h_re, h_im = job.read_channel(memory, desc, prb, 0)
        h = (h_re + 1j * h_im)[:, :LAYERS].astype(complex)
        a = h.conj().T @ h + sigma2 * np.eye(LAYERS)
        mu = 1 - sigma2 * np.real(np.diag(np.linalg.inv(a)))
        for d in range(2):
            y_re, y_im = job.read_group(memory, desc, d, prb)
            exact = np.linalg.solve(a, h.conj().T @ (y_re + 1j * y_im)) / mu[:, None]
            z = np.zeros((LAYERS, RES), dtype=complex)
            for l in range(LAYERS):
                values = np.array([x[(prb, d, re, l)] for re in range(RES)])
                r_re, r_im = nm.unbiased(values.real.astype(np.int64), values.imag.astype(np.int64),
                                         params_item.unbias[l])
                z[l] = (r_re + 1j * r_im) / 4096 * d_mod
            z_model.append(z)
            z_exact.append(exact)
            sent.append(truth[(d, prb)])
    symbols = np.concatenate(sent, axis=1)
    return (measured_sinr_db(np.concatenate(z_exact, axis=1), symbols),
            measured_sinr_db(np.concatenate(z_model, axis=1), symbols))


def limits(rng, trials=300):
    """Loss of the rule against exact MMSE where U/B is not small."""
    out = []
    for antennas, layers, snr_db, corr, iters in ((64, 16, 20, 0.0, 3), (64, 16, 30, 0.0, 3),
                                                  (64, 16, 30, 0.5, 3), (64, 8, 20, 0.5, 3),
                                                  (16, 16, 20, 0.0, 4)):
        sigma2 = layers / 10 ** (snr_db / 10)
        exact, iterated = [], []
        for _ in range(trials):
            h = ch.rayleigh(rng, antennas, layers, corr)
            symbols = ch.modulate(ch.random_bits(rng, layers * RES, 2), 2).reshape(layers, RES)
            y = h @ symbols + ch.complex_noise(rng, (antennas, RES), sigma2)
            a = h.conj().T @ h + sigma2 * np.eye(layers)
            y_mf = h.conj().T @ y
            mu = 1 - sigma2 * np.real(np.diag(np.linalg.inv(a)))
            exact.append(np.linalg.solve(a, y_mf) / mu[:, None] - symbols)
            xk = it.richardson(a, y_mf, sigma2, antennas, iters, "layer")
            unbias = 1 + 1 / it.sinr_from_diagonal(a, sigma2, antennas)
            iterated.append(xk * unbias[:, None] - symbols)
        loss = 10 * np.log10(np.mean(np.abs(iterated) ** 2) / np.mean(np.abs(exact) ** 2))
        out.append((antennas, layers, snr_db, corr, iters, loss))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--channels", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=2026)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    print("case (c): residual polynomial mean square over the MP spectrum, U/B = 1/8, 20 dB, K = 3",
          flush=True)
    for rule, value in case_spectrum().items():
        print(f"  {rule:<6} {value:.3e}", flush=True)

    print("case (a): one layer 10 dB up, nearly orthogonal 64 x 8, K = 3, "
          "error of x_K against exact MMSE", flush=True)
    for rule, value in case_strong_layer(rng).items():
        print(f"  {rule:<6} {value:8.2f} dB", flush=True)

    print("case (b): one zero-variance antenna, 63 at 10,000, 64 x 8 at 10 dB, "
          "measured SINR of unbiased estimates", flush=True)
    print(f"  {'rule':<18} {'measured':>9} {'reported':>9}", flush=True)
    for name, (value, claim) in case_zero_variance(rng).items():
        print(f"  {name:<18} {value:6.2f} dB {claim:6.2f} dB", flush=True)

    print("limits: loss of the rule against exact MMSE, floating point", flush=True)
    for antennas, layers, snr_db, corr, iters, loss in limits(rng):
        print(f"  {antennas} x {layers}, {snr_db} dB, correlation {corr}, ITERS {iters}: {loss:6.2f} dB",
              flush=True)

    iters_list = [1, 2, 3, 4]
    print(f"target: 64 x 8 Rayleigh, 20 dB, {args.channels * RES} REs per layer", flush=True)
    mmse_db, table = target_run(rng, args.channels, 20.0, iters_list)
    print(f"  exact MMSE                     {mmse_db:7.3f} dB", flush=True)
    print(f"  {'rule':<6} {'K':>2} {'SINR dB':>9} {'loss dB':>8} {'loss, exact mu':>15}", flush=True)
    for (rule, k), (value, value_mu) in sorted(table.items()):
        print(f"  {rule:<6} {k:>2} {value:9.3f} {mmse_db - value:8.3f} {mmse_db - value_mu:15.3f}",
              flush=True)
    prbs = min(273, max(20, args.channels // 8))
    exact_db, model_db = bit_accurate_run(args.seed, prbs)
    print(f"bit-accurate job model, {prbs * 2 * RES} REs per layer: exact MMSE {exact_db:.3f} dB, "
          f"model {model_db:.3f} dB, loss {exact_db - model_db:.3f} dB", flush=True)
    loss = max(mmse_db - table[("layer", 3)][0], exact_db - model_db)
    print(f"figure: rule 'layer', three iterations (four products A x), loss "
          f"{mmse_db - table[('layer', 3)][0]:.3f} dB in floating point, "
          f"{exact_db - model_db:.3f} dB bit-accurate, against {TARGET_DB} dB")
    print(f"figure: three products A x, rule 'layer' K = 2 loses {mmse_db - table[('layer', 2)][0]:.3f} dB, "
          f"rule 'plan' K = 3 loses {mmse_db - table[('plan', 3)][0]:.3f} dB")
    if loss <= TARGET_DB:
        print("PASS: iterative mode within the convergence target")
        return 0
    print("FAIL: iterative mode misses the convergence target")
    return 1


if __name__ == "__main__":
    sys.exit(main())
