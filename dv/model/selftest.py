#!/usr/bin/env python3
"""Self-tests of the reference model, one group per command-line name."""

import argparse
import os
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from vmd_model import casegen, channel as ch, contexts, job, numerics as nm  # noqa: E402
from vmd_model.descriptor import DEFS, completion_record, pack, unpack  # noqa: E402
from vmd_model.fixed import recip, rsqrt  # noqa: E402
from vmd_model.memory import Memory  # noqa: E402

MOD_NAMES = {1: "QPSK", 2: "16QAM", 3: "64QAM", 4: "256QAM"}


class Checker:
    def __init__(self):
        self.failures = 0
        self.checks = 0

    def check(self, condition, message):
        self.checks += 1
        if not condition:
            self.failures += 1
            print(f"FAIL: {message}", flush=True)

    def finish(self, name):
        if self.failures:
            print(f"FAIL: {name}: {self.failures} of {self.checks} checks failed")
            return 1
        print(f"PASS: {name}: {self.checks} checks")
        return 0


def test_constellation(c):
    """Mapping against py3gpp's nrSymbolModulate, every bit pattern."""
    from py3gpp import nrSymbolModulate
    for mod, name in MOD_NAMES.items():
        qm = nm.QM[mod]
        patterns = np.array([[(v >> (qm - 1 - k)) & 1 for k in range(qm)] for v in range(1 << qm)])
        ours = ch.modulate(patterns, mod)
        ref = np.asarray(nrSymbolModulate(patterns.reshape(-1).astype(np.int8), name)).reshape(-1)
        error = float(np.max(np.abs(ours - ref)))
        print(f"{name}: {1 << qm} points, largest difference {error:.2e}", flush=True)
        c.check(error < 1e-12, f"{name} mapping differs from nrSymbolModulate by {error}")
        c.check(abs(np.mean(np.abs(ours) ** 2) - 1) < 1e-12, f"{name} mean power")


def exact_maxlog(r, per_dim):
    """Exact max-log metrics of one dimension in the units of the nested form."""
    levels = np.arange(-(1 << per_dim) + 1, 1 << per_dim, 2)
    bits = np.zeros((len(levels), per_dim), dtype=int)
    for index, level in enumerate(levels):
        for pattern in range(1 << per_dim):
            b = np.array([[(pattern >> (per_dim - 1 - k)) & 1 for k in range(per_dim)]])
            if ch.pam_levels(b, per_dim)[0] == level:
                bits[index] = b[0]
    out = []
    for k in range(per_dim):
        d1 = np.min([(r - p) ** 2 for p, b in zip(levels, bits) if b[k] == 1], axis=0)
        d0 = np.min([(r - p) ** 2 for p, b in zip(levels, bits) if b[k] == 0], axis=0)
        out.append((d1 - d0) / 4)
    return out


def test_llr(c):
    """LLR signs on every point, metric shapes and magnitudes."""
    for mod, name in MOD_NAMES.items():
        qm = nm.QM[mod]
        per_dim = qm // 2
        d = 1 / np.sqrt(nm.MOD_NORM[mod])
        patterns = np.array([[(v >> (qm - 1 - k)) & 1 for k in range(qm)] for v in range(1 << qm)])
        points = ch.modulate(patterns, mod)
        x_re = np.round(points.real * 4096).astype(np.int64)
        x_im = np.round(points.imag * 4096).astype(np.int64)
        unbias = int(round(4096 / d))
        sinr = 10 * 4096
        scale = nm.llr_scale_from_sinr(sinr, mod)
        r_re, r_im = nm.unbiased(x_re, x_im, unbias)
        out = nm.llrs(r_re, r_im, scale, mod)
        signs_ok = np.all((out > 0) == (patterns == 0)) and np.all(out != 0)
        print(f"{name}: signs of {out.size} LLRs on the constellation points "
              f"{'match' if signs_ok else 'differ'}", flush=True)
        c.check(signs_ok, f"{name}: a positive LLR must mean bit 0")

        # Compare nested metrics with exact max-log next to each boundary
        r = np.linspace(-(1 << per_dim) - 1, (1 << per_dim) + 1, 4001)
        nested = nm.bit_metrics(np.round(r * 4096).astype(np.int64), per_dim)
        exact = exact_maxlog(r, per_dim)
        worst = 0.0
        for k in range(per_dim):
            near = np.abs(exact[k]) <= 1.0
            worst = max(worst, float(np.max(np.abs(nested[k][near] / 4096 - exact[k][near]))))
        print(f"{name}: nested metrics against exact max-log near the boundaries, "
              f"largest difference {worst:.2e}", flush=True)
        c.check(worst < 1e-3, f"{name}: nested metric differs from max-log near a boundary")

        # Compare magnitudes with 16 d^2 SINR * metric, in LSB of 1/4
        rng = np.random.default_rng(mod)
        for sinr_db in (-5.0, 0.0, 10.0, 25.0):
            sinr_q = int(round(10 ** (sinr_db / 10) * 4096))
            scale = nm.llr_scale_from_sinr(sinr_q, mod)
            r_int = rng.integers(-(1 << (per_dim + 12)), 1 << (per_dim + 12), 2000)
            out = nm.llrs(r_int, r_int, scale, mod)
            metric = nm.bit_metrics(r_int, per_dim)
            ideal = np.stack([16 * d * d * (sinr_q / 4096) * metric[k] / 4096 for k in range(per_dim)], 1)
            ideal = np.clip(ideal, -127, 127)
            error = float(np.max(np.abs(out[:, 0::2] - ideal)))
            c.check(error <= 1.0, f"{name} at {sinr_db} dB: LLR off by {error} LSB")
        print(f"{name}: LLR magnitudes within 1 LSB of the real-valued weight from -5 to 25 dB",
              flush=True)


