#!/usr/bin/env python3
"""Time a CTRL.ABORT write at offsets from a fetch request, a descriptor read or a last write burst."""

import argparse
import hashlib
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
import abort_sweep  # noqa: E402
import run_tb  # noqa: E402
import simlib  # noqa: E402

KINDS = {"alloc": "alloc", "ar": "ar", "aw": "last_aw"}


def parse_target(text):
    """KIND:JOB, KIND one of alloc, ar and aw, JOB in case order."""
    kind, _, job = text.partition(":")
    if kind not in KINDS or not job.isdigit():
        raise SystemExit(f"FAIL: cannot parse target '{text}'")
    return kind, int(job)


def read_windows(text):
    """Cycles of every job's events in a run, from its window lines."""
    windows = {}
    for match in re.finditer(r"^window: job (\d+) context (\d+) alloc (-?\d+) ar (-?\d+) "
                             r"first_aw (-?\d+) last_aw (-?\d+)$", text, re.M):
        job, context, alloc, ar, first_aw, last_aw = (int(v) for v in match.groups())
        windows[job] = {"context": context, "alloc": alloc, "ar": ar, "first_aw": first_aw,
                        "last_aw": last_aw}
    return windows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("--targets", required=True, help="comma-separated KIND:JOB")
    parser.add_argument("--offsets", default="-2:3",
                        help="cycles from each target to the acceptance of the CTRL write")
    parser.add_argument("--require", default="",
                        help="offsets that some run must land on exactly, for every target")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lag", type=int, default=3,
                        help="first guess of the cycles from the write's start to its acceptance")
    args = parser.parse_args()

    targets = [parse_target(t) for t in args.targets.split(",")]
    offsets = abort_sweep.parse_offsets(args.offsets)
    required = set(abort_sweep.parse_offsets(args.require)) if args.require else set()
    digest = hashlib.sha1(" ".join(sys.argv[1:]).encode()).hexdigest()[:8]
    folder = os.path.join(simlib.BUILD, "tb", f"window_{args.case}_{digest}")
    os.makedirs(folder, exist_ok=True)
    case_dir = run_tb.generate_case(args.case, os.path.join(folder, "cases"), "")
    binary = simlib.build("tb_top", "vmd_tb_top", run_tb.top_sources())
    base = [f"+out={folder}", "+backpressure=0", f"+case={case_dir}", "+test=contexts",
            "+abort_exact"]

    print(f"abort window of {args.case}: run without the abort", flush=True)
    code, text = abort_sweep.run(binary, base, args.seed, folder, "reference")
    if not abort_sweep.verdict(code, text):
        abort_sweep.report_failure("the run without the abort", text)
        return 1
    windows = read_windows(text)

    failures = 0
    runs = 0
    for kind, job in targets:
        name = f"{kind}:{job}"
        if job not in windows or windows[job][KINDS[kind]] < 0:
            failures += 1
            print(f"FAIL: target {name} not in the run without the abort")
            continue
        target = windows[job][KINDS[kind]]
        context = windows[job]["context"]
        print(f"target {name}: context {context}, cycle {target} of the run without the abort",
              flush=True)
        landed = set()
        outcomes = set()
        lag = args.lag
        for offset in offsets:
            # Move the write's start until it is accepted at the offset, at most three times
            start = target + offset - lag
            for attempt in range(3):
                plusargs = base + [f"+ctx_abort_cycle={start}", f"+ctx_abort_ctx={context}",
                                   f"+window_kind={kind}", f"+window_job={job}",
                                   f"+window_target={target}"]
                code, text = abort_sweep.run(binary, plusargs, args.seed, folder,
                                             f"{kind}_{job}_{offset}")
                accepted = re.search(r"^window: abort of context \d+ accepted at cycle (\d+)$",
                                     text, re.M)
                if not accepted or int(accepted.group(1)) == target + offset:
                    break
                lag = int(accepted.group(1)) - start
                start = target + offset - lag
            runs += 1
            passed = abort_sweep.verdict(code, text)
            line = f"{name} offset {offset:+d}: write started at {start}"
            if accepted:
                at = int(accepted.group(1))
                landed.add(at - target)
                line += f", accepted at {at} ({at - target:+d})"
            else:
                passed = False
                line += ", never accepted"
            outcome = re.search(r"^window: job \d+: (.*), abort at", text, re.M)
            if outcome:
                fields = outcome.group(1).split(", ")
                outcomes.add(fields[2] if kind == "aw" else fields[1])
                line += f"; {outcome.group(1)}"
            request = re.search(r"^window: abort accepted (.*)$", text, re.M)
            if request:
                line += f"; {request.group(1)}"
            print(line + ("; pass" if passed else "; FAIL"), flush=True)
            if not passed:
                failures += 1
                abort_sweep.report_failure(f"{name} offset {offset:+d}", text)
        missing = sorted(required - landed)
        print(f"target {name}: aborts accepted at offsets {sorted(landed)}, outcomes "
              f"{sorted(outcomes)}", flush=True)
        if missing:
            failures += 1
            print(f"FAIL: target {name}: no abort accepted at offsets {missing}")

    print(f"abort window: {runs} runs")
    if failures:
        print(f"FAIL: {failures} runs or checks of the abort window failed")
        return 1
    print(f"PASS: abort window of {args.case}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
