#!/usr/bin/env python3
"""Channel conditioner unit test: whitening, exponent, sigma^2, interpolation
and the normalized rows of every load against the model."""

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
BLOCKS = 10
ONE = 32768
DISTURB = ["none", "reset", "flush", "weights-flush", "weights-restart", "flush-waiting"]


def cplx_parts(words):
    words = np.asarray(words, dtype=np.int64)
    real = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    imag = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return real, imag


def make_jobs(rng, case, run):
    """Three jobs; the case decides antennas, whitening and variances."""
    jobs = []
    for slot in range(SLOTS):
        antennas = int(rng.choice([8, 16, 32, 48, 64]))
        whiten = int(rng.integers(0, 2))
        noise = rng.integers(0, 1 << 32, size=64, dtype=np.int64)
        if slot == 1:
            noise = rng.integers(0, 1 << 16, size=64, dtype=np.int64)
            noise[rng.integers(0, 64)] = 0
        if slot == 2:
            noise[:] = 0
        if case == "whiten":
            whiten = 1
            noise = (rng.integers(100, 60000, size=64) * rng.choice([1, 16, 256], size=64)).astype(np.int64)
            if slot == 1:
                noise[:] = rng.integers(1, 4)
                noise[::3] = rng.integers(1, 1 << 32, size=len(noise[::3]))
        elif case == "dead":
            antennas, whiten = 64, 1
            noise = np.full(64, 10000, dtype=np.int64)
            noise[int(rng.integers(0, 64))] = 0
            if slot == 2:
                whiten = 0
        elif case == "zero":
            noise = np.zeros(64, dtype=np.int64)
            whiten = slot % 2
        elif case == "antennas":
            antennas = 8 * (1 + (3 * run + slot) % 8)
            whiten = (run + slot) % 2
            noise = rng.integers(1, 1 << 20, size=64, dtype=np.int64)
        layers = int(rng.integers(1, min(16, antennas) + 1))
        jobs.append({"antennas": antennas, "layers": layers, "whiten": whiten, "noise": noise})
    return jobs


def make_loads(rng, ests, interp):
    """Loads of one block as (est0, est1, weight)."""
    if interp and ests == 2:
        weights = [0, ONE, int(rng.integers(1, ONE)), int(rng.integers(1, ONE)), 1, ONE - 1]
        rng.shuffle(weights)
        return [(0, 1, w) for w in weights[:int(rng.integers(2, 7))]]
    return [(est, int(rng.integers(0, 4)), 0) for est in range(ests)]


def make_case(rng, case, run):
    jobs = make_jobs(rng, case, run)
    blocks = []
    scales = ["full", "low", "full", "low", "zero", "mid"]
    for number in range(BLOCKS):
        job = int(rng.integers(0, SLOTS))
        interp = case == "interp" or (case in ("whiten", "seeds") and number % 3 == 1)
        ests = 2 if interp else int(rng.integers(1, 5))
        scale = scales[number % len(scales)]
        amplitude = {"full": 32767, "low": 327, "mid": 4000, "zero": 0}[scale]
        rows = rng.integers(-amplitude, amplitude + 1, size=(ests, jobs[job]["antennas"], 16, 2))
        if scale == "full":
            rows[0, 0, 0, 0] = -32768
        words = (rows[..., 0] & 0xFFFF) | ((rows[..., 1] & 0xFFFF) << 16)
        blocks.append({"job": job, "ests": ests, "scale": scale, "words": words,
                       "loads": make_loads(rng, ests, interp)})
    return jobs, blocks


def write_stimulus(path, jobs, blocks):
    with open(path, "w") as handle:
        for job in jobs:
            handle.write(f"{job['antennas']} {job['layers']} {job['whiten']}\n")
            handle.write(" ".join(f"{int(v):08x}" for v in job["noise"]) + "\n")
        handle.write(f"{len(blocks)}\n")
        for block in blocks:
            handle.write(f"{block['job']} {block['ests']} {len(block['loads'])}\n")
            for load in block["loads"]:
                handle.write(" ".join(str(v) for v in load) + "\n")
            for est in block["words"]:
                for row in est:
                    handle.write(" ".join(f"{int(w):08x}" for w in row) + "\n")


def expected_weights(jobs):
    result = []
    for job in jobs:
        weights, noise_job = numerics.whitening(job["noise"], job["antennas"], job["whiten"])
        result.append((weights + [numerics.WEIGHT_ONE] * (64 - len(weights)), noise_job))
    return result