def test_functions(c):
    """Reciprocal, reciprocal square root, whitening and the SINR report."""
    rng = np.random.default_rng(7)
    worst = 0.0
    for value in list(rng.integers(1, 1 << 40, 5000)) + [1, 2, 3, (1 << 30), (1 << 40) - 1]:
        y, n = recip(int(value))
        worst = max(worst, abs(y * 2.0 ** -(n + 30) * int(value) - 1))
    print(f"recip: largest relative error {worst:.2e}", flush=True)
    c.check(worst < 2e-9, "recip error")
    worst = 0.0
    for value in list(rng.integers(1, 1 << 32, 5000)) + [1, 2, 3, (1 << 32) - 1]:
        y, n = rsqrt(int(value))
        worst = max(worst, abs(y * 2.0 ** -(30 + n / 2) * np.sqrt(int(value)) - 1))
    print(f"rsqrt: largest relative error {worst:.2e}", flush=True)
    c.check(worst < 6e-6, "rsqrt error")

    noise = [0] + [10000 * 256] * 63
    weights, n_job = nm.whitening(noise, 64, True)
    c.check(n_job == 10000 * 256, "N_min over the nonzero variances")
    c.check(weights[0] == 65536 and all(w == 65536 for w in weights), "weights of zero and N_min antennas")
    weights, n_job = nm.whitening([0] * 64, 64, True)
    c.check(n_job == 0 and all(w == 65536 for w in weights), "all-zero variances")
    noise = list(rng.integers(1 << 8, 1 << 31, 64))
    weights, n_job = nm.whitening(noise, 64, True)
    ideal = np.sqrt(min(noise) / np.array(noise, dtype=float)) * 65536
    error = float(np.max(np.abs(np.array(weights) - ideal)))
    print(f"whitening weights: largest error {error:.2f} LSB of UQ1.16", flush=True)
    c.check(error <= 1.0, "whitening weight error")
    weights, n_job = nm.whitening(noise, 64, False)
    c.check(abs(n_job - np.mean(noise)) <= 1.0, "mean noise variance without whitening")
    weights, n_job = nm.whitening(noise, 24, False)
    c.check(abs(n_job / np.mean(noise[:24]) - 1) < 1e-6, "mean over 24 antennas")

    h0 = rng.integers(-32768, 32768, (64, 16))
    h1 = rng.integers(-32768, 32768, (64, 16))
    worst = 0.0
    for weight in (0, 1, 12345, 16384, 32767, 32768):
        got, _ = nm.interpolate((h0, h0), (h1, h1), weight)
        ideal = h0 + weight / 32768 * (h1 - h0)
        worst = max(worst, float(np.max(np.abs(got - ideal))))
        c.check(np.all(got >= -32768) and np.all(got <= 32767), "interpolation range")
    print(f"interpolation: largest error {worst} LSB", flush=True)
    c.check(worst <= 0.5, "interpolation rounding")

    for db in (-20.0, -10.0, 0.0, 13.3, 30.0, 50.0):
        value = int(round(10 ** (db / 10) * 4096))
        report = nm.sinr_db(value) / 256
        c.check(abs(report - db) < 0.05, f"SINR report at {db} dB gives {report}")
    c.check(nm.sinr_db(0) == -32768, "zero SINR report")
    c.check(nm.sinr_report([4096, 4096 * 3]) == nm.sinr_db(8192), "report mean")
    print("SINR report within 0.05 dB from -20 to 50 dB", flush=True)


