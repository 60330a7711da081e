#!/usr/bin/env python3
"""Accuracy of the RTL's estimates against double-precision MMSE."""

import argparse
import concurrent.futures
import math
import os
import re
import subprocess
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))
sys.path.insert(0, os.path.join(os.path.dirname(HERE), "model"))
sys.path.insert(0, HERE)

import simlib  # noqa: E402
import run_tb  # noqa: E402
from accuracy import CHANNELS, SNRS, TARGET_DB  # noqa: E402
from vmd_model import casegen, job, numerics as nm  # noqa: E402
from vmd_model.descriptor import pack, unpack  # noqa: E402
from vmd_model.memory import Memory  # noqa: E402

MIN_RES = 2000
CASE_NAMES = {"rayleigh": "rayleigh", "corr0.3": "corr03", "corr0.5": "corr05"}
LINE = re.compile(r"^-?\d+( -?\d+){6}$")


def case_name(channel, snr):
    return f"acc_{CASE_NAMES[channel]}_{snr}"


def read_estimates(path):
    """Estimates of a dump or estimates.txt, keyed by (tag, PRB, data symbol, RE, layer)."""
    lines = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not LINE.match(line):
                raise ValueError(f"{os.path.basename(path)}:{number}: cannot parse '{line}'")
            lines.append(tuple(int(v) for v in line.split()))
    return lines


def compare_estimates(rtl, model):
    """Problems found between the RTL's dump and the model's estimates, as text."""
    problems = []
    if len(rtl) != len(model):
        problems.append(f"{len(rtl)} RTL estimates against {len(model)} in the model")
    rtl_keyed = {}
    for line in rtl:
        if line[:5] in rtl_keyed:
            problems.append(f"estimate {line[:5]} read twice")
        rtl_keyed[line[:5]] = line[5:]
    differ = 0
    for line in model:
        value = rtl_keyed.get(line[:5])
        if value is None:
            problems.append(f"estimate {line[:5]} missing from the RTL dump")
        elif value != line[5:]:
            differ += 1
            if differ <= 5:
                problems.append(f"estimate {line[:5]}: RTL {value}, model {line[5:]}")
    if differ > 5:
        problems.append(f"{differ} estimates differ in all")
    extra = set(rtl_keyed) - {line[:5] for line in model}
    if extra:
        problems.append(f"{len(extra)} RTL estimates not in the model, first {min(extra)}")
    return problems[:12]


def rebuild_case(name, folder):
    """Draw the case again with its transmitted symbols; check it against the folder's image."""
    case = casegen.parse_case(os.path.join(simlib.ROOT, "dv", "tests", "cases", name + ".txt"))
    if len(case["jobs"]) != 1:
        raise SystemExit(f"FAIL: {name} must hold exactly one job")

    # Repeat the generator's draws in its order
    rng = np.random.default_rng([case["seed"], 0xCA5E])
    alloc = casegen.Allocator(rng)
    desc_log2 = max(1, math.ceil(math.log2(len(case["jobs"]) + 1)))
    desc_base = alloc.take(512 << desc_log2)
    alloc.take(64 << desc_log2)
    memory = Memory()
    truth = {}
    desc = casegen.build_job(rng, case["jobs"][0], alloc, memory, 0x1000, truth)
    raw = pack(desc)
    memory.write(desc_base, raw)

    # Require the same image, so that the symbols belong to the RTL's inputs
    image = Memory.load_hex(os.path.join(folder, "memory.hex"))
    if image.beats != memory.beats:
        raise SystemExit(f"FAIL: {name}: the redrawn image differs from memory.hex")
    return image, raw, truth


