#!/usr/bin/env python3
"""Channel conditioner unit test: random blocks at full scale and 40 dB below."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import simlib  # noqa: E402
from vmd_model import numerics  # noqa: E402

SLOTS = 3


def cplx_parts(words):
    words = np.asarray(words, dtype=np.int64)
    real = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    imag = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return real, imag


def make_case(rng, pe_max):
    jobs = []
    for slot in range(SLOTS):
        antennas = int(rng.choice([a for a in (8, 16, 32, 48, 64) if a <= pe_max]))
        layers = int(rng.integers(1, min(16, antennas) + 1))
        noise = rng.integers(0, 1 << 32, size=64, dtype=np.int64)
        if slot == 1:
            noise = rng.integers(0, 1 << 16, size=64, dtype=np.int64)
        if slot == 2:
            noise[:] = 0
        jobs.append({"antennas": antennas, "layers": layers, "noise": noise})
    blocks = []
    scales = ["full", "low", "full", "low", "zero", "mid"]
    for number in range(10):
        job = int(rng.integers(0, SLOTS))
        ests = int(rng.integers(1, 5))
        scale = scales[number % len(scales)]
        amplitude = {"full": 32767, "low": 327, "mid": 4000, "zero": 0}[scale]
        rows = rng.integers(-amplitude, amplitude + 1, size=(ests, jobs[job]["antennas"], 16, 2))
        if scale == "full":
            rows[0, 0, 0, 0] = -32768
        words = (rows[..., 0] & 0xFFFF) | ((rows[..., 1] & 0xFFFF) << 16)
        blocks.append({"job": job, "ests": ests, "scale": scale, "words": words})
    return jobs, blocks


def write_stimulus(path, jobs, blocks):
    with open(path, "w") as handle:
        for job in jobs:
            handle.write(f"{job['antennas']} {job['layers']}\n")
            handle.write(" ".join(f"{int(v):08x}" for v in job["noise"]) + "\n")
        handle.write(f"{len(blocks)}\n")
        for block in blocks:
            handle.write(f"{block['job']} {block['ests']}\n")
            for est in block["words"]:
                for row in est:
                    handle.write(" ".join(f"{int(w):08x}" for w in row) + "\n")


def expected_loads(jobs, blocks):
    """Normalized rows, exponent, sigma^2 and zero flag of every load, in order."""
    loads = []
    for block in blocks:
        job = jobs[block["job"]]
        antennas, layers = job["antennas"], job["layers"]
        weights, noise_job = numerics.whitening(job["noise"], antennas, False)
        h_re, h_im = cplx_parts(block["words"][:, :, :layers])
        p_re, p_im = numerics.whiten_entries(h_re.transpose(1, 0, 2), h_im.transpose(1, 0, 2), weights)
        exponent = numerics.block_exponent(p_re, p_im)
        zero = exponent is None
        exponent = 0 if zero else exponent
        full_re, full_im = cplx_parts(block["words"])
        records = [(full_re[est], full_im[est]) for est in range(block["ests"])]
        _, _, sigma2, _ = numerics.condition(records, weights, noise_job, layers)
        for est in range(block["ests"]):
            n_re, n_im = numerics.normalize_entries(p_re[:, est, :], p_im[:, est, :], exponent)
            rows = np.zeros((antennas, 16), dtype=np.int64)
            rows[:, :layers] = (n_re & 0xFFFF) | ((n_im & 0xFFFF) << 16)
            loads.append({"rows": rows, "exp": exponent, "sigma2": sigma2, "zero": int(zero),
                          "scale": block["scale"]})
    return loads


def compare(path, loads):
    rows = {}
    dones = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "R":
                index, hreg, row = int(fields[1]), int(fields[2]), int(fields[3])
                data = int(fields[4], 16)
                words = [(data >> (32 * k)) & 0xFFFFFFFF for k in range(16)]
                rows.setdefault(index, {})[row] = (hreg, words)
            elif fields[0] == "D":
                index, hreg, exponent, sigma2, zero = map(int, fields[1:])
                dones[index] = (hreg, exponent, sigma2, zero)
    failures = 0
    for index, load in enumerate(loads):
        got_rows = rows.get(index, {})
        done = dones.get(index)
        problems = []
        if done is None:
            problems.append("no hload_done")
        else:
            if done[0] != index % 2:
                problems.append(f"register {done[0]}")
            if done[1:] != (load["exp"], load["sigma2"], load["zero"]):
                problems.append(f"exponent, sigma2, zero {done[1:]}, expected "
                                f"{(load['exp'], load['sigma2'], load['zero'])}")
        if sorted(got_rows) != list(range(len(load["rows"]))):
            problems.append(f"rows {sorted(got_rows)[:4]}...")
        else:
            for row, (hreg, words) in got_rows.items():
                if hreg != index % 2 or words != [int(w) for w in load["rows"][row]]:
                    problems.append(f"row {row} differs")
                    break
        status = "FAIL: " if problems else ""
        print(f"{status}load {index} ({load['scale']} scale): exponent {load['exp']}, "
              f"sigma2 {load['sigma2']}, {len(load['rows'])} rows {'; '.join(problems)}")
        failures += bool(problems)
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--gap", type=int, default=0)
    parser.add_argument("--disturb", choices=["none", "reset", "flush"], default="none",
                        help="reset or flush in mid-traffic before the run")
    args = parser.parse_args()
    sources = ["rtl/vmd_common.f", "rtl/vmd_mac_array.f", "rtl/vmd_chan_cond.f",
               "dv/checkers/vmd_chan_cond.f", "dv/units/chan_cond/tb_chan_cond.sv"]
    binary = simlib.build("chan_cond", "tb_chan_cond", sources)
    workdir = os.path.dirname(binary)
    failures = 0
    for seed in [int(s) for s in args.seeds.split(",")]:
        print(f"seed {seed}", flush=True)
        rng = np.random.default_rng(seed)
        jobs, blocks = make_case(rng, 64)
        stim = os.path.join(workdir, f"stim_{seed}.txt")
        out = os.path.join(workdir, f"out_{seed}.txt")
        write_stimulus(stim, jobs, blocks)
        if os.path.exists(out):
            os.remove(out)
        disturb = ["none", "reset", "flush"].index(args.disturb)
        plusargs = [f"+stim={stim}", f"+out={out}", f"+gap={args.gap}", f"+disturb={disturb}"]
        code = simlib.run(binary, plusargs, seed=seed)
        if code != 0 or not os.path.exists(out):
            print(f"FAIL: seed {seed} simulation exited with {code}")
            failures += 1
            continue
        failures += compare(out, expected_loads(jobs, blocks))
    if failures:
        print(f"FAIL: {failures} loads differ")
        return 1
    print(f"PASS: channel conditioner, seeds {args.seeds}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