def test_solver(c):
    """Solver against numpy.linalg.inv, pivot flag and pass shifts."""
    rng = np.random.default_rng(11)
    configs = [(64, 16, 30, 0.0), (64, 16, 10, 0.5), (64, 8, 20, 0.3), (16, 16, 30, 0.0),
               (8, 8, 40, 0.0), (64, 1, 20, 0.0), (32, 4, 0, 0.0)]
    for antennas, layers, snr_db, corr in configs:
        worst_ainv = worst_sinr = 0.0
        for _ in range(20):
            h = ch.rayleigh(rng, antennas, layers, corr)
            scale = 2 ** 15 / 4 / np.sqrt(layers)
            re, im = ch.quantize(h, scale)
            noise = layers * scale ** 2 / 10 ** (snr_db / 10)
            weights, n_job = nm.whitening([int(round(noise * 256))] * antennas, antennas, False)
            p_re, p_im = nm.whiten_entries(re, im, weights)
            e = nm.block_exponent(p_re, p_im)
            h_re, h_im = nm.normalize_entries(p_re, p_im, e)
            sigma2 = nm.normalized_sigma2(n_job, e)
            g_re, g_im = nm.gram(h_re, h_im, layers)
            res = nm.solve(g_re, g_im, sigma2, layers, [2] * layers)
            c.check(not res.pivot, f"{antennas}x{layers} at {snr_db} dB flagged")
            if res.pivot:
                continue
            a = g_re + 1j * g_im + sigma2 * np.eye(layers)
            inverse = np.linalg.inv(a)
            model = (res.ainv_re[:layers, :layers] + 1j * res.ainv_im[:layers, :layers]) * 2.0 ** -res.exponent
            peak = np.max(np.abs(np.diag(inverse)))
            worst_ainv = max(worst_ainv, float(np.max(np.abs(model - inverse)) / peak))
            g = sigma2 * np.real(np.diag(inverse))
            sinr = (1 - g) / g
            got = np.array(res.sinr[:layers]) / 4096
            worst_sinr = max(worst_sinr, float(np.max(np.abs(got / sinr - 1))))
            f_shift, x_shift, ok = nm.pass_shifts(res.exponent, e)
            w_re, w_im = nm.filter_w(res.ainv_re, res.ainv_im, h_re, h_im, layers, f_shift)
            c.check(ok and max(np.max(np.abs(w_re)), np.max(np.abs(w_im))) < 32767,
                    f"{antennas}x{layers}: W saturated or estimate scale inexact")
        print(f"solve {antennas}x{layers} at {snr_db} dB, correlation {corr}: A^-1 error "
              f"{worst_ainv:.2e} of its peak, SINR relative error {worst_sinr:.2e}", flush=True)
        c.check(worst_ainv < 2 ** -13, f"{antennas}x{layers}: A^-1 error {worst_ainv}")
        c.check(worst_sinr < 1e-3, f"{antennas}x{layers}: SINR error {worst_sinr}")

    # Check that a rank-deficient channel with zero noise raises the pivot flag
    for antennas, layers in ((64, 16), (16, 16), (8, 3), (32, 12)):
        flagged = 0
        worst = 0
        for trial in range(30):
            h = ch.rayleigh(rng, antennas, layers, 0.5 if trial % 2 else 0.0)
            re, im = ch.quantize(h, int(rng.choice([30, 300, 2000])))
            j = int(rng.integers(2, layers))
            re[:, j] = re[:, 0] - 2 * re[:, 1]
            im[:, j] = im[:, 0] - 2 * im[:, 1]
            products = nm.whiten_entries(re, im, [65536] * antennas)
            e = nm.block_exponent(*products)
            h_re, h_im = nm.normalize_entries(*products, e)
            g_re, g_im = nm.gram(h_re, h_im, layers)
            res = nm.solve(g_re, g_im, 0, layers, [1] * layers)
            flagged += res.pivot
            worst = max(worst, abs(res.pivots[-1]))
        print(f"rank-deficient {antennas}x{layers}, zero noise: {flagged} of 30 flagged, "
              f"largest failing pivot {worst} LSB", flush=True)
        c.check(flagged == 30, f"rank-deficient {antennas}x{layers} not always flagged")
        threshold = nm.PIVOT_MIN >> (32 - nm.SOLVER_W)
        c.check(worst < threshold // 4, f"rank-deficient {antennas}x{layers}: pivot {worst} LSB "
                f"against a threshold of {threshold}")
    c.check(nm.block_exponent(np.zeros((8, 16), np.int64), np.zeros((8, 16), np.int64)) is None,
            "zero block")


