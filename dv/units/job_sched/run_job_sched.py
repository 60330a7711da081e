#!/usr/bin/env python3
"""Build and run the job scheduler testbench for one scenario, context count and seed list."""

import argparse
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
import simlib  # noqa: E402

SOURCES = ["rtl/vmd_common.f", "rtl/vmd_regs.f", "rtl/vmd_job_sched.f", "dv/checkers/vmd_regs.f",
           "dv/checkers/vmd_job_sched.f", "dv/units/job_sched/tb_job_sched.sv"]
STATES = ["fetch", "ready", "run", "invalid", "done"]


def run_seed(binary, scenario, seed):
    """Run one seed, echo its output and return (exit code, output)."""
    args = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+seed={seed}",
            f"+scenario={scenario}"]
    print(f"run {scenario} seed {seed}", flush=True)
    try:
        result = subprocess.run(args, cwd=simlib.ROOT, capture_output=True, text=True,
                                timeout=600)
    except subprocess.TimeoutExpired:
        print("FAIL: wall-clock time-out")
        return 1, ""
    sys.stdout.write(result.stdout + result.stderr)
    return result.returncode, result.stdout


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario")
    parser.add_argument("seeds", nargs="+", type=int)
    parser.add_argument("--contexts", type=int, default=1,
                        help="1 runs the register file; 2 to 4 model it in the testbench")
    args = parser.parse_args()
    top, sources, name, defines = "tb_job_sched", SOURCES, "job_sched", {}
    if args.scenario.startswith("three_"):
        # Directed cases of three jobs in flight per context, in their own testbench
        top, sources = "tb_job_sched_three", SOURCES[:-1] + ["dv/units/job_sched/tb_job_sched_three.sv"]
        name, defines = f"job_sched_three_ctx{args.contexts}", {"TB_CONTEXTS": args.contexts}
    elif args.contexts > 1:
        name, defines = f"job_sched_ctx{args.contexts}", {"TB_MULTI": 1, "TB_CONTEXTS": args.contexts}
    binary = simlib.build(name, top, sources, defines=defines,
                          flags=["-I" + os.path.join(simlib.ROOT, "dv", "units", "regs")])
    failed = 0
    seen = dict.fromkeys(STATES, 0)
    withdrawn = 0
    for seed in args.seeds:
        code, text = run_seed(binary, args.scenario, seed)
        if code != 0:
            failed += 1
        for count in re.findall(r"descriptor requests withdrawn by flush: (\d+)", text):
            withdrawn += int(count)
        match = re.search(r"slot states at abort: (.*)", text)
        if match:
            for name, count in re.findall(r"(\w+) (\d+)", match.group(1)):
                if name in seen:
                    seen[name] += int(count)

    # Abort must meet a job in every slot state over the seed list
    if args.scenario == "abort":
        print("slot states met by aborts: " + ", ".join(f"{k} {v}" for k, v in seen.items()))
        missing = [k for k, v in seen.items() if v == 0]
        print(f"descriptor requests withdrawn by flush: {withdrawn}")
        if withdrawn == 0:
            missing.append("request refused under abort")
        if missing:
            print("FAIL: no abort met a slot in state " + ", ".join(missing))
            failed += 1
    if failed:
        print(f"FAIL: {failed} problems in {len(args.seeds)} runs of {args.scenario}")
        return 1
    print(f"PASS: job_sched {args.scenario}, {args.contexts} contexts, {len(args.seeds)} seeds")
    return 0


if __name__ == "__main__":
    sys.exit(main())