def mmse_estimates(memory, desc, prb, sigma2):
    """Unbiased double-precision MMSE of one 1-PRB block on its 16-bit inputs,
    as a function of the symbol."""
    layers = desc["LAYERS"]
    h_re, h_im = job.read_channel(memory, desc, prb, 0)
    h = (h_re + 1j * h_im)[:, :layers].astype(complex)
    a = h.conj().T @ h + sigma2 * np.eye(layers)
    mu = 1 - sigma2 * np.real(np.diag(np.linalg.inv(a)))

    def estimate(symbol):
        y_re, y_im = job.read_group(memory, desc, symbol, prb)
        y = (y_re + 1j * y_im).astype(complex)
        return np.linalg.solve(a, h.conj().T @ y) / mu[:, None]
    return estimate


def point_errors(memory, raw, truth, rtl):
    """MMSE error and RTL error in dB, as the model's accuracy run computes them."""
    desc = unpack(raw)
    result = job.run_job(memory, raw, keep_items=True,
                         unsupported=run_tb.BUILD_UNSUPPORTED.split(","))
    layers = desc["LAYERS"]
    d_mod = 1 / np.sqrt(nm.MOD_NORM[4])
    sigma2 = desc["NOISE"][0] / 256.0
    data_symbols = [s for s in range(job.SYMBOLS) if desc["SYMBOL_MASK"] >> s & 1]
    items = {item["block"]: item for item in result.items}
    if len(items) != len(result.items) or desc["BLOCK"] != 0:
        raise SystemExit("FAIL: the accuracy points need one item per one-PRB block")
    x = {(line[1], line[2], line[3], line[4]): line[5:] for line in rtl}

    mmse_err = []
    rtl_err = []
    for prb in range(desc["PRB_COUNT"]):
        unbias = items[prb]["solve"].unbias
        mmse = mmse_estimates(memory, desc, prb, sigma2)
        for d, s in enumerate(data_symbols):
            z_true = mmse(s)

            # Unbias the RTL's estimates with the model's per-layer gains
            x_re = np.array([[x[(prb, d, re, l)][0] for re in range(12)] for l in range(layers)])
            x_im = np.array([[x[(prb, d, re, l)][1] for re in range(12)] for l in range(layers)])
            z_rtl = np.zeros((layers, 12), dtype=complex)
            for l in range(layers):
                r_re, r_im = nm.unbiased(x_re[l], x_im[l], unbias[l])
                z_rtl[l] = (r_re + 1j * r_im) / 4096 * d_mod

            mmse_err.append(np.abs(z_true - truth[(s, prb)]) ** 2)
            rtl_err.append(np.abs(z_rtl - z_true) ** 2)
    res = desc["PRB_COUNT"] * 12 * len(data_symbols)
    return (10 * np.log10(np.mean(mmse_err)), 10 * np.log10(np.mean(rtl_err)),
            result.pivot_items, res)