def expected_loads(jobs, blocks):
    """Normalized rows, exponent, sigma^2 and zero flag of every load, in order."""
    whitening = expected_weights(jobs)
    loads = []
    for block in blocks:
        job = jobs[block["job"]]
        weights, noise_job = whitening[block["job"]]
        weights = weights[:job["antennas"]]
        full_re, full_im = cplx_parts(block["words"])
        records = [(full_re[est], full_im[est]) for est in range(block["ests"])]
        normalized, exponent, sigma2, zero = numerics.condition(records, weights, noise_job,
                                                                job["layers"])
        for est0, est1, weight in block["loads"]:
            if weight:
                n_re, n_im = numerics.interpolate(normalized[est0], normalized[est1], weight)
            else:
                n_re, n_im = normalized[est0]
            rows = (n_re & 0xFFFF) | ((n_im & 0xFFFF) << 16)
            loads.append({"rows": rows, "exp": exponent, "sigma2": sigma2, "zero": int(zero),
                          "scale": block["scale"], "weight": weight})
    return loads


def compare(path, jobs, loads):
    rows = {}
    dones = {}
    weights = {}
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
            elif fields[0] == "W":
                slot, antenna, value = map(int, fields[1:])
                weights[(slot, antenna)] = value
    failures = 0
    for slot, (expected, noise_job) in enumerate(expected_weights(jobs)):
        got = [weights.get((slot, a)) for a in range(64)]
        status = "FAIL: " if got != expected else ""
        smallest = min(expected[:jobs[slot]["antennas"]])
        print(f"{status}job {slot}: {jobs[slot]['antennas']} antennas, whiten "
              f"{jobs[slot]['whiten']}, N_job {noise_job}, smallest weight {smallest}")
        if got != expected:
            bad = [a for a in range(64) if got[a] != expected[a]][:4]
            print("  weights differ at " + ", ".join(f"{a}: {got[a]} for {expected[a]}" for a in bad))
            failures += 1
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
        print(f"{status}load {index} ({load['scale']} scale, weight {load['weight']}): exponent "
              f"{load['exp']}, sigma2 {load['sigma2']}, {len(load['rows'])} rows {'; '.join(problems)}")
        failures += bool(problems)
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--case", default="seeds",
                        choices=["seeds", "whiten", "dead", "zero", "antennas", "interp"])
    parser.add_argument("--gap", type=int, default=0)
    parser.add_argument("--start-delay", type=int, default=0,
                        help="cycles by which the third job's dispatch trails the others")
    parser.add_argument("--disturb", choices=DISTURB, default="none",
                        help="reset or flush in mid-traffic, flush while a load waits for "
                        "its block, or flush or dispatch again while the weights are "
                        "computed, before the run")
    args = parser.parse_args()
    sources = ["rtl/vmd_common.f", "rtl/vmd_mac_array.f", "rtl/vmd_chan_cond.f",
               "dv/checkers/vmd_chan_cond.f", "dv/checkers/vmd_rsqrt.f",
               "dv/units/chan_cond/tb_chan_cond.sv"]
    binary = simlib.build("chan_cond", "tb_chan_cond", sources)
    workdir = os.path.dirname(binary)
    failures = 0
    for run, seed in enumerate(int(s) for s in args.seeds.split(",")):
        print(f"seed {seed}, case {args.case}", flush=True)
        rng = np.random.default_rng(seed)
        jobs, blocks = make_case(rng, args.case, run)
        stim = os.path.join(workdir, f"stim_{args.case}_{seed}.txt")
        out = os.path.join(workdir, f"out_{args.case}_{seed}.txt")
        write_stimulus(stim, jobs, blocks)
        if os.path.exists(out):
            os.remove(out)
        disturb = DISTURB.index(args.disturb)
        plusargs = [f"+stim={stim}", f"+out={out}", f"+gap={args.gap}", f"+disturb={disturb}",
                    f"+start_delay={args.start_delay}"]
        if args.disturb == "flush-waiting":
            plusargs.append("+require_flush_waiting")
        code = simlib.run(binary, plusargs, seed=seed)
        if code != 0 or not os.path.exists(out):
            print(f"FAIL: seed {seed} simulation exited with {code}")
            failures += 1
            continue
        failures += compare(out, jobs, expected_loads(jobs, blocks))
    if failures:
        print(f"FAIL: {failures} jobs or loads differ")
        return 1
    print(f"PASS: channel conditioner, case {args.case}, seeds {args.seeds}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