def test_records(c):
    """Completion records, validation order, addresses and the hex format."""
    record = completion_record(0xA5A5_0001, 1, 13, 3, 0x1234, 0xDEAD_BEC0, 777, 99)
    c.check(len(record) == 64, "record length")
    c.check(int.from_bytes(record[0:4], "little") == 0xA5A5_0001, "TAG at byte 0")
    c.check(record[4] == 1 and record[5] == 13 and record[6] == 1, "STATUS, DETAIL, FLAGS")
    c.check(int.from_bytes(record[8:10], "little") == 0x1234, "DESC_INDEX at byte 8")
    c.check(int.from_bytes(record[12:16], "little") == 3, "PIVOT_BLOCKS at byte 12")
    c.check(int.from_bytes(record[16:24], "little") == 0xDEAD_BEC0, "ERROR_ADDR at byte 16")
    c.check(int.from_bytes(record[24:28], "little") == 777, "LLR_BYTES at byte 24")
    c.check(int.from_bytes(record[28:32], "little") == 99, "CYCLES at byte 28")
    c.check(record[7] == 0 and record[10:12] == b"\0\0" and record[32:] == bytes(32), "other bytes zero")

    rng = np.random.default_rng(3)
    base = dict(casegen.JOB_DEFAULTS)
    base.update({"antennas": 16, "layers": 4, "ues": "1,3", "mods": "1,3", "prb_count": 3,
                 "prb_start": 7, "mask": "0x0606", "snr": 20})
    for index, field in enumerate(casegen.INVALID_FIELDS):
        params = dict(base, invalid=field)
        desc = casegen.build_job(rng, params, casegen.Allocator(rng), Memory(), index)
        code = job.validate(unpack(pack(desc)))
        c.check(code == DEFS["VMD_FIELD_" + field], f"broken {field} gives code {code}")
    desc = casegen.build_job(rng, base, casegen.Allocator(rng), Memory(), 1)
    c.check(job.validate(unpack(pack(desc))) == 0, "valid descriptor")
    desc["MODE"] = 1
    c.check(job.validate(unpack(pack(desc)), ["iterative"]) == DEFS["VMD_FIELD_UNSUPPORTED"],
            "unsupported feature")
    desc["MODE"] = 0
    c.check(job.validate(unpack(pack(desc)), ["antennas>16"]) == 0, "16 antennas within the limit")
    c.check(job.validate(unpack(pack(desc)), ["antennas>8"]) == DEFS["VMD_FIELD_UNSUPPORTED"],
            "16 antennas above the limit")
    print(f"validation: {len(casegen.INVALID_FIELDS)} rules give their codes", flush=True)

    # Check LLR chunk addresses and the byte count of one job
    memory = Memory()
    desc = casegen.build_job(rng, base, casegen.Allocator(rng), memory, 5)
    result = job.run_job(memory, pack(desc), 4)
    data_symbols = 4
    expected = sum(12 * n * nm.QM[m] for n, m in ((1, 1), (3, 3))) * 3 * data_symbols
    c.check(result.llr_bytes == expected, f"LLR_BYTES {result.llr_bytes} against {expected}")
    c.check(int.from_bytes(result.record[24:28], "little") == expected, "LLR_BYTES in the record")
    c.check(int.from_bytes(result.record[8:10], "little") == 4, "DESC_INDEX in the record")
    chunks = [(a, len(d)) for a, d in result.writes if len(d) != 32]
    for u, (count, mod) in enumerate(((1, 1), (3, 3))):
        size = 12 * count * nm.QM[mod]
        addresses = sorted(a for a, n in chunks if n == size)
        wanted = [desc["LLR_BASE"][u] + (d * 3 + p) * size for d in range(4) for p in range(3)]
        c.check(addresses == sorted(wanted), f"UE {u} chunk addresses")
    sinr_writes = [a for a, d in result.writes if len(d) == 32]
    c.check(sinr_writes == [desc["SINR_BASE"] + 32 * b for b in range(3)], "SINR record addresses")
    print("addresses: LLR chunks, SINR records and LLR_BYTES follow the interface formulas", flush=True)

    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "image.hex")
        memory.save_hex(path)
        again = Memory.load_hex(path)
        c.check(again.beats == memory.beats, "hex image round trip")
        line = open(path).read().splitlines()[1]
        first = sorted(memory.beats)[0]
        c.check(line[-2:] == f"{memory.beats[first][0]:02x}", "byte 0 is the last two digits")