def run_rtl(name, seed, dump, log):
    """Run one case on the RTL with the estimate dump.

    Returns the problems, the case folder, the wall-clock seconds and the job's cycles.
    """
    start = time.time()
    cmd = [sys.executable, os.path.join(HERE, "run_tb.py"), "case", name,
           "--seed", str(seed), "--est-dump", dump]
    if os.path.exists(dump):
        os.remove(dump)
    with open(log, "w") as handle:
        code = subprocess.run(cmd, cwd=simlib.ROOT, stdout=handle, stderr=subprocess.STDOUT).returncode
    seconds = time.time() - start
    with open(log) as handle:
        text = handle.read()
    problems = []
    folder = re.search(r"\+case=(\S+)", text)
    if not folder:
        problems.append("no case folder in the run's log")
    if code != 0:
        problems.append(f"run exited with {code}")
    if not re.search(r"^PASS\b", text, re.M):
        problems.append("run printed no PASS line")
    problems += [line for line in text.splitlines() if line.startswith("FAIL")][:5]
    if not os.path.exists(dump):
        problems.append("no estimate dump written")
    cycles = re.search(r"job 0 status \d+, (\d+) cycles", text)
    return problems, folder.group(1) if folder else "", seconds, cycles.group(1) if cycles else "?"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1, help="seed of the first point's run")
    args = parser.parse_args()
    out = os.path.join(simlib.BUILD, "accuracy_rtl")
    os.makedirs(out, exist_ok=True)

    # Build the testbench once
    start = time.time()
    simlib.build("tb_top", "vmd_tb_top", run_tb.top_sources())
    print(f"testbench ready in {time.time() - start:.0f} s", flush=True)

    # Run the points three at a time, then compare their estimates in order
    points = [(channel, snr) for channel in CHANNELS for snr in SNRS]
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=3)
    runs = [pool.submit(run_rtl, case_name(channel, snr), args.seed + number,
                        os.path.join(out, case_name(channel, snr) + "_est.txt"),
                        os.path.join(out, case_name(channel, snr) + ".log"))
            for number, (channel, snr) in enumerate(points)]
    rows = []
    failures = 0
    run_seconds = 0.0
    for channel, snr in points:
        name = case_name(channel, snr)
        seed = args.seed + len(rows)
        dump = os.path.join(out, name + "_est.txt")
        log = os.path.join(out, name + ".log")
        problems, folder, seconds, cycles = runs[len(rows)].result()
        run_seconds += seconds
        row = {"channel": channel, "snr": snr, "ok": False}
        count = 0
        if not problems:
            try:
                rtl = read_estimates(dump)
                model = read_estimates(os.path.join(folder, "estimates.txt"))
            except (OSError, ValueError) as error:
                rtl, model = [], []
                problems.append(str(error))
            if not problems:
                count = len(rtl)
                problems += compare_estimates(rtl, model)
            if not problems:
                memory, raw, truth = rebuild_case(name, folder)
                mmse_db, rtl_db, pivots, res = point_errors(memory, raw, truth, rtl)
                margin = mmse_db - rtl_db
                if res < MIN_RES:
                    problems.append(f"{res} REs, fewer than {MIN_RES}")
                if pivots:
                    problems.append(f"{pivots} pivot-flagged items")
                if not margin >= TARGET_DB:
                    problems.append(f"margin {margin:.2f} dB below {TARGET_DB} dB")
                row.update({"mmse": mmse_db, "rtl": rtl_db, "margin": margin, "res": res,
                            "ok": not problems})
        if problems:
            status = "; ".join(problems)
        else:
            order = "same order" if rtl == model else "other order"
            status = f"run passed, estimates identical ({order})"
        print(f"{name}: seed {seed}, {seconds:.0f} s, {cycles} cycles, {count} estimates, {status}",
              flush=True)
        if problems:
            failures += 1
            print(f"  log {os.path.relpath(log, simlib.ROOT)}", flush=True)
        rows.append(row)
    pool.shutdown()

    # Print the table
    print(f"\naccuracy of the RTL: 64 x 16, 256QAM, direct mode, 1-PRB blocks, "
          f"{run_seconds:.0f} s in the nine runs (case generation and simulation)", flush=True)
    print(f"{'channel':<10} {'SNR dB':>6} {'REs':>6} {'MMSE err dB':>12} {'RTL-MMSE dB':>12} {'margin dB':>10}")
    for row in rows:
        if "margin" in row:
            flag = "" if row["ok"] else "  MISS"
            print(f"{row['channel']:<10} {row['snr']:>6} {row['res']:>6} {row['mmse']:>12.2f} "
                  f"{row['rtl']:>12.2f} {row['margin']:>10.2f}{flag}")
        else:
            print(f"{row['channel']:<10} {row['snr']:>6} {'-':>6} {'-':>12} {'-':>12} {'-':>10}  MISS")
    if all("margin" in row for row in rows):
        print("The RTL's estimates equal the model's bit for bit and its LLRs equal the model's, so the "
              "RTL's unbiased estimates are the model's unbiasing of those estimates. They are "
              "computed here with the model's unbias function from the RTL's dumped x and the "
              "model's per-layer unbias gains.")
    if failures:
        print(f"FAIL: {failures} of {len(rows)} points failed")
        return 1
    print(f"PASS: {len(rows)} points, RTL estimates identical to the model, every margin at least "
          f"{TARGET_DB} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