def test_pivot_job(c):
    """Rank-deficient and zero channels and out-of-range pass shifts give flagged items and zero LLRs."""
    for kind, layers in (("rankdef", 4), ("zero", 4), ("shift_range", 14)):
        rng = np.random.default_rng(5)
        params = dict(casegen.JOB_DEFAULTS)
        params.update({"antennas": 16, "layers": layers, "mods": "2", "prb_count": 1, "block": 1,
                       "mask": "0x30", "time": "interp", "est": 2, "noise": "zero", "channel": kind})
        memory = Memory()
        desc = casegen.build_job(rng, params, casegen.Allocator(rng), memory, 9)
        result = job.run_job(memory, pack(desc), keep_items=True)
        if kind == "shift_range":
            c.check(all(not item["solve"].pivot and not item["shift_in_range"] for item in result.items),
                    "shift_range: items must pass the solver and fail the shift range")
        llr = b"".join(d for a, d in result.writes if len(d) != 32)
        sinr = [d for a, d in result.writes if len(d) == 32]
        c.check(result.pivot_items == 2, f"{kind}: {result.pivot_items} flagged items, expected 2")
        c.check(result.record[6] == 1, f"{kind}: pivot flag in FLAGS")
        c.check(llr == bytes(len(llr)), f"{kind}: LLRs of flagged items must be zero")
        c.check(all(np.frombuffer(s, "<i2")[0] == -32768 for s in sinr), f"{kind}: SINR report")
        print(f"{kind} channel, zero noise: {result.pivot_items} items flagged, "
              f"{len(llr)} LLR bytes all zero", flush=True)


def test_accuracy_short(c):
    """Three accuracy points at 480 REs each."""
    import accuracy
    for channel, snr in (("rayleigh", 30), ("corr0.5", 30), ("corr0.3", 10)):
        mmse_db, model_db, pivots = accuracy.run_point(channel, snr, 40, 77)
        margin = mmse_db - model_db
        print(f"{channel} at {snr} dB: MMSE error {mmse_db:.2f} dB, model error {model_db:.2f} dB, "
              f"margin {margin:.2f} dB", flush=True)
        c.check(margin >= accuracy.TARGET_DB and pivots == 0, f"{channel} at {snr} dB: margin {margin:.2f}")
    mmse_db, model_db, _ = accuracy.run_point("rayleigh", 20, 20, 78, level=-40.0)
    print(f"samples 40 dB below: MMSE error {mmse_db:.2f} dB, model error {model_db:.2f} dB", flush=True)
    c.check(model_db < mmse_db, "estimates 40 dB below full scale")


def test_cases(c):
    """Case folders from the committed definitions and two seeds."""
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    names = sorted(f[:-4] for f in os.listdir(os.path.join(root, "dv", "tests", "cases")) if f.endswith(".txt"))
    build = os.environ.get("VMD_BUILD", os.path.join(root, "build"))
    for name in names + ["random:1", "random:2"]:
        if name.startswith("random:"):
            case = casegen.random_case(int(name.split(":")[1]))
        else:
            case = casegen.parse_case(os.path.join(root, "dv", "tests", "cases", name + ".txt"))

        # Leave the rate runs to their long tests, which generate them in full
        if any(line.startswith(("max_cycles", "slot_limit", "latency_limit")) for line in case["setup"]):
            print(f"case {name}: rate run, generated by its long test", flush=True)
            continue
        folder = os.path.join(build, "model_selftest", name.replace(":", "_"))
        results = casegen.generate(case, folder, log=lambda text: None)
        if casegen.is_contexts(case):
            files = ["memory.hex", "expect.hex", "ctx_setup.txt"]
            c.check(all(os.path.exists(os.path.join(folder, f)) for f in files), f"{name}: files")
            jobs = [line for line in open(os.path.join(folder, "ctx_setup.txt")) if line.startswith("job ")]
            c.check(len(jobs) == len(results), f"{name}: {len(jobs)} job lines for {len(results)} jobs")
            print(f"case {name}: {len(results)} jobs over contexts, statuses {[r.status for r in results]}",
                  flush=True)
            continue
        files = ["memory.hex", "expect.hex", "regions.txt", "setup.txt", "estimates.txt"]
        c.check(all(os.path.exists(os.path.join(folder, f)) for f in files), f"{name}: files")
        expect = Memory.load_hex(os.path.join(folder, "expect.hex"))
        regions = [line.split() for line in open(os.path.join(folder, "regions.txt"))]
        for kind, address, length in regions:
            data = expect.read(int(address, 16), int(length))
            c.check(len(data) == int(length), f"{name}: region {kind} {address}")
        statuses = [r.status for r in results]
        print(f"case {name}: {len(results)} jobs, statuses {statuses}, {len(regions)} regions", flush=True)


def float_job_estimates(memory, desc):
    """Unbiased MMSE estimates of a job from its memory in double precision,
    following the interface's whitening and interpolation rules."""
    layers = desc["LAYERS"]
    antennas = desc["ANTENNAS"]
    noise = np.array(desc["NOISE"][:antennas], dtype=float) / 256
    nonzero = noise[noise > 0]
    if desc["WHITEN"] and len(nonzero):
        n_min = nonzero.min()
        weights = np.where(noise > 0, np.sqrt(n_min / np.where(noise > 0, noise, 1)), 1.0)
        sigma2 = n_min
    else:
        weights = np.ones(antennas)
        sigma2 = noise.mean()
    block_prbs = job.BLOCK_PRBS[desc["BLOCK"]]
    out = {}
    for item in job.items_of(desc):
        kind, value = item["select"]
        for symbol, d in item["symbols"]:
            for prb in range(desc["PRB_COUNT"]):
                b = prb // block_prbs
                records = [job.read_channel(memory, desc, b, e) for e in range(desc["EST_COUNT"])]
                hs = [(re + 1j * im)[:, :layers] * weights[:, None] for re, im in records]
                h = hs[value] if kind == "hold" else hs[0] + value / 32768 * (hs[1] - hs[0])
                y_re, y_im = job.read_group(memory, desc, symbol, prb)
                y = (y_re + 1j * y_im) * weights[:, None]
                a = h.conj().T @ h + sigma2 * np.eye(layers)
                x = np.linalg.solve(a, h.conj().T @ y)
                mu = 1 - sigma2 * np.real(np.diag(np.linalg.inv(a)))
                out[(prb, d)] = x / mu[:, None]
    return out


def test_sweep(c):
    """Random jobs of every feature against double-precision MMSE."""
    for seed in range(100, 106):
        case = casegen.random_case(seed, 4)
        rng = np.random.default_rng([seed, 1])
        for index, params in enumerate(case["jobs"]):
            params = dict(params, invalid="", level=0.0)
            memory = Memory()
            truth = {}
            desc = casegen.build_job(rng, params, casegen.Allocator(rng), memory, index, truth)
            result = job.run_job(memory, pack(desc), keep_items=True)
            reference = float_job_estimates(memory, desc)
            layers = desc["LAYERS"]
            mods = desc["LAYER_MOD"][:layers]
            block_prbs = job.BLOCK_PRBS[desc["BLOCK"]]
            items = job.items_of(desc)
            per_block = len(items)
            x = {}
            for prb, d, re, layer, i_value, q_value in result.estimates:
                x.setdefault((prb, d), np.zeros((layers, 12), dtype=complex))[layer, re] = i_value + 1j * q_value
            model_err = mmse_err = 0.0
            for (prb, d), values in x.items():
                item_index = next(n for n, item in enumerate(items) if d in [v[1] for v in item["symbols"]])
                solved = result.items[(prb // block_prbs) * per_block + item_index]["solve"]
                z = np.zeros((layers, 12), dtype=complex)
                for l in range(layers):
                    r_re, r_im = nm.unbiased(np.real(values[l]).astype(np.int64),
                                             np.imag(values[l]).astype(np.int64), solved.unbias[l])
                    z[l] = (r_re + 1j * r_im) / 4096 / np.sqrt(nm.MOD_NORM[mods[l]])
                symbol = [s for s in range(14) if desc["SYMBOL_MASK"] >> s & 1][d]
                model_err += np.sum(np.abs(z - reference[(prb, d)]) ** 2)
                mmse_err += np.sum(np.abs(reference[(prb, d)] - truth[(symbol, prb)]) ** 2)
            margin = 10 * np.log10(mmse_err / max(model_err, 1e-30))
            label = (f"seed {seed} job {index}: {desc['ANTENNAS']}x{layers}, block {block_prbs}, "
                     f"{'interp' if desc['TIME_MODE'] else 'hold'}, whiten {desc['WHITEN']}")
            print(f"{label}: margin {margin:.1f} dB", flush=True)
            c.check(margin >= 15.0 and result.pivot_items == 0, f"{label}: margin {margin:.1f} dB")


def test_stream(c):
    """LLR streams decoded by hard decision and remapped with nrSymbolModulate
    give back the transmitted symbols; SINR reports match measured SINR."""
    from py3gpp import nrSymbolModulate
    rng = np.random.default_rng(31)
    params = dict(casegen.JOB_DEFAULTS)
    params.update({"antennas": 64, "layers": 10, "ues": "1,2,3,4", "mods": "qpsk,16qam,64qam,256qam",
                   "prb_start": 17, "prb_count": 3, "mask": "0x2a54", "snr": 45, "unaligned": 1})
    memory = Memory()
    truth = {}
    desc = casegen.build_job(rng, params, casegen.Allocator(rng), memory, 3, truth)
    result = job.run_job(memory, pack(desc))
    image = Memory()
    for address, data in result.writes:
        image.write(address, data)
    data_symbols = [s for s in range(14) if desc["SYMBOL_MASK"] >> s & 1]
    errors = 0
    for u, (first, count, mod) in enumerate(job.ue_layout(desc)):
        qm = nm.QM[mod]
        length = 12 * count * qm * desc["PRB_COUNT"] * len(data_symbols)
        stream = np.frombuffer(image.read(desc["LLR_BASE"][u], length), dtype=np.int8)
        bits = (stream < 0).astype(np.int8).reshape(len(data_symbols), desc["PRB_COUNT"], 12, count, qm)
        for d, symbol in enumerate(data_symbols):
            for p in range(desc["PRB_COUNT"]):
                mapped = np.asarray(nrSymbolModulate(bits[d, p].reshape(-1), MOD_NAMES[mod])).reshape(12, count)
                sent = truth[(symbol, p)][first:first + count].T
                errors += int(np.sum(np.abs(mapped - sent) > 1e-6))
        print(f"UE {u}: {count} layers of {MOD_NAMES[mod]}, {length} LLR bytes remapped", flush=True)
    c.check(errors == 0, f"{errors} symbols differ after hard decision and remapping")
    print(f"hard decisions of every stream give the transmitted symbols ({errors} errors)", flush=True)

    # Compare reported SINR with SINR measured from the unbiased estimates
    for snr in (5, 15, 25):
        params = dict(casegen.JOB_DEFAULTS)
        params.update({"antennas": 64, "layers": 16, "mods": "qpsk", "prb_count": 40, "mask": "0x0001",
                       "block": 1, "snr": snr})
        memory = Memory()
        truth = {}
        desc = casegen.build_job(rng, params, casegen.Allocator(rng), memory, 4, truth)
        result = job.run_job(memory, pack(desc), keep_items=True)
        errors = []
        reported = []
        x = {}
        for prb, d, re, layer, i_value, q_value in result.estimates:
            x[(prb, re, layer)] = i_value + 1j * q_value
        for prb in range(40):
            solved = result.items[prb]["solve"]
            for layer in range(16):
                values = np.array([x[(prb, re, layer)] for re in range(12)])
                r_re, r_im = nm.unbiased(values.real.astype(np.int64), values.imag.astype(np.int64),
                                         solved.unbias[layer])
                z = (r_re + 1j * r_im) / 4096 / np.sqrt(2)
                errors.append(np.abs(z - truth[(0, prb)][layer]) ** 2)
                reported.append(solved.sinr[layer] / 4096)
        measured_db = 10 * np.log10(1 / np.mean(errors))
        reported_db = 10 * np.log10(1 / np.mean(1 / (np.array(reported))))
        print(f"64 x 16 at {snr} dB: measured SINR {measured_db:.2f} dB, reported {reported_db:.2f} dB", flush=True)
        c.check(abs(measured_db - reported_db) < 0.5, f"reported SINR at {snr} dB")


def test_iterative(c):
    """Bit-accurate iterative parameters against their real-valued rule."""
    from vmd_model import iterative as it
    rng = np.random.default_rng(41)
    for antennas, layers, snr_db in ((64, 8, 20), (64, 16, 10), (16, 16, 30), (32, 2, 0)):
        worst_alpha = worst_sinr = worst_gamma = 0.0
        for _ in range(10):
            h = ch.rayleigh(rng, antennas, layers)
            re, im = ch.quantize(h, 2 ** 15 / 4 / np.sqrt(layers))
            noise = layers * (2 ** 15 / 4) ** 2 / layers / 10 ** (snr_db / 10)
            weights, n_job = nm.whitening([int(round(noise * 256))] * antennas, antennas, False)
            products = nm.whiten_entries(re, im, weights)
            e = nm.block_exponent(*products)
            h_re, h_im = nm.normalize_entries(*products, e)
            sigma2 = nm.normalized_sigma2(n_job, e)
            g_re, g_im = nm.gram(h_re, h_im, layers)
            params = nm.iter_prepare(g_re, g_im, sigma2, layers, antennas, [2] * layers)
            a = g_re + 1j * g_im + sigma2 * np.eye(layers)
            alphas, gamma = it.parameters(a, sigma2, antennas, "layer")
            got = np.array([params.steps[l][0] * 2.0 ** (15 - params.steps[l][1] - 30 + 16 - params.shift)
                            for l in range(layers)])
            worst_alpha = max(worst_alpha, float(np.max(np.abs(got / alphas - 1))))
            worst_gamma = max(worst_gamma, abs(params.gamma / 32768 - gamma))
            sinr = it.sinr_from_diagonal(a, sigma2, antennas)
            worst_sinr = max(worst_sinr, float(np.max(np.abs(np.array(params.sinr[:layers]) / 4096 / sinr - 1))))
        print(f"{antennas}x{layers} at {snr_db} dB: alpha error {worst_alpha:.1e}, gamma error "
              f"{worst_gamma:.1e}, SINR error {worst_sinr:.1e}", flush=True)
        c.check(worst_alpha < 1e-4, f"{antennas}x{layers}: alpha")
        c.check(worst_gamma < 0.02, f"{antennas}x{layers}: gamma")
        c.check(worst_sinr < 1e-3, f"{antennas}x{layers}: SINR")

    import convergence
    exact_db, model_db = convergence.bit_accurate_run(5, 40)
    print(f"64 x 8 job at 20 dB, ITERS 3: exact MMSE {exact_db:.2f} dB, model {model_db:.2f} dB", flush=True)
    c.check(exact_db - model_db < 0.5, "bit-accurate iterative job loss")


def test_contexts(c):
    """Slices against the interface's table, and slice bytes that tile each job's regions."""
    table = [(273, 1, 16, [16] * 17 + [1]), (68, 1, 16, [16] * 4 + [4]), (10, 2, 3, [4, 4, 2]),
             (10, 4, 5, [8, 2]), (12, 4, 16, [12]), (20, 1, 0, [20])]
    for count, block, slice_prbs, lengths in table:
        spans = contexts.slices(count, block, slice_prbs)
        c.check([n for _, n in spans] == lengths,
                f"{count} PRBs, block {block}, SLICE_PRBS {slice_prbs}: slices {spans}")
        c.check(all(first % block == 0 for first, _ in spans),
                f"{count} PRBs, block {block}: a slice starts inside a block")
    print(f"slice table: {len(table)} rows of the interface", flush=True)

    # Every byte of a job's LLR and SINR regions belongs to exactly one slice
    rng = np.random.default_rng(7)
    for trial in range(40):
        block = int(rng.choice([1, 2, 4]))
        count = int(rng.integers(1, 40))
        layers = int(rng.integers(1, 17))
        sizes = casegen._draw_ue_sizes(rng, layers)
        mods = [int(rng.integers(1, 5)) for _ in sizes]
        mask = int(rng.integers(1, 1 << 14))
        layer_mod, layer_ue = [0] * 16, [0] * 16
        layer = 0
        for u, size in enumerate(sizes):
            for _ in range(size):
                layer_mod[layer], layer_ue[layer] = mods[u], u
                layer += 1
        desc = {"BLOCK": casegen.BLOCK_CODE[block], "SYMBOL_MASK": mask, "PRB_COUNT": count,
                "LAYERS": layers, "LAYER_MOD": layer_mod, "LAYER_UE": layer_ue,
                "LLR_BASE": [0x100000 * (u + 1) + 7 * u for u in range(16)], "SINR_BASE": 0x2000003}
        owner = {}
        slice_prbs = int(rng.integers(0, 20))
        for k, (first, length) in enumerate(contexts.slices(count, block, slice_prbs)):
            for address, size in contexts.slice_ranges(desc, first, length):
                for a in range(address, address + size):
                    c.check(a not in owner, f"trial {trial}: byte {a:#x} in slices {owner.get(a)} and {k}")
                    owner[a] = k
        wanted = set()
        for address, size in job.llr_regions(desc):
            wanted.update(range(address, address + size))
        wanted.update(range(desc["SINR_BASE"], desc["SINR_BASE"] + 32 * -(-count // block)))
        c.check(set(owner) == wanted, f"trial {trial}: slice bytes differ from the job's regions")
    print("slice bytes: 40 random jobs tiled exactly", flush=True)


GROUPS = {"contexts": test_contexts, "constellation": test_constellation, "llr": test_llr, "functions": test_functions,
          "solver": test_solver, "records": test_records, "pivot": test_pivot_job,
          "accuracy": test_accuracy_short, "cases": test_cases, "sweep": test_sweep,
          "stream": test_stream, "iterative": test_iterative}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("group", choices=sorted(GROUPS))
    args = parser.parse_args()
    checker = Checker()
    GROUPS[args.group](checker)
    return checker.finish(args.group)


if __name__ == "__main__":
    sys.exit(main())
