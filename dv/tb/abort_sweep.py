#!/usr/bin/env python3
"""Sweep the cycle of a CTRL.ABORT write around the events of a run without the abort."""

import argparse
import hashlib
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
import run_tb  # noqa: E402
import simlib  # noqa: E402

KINDS = ("GRAM", "FILTER", "RE", "MF", "ITER", "START", "CHAN", "WB")


def parse_target(text):
    """KIND:N[:JOB], the Nth event of a kind in the reference run, of one job for CHAN and WB."""
    fields = text.split(":")
    if fields[0] not in KINDS or len(fields) not in (2, 3):
        raise SystemExit(f"FAIL: cannot parse target '{text}'")
    return fields[0], int(fields[1]), int(fields[2]) if len(fields) == 3 else None


def parse_offsets(text):
    """A list (-3,0,5) or an inclusive range (-3:3)."""
    if ":" in text:
        low, high = (int(v) for v in text.split(":"))
        return list(range(low, high + 1))
    return [int(v) for v in text.split(",")]


def read_events(path):
    events = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) < 2 or fields[0] not in KINDS:
                raise SystemExit(f"FAIL: {path}: cannot parse '{line.strip()}'")
            events.append((fields[0], int(fields[1]), [int(v) for v in fields[2:]]))
    return events


def find_target(events, kind, number, job):
    matching = [cycle for k, cycle, detail in events
                if k == kind and (job is None or (detail and detail[0] == job))]
    return matching[number - 1] if len(matching) >= number else None


def verdict(code, text):
    return code == 0 and re.search(r"^PASS\b", text, re.M) is not None \
        and re.search(r"^FAIL\b", text, re.M) is None


def summarize(text):
    """The monitor's view of the abort, the flush and the jobs' outcome."""
    info = {"flush_presented": [], "jobs": ""}
    rose = re.search(r"^monitor: abort rose at cycle (\d+), (\d+) cycles after", text, re.M)
    if rose:
        info["abort_at"] = int(rose.group(1))
        info["lag"] = int(rose.group(2))
    seen = re.search(r"^monitor: pass presented (\w+), in flight: ?(.*)$", text, re.M)
    if seen:
        info["presented"] = seen.group(1)
        info["flight"] = seen.group(2).strip()
    reference = re.search(r"^monitor: in this cycle the reference run had ([\w,]+)", text, re.M)
    if reference:
        info["reference"] = reference.group(1)
    for flush in re.finditer(r"^monitor: flush at cycle (\d+), pass presented (\w+)", text, re.M):
        info["flush_presented"].append(flush.group(2))
    info["reads"] = {(int(g), int(c)): int(n) for g, c, n in re.findall(
        r"^ctx: job (\d+) of context (\d+) read (\d+) sample bursts", text, re.M)}
    runs = re.findall(r"^(?:case|ctx): (?:context \d+ records|jobs) (.*)$", text, re.M)
    info["jobs"] = "; ".join(runs)
    return info


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["case", "contexts"])
    parser.add_argument("case")
    parser.add_argument("--seeds", default="1", help="comma-separated seeds")
    parser.add_argument("--targets", required=True,
                        help="comma-separated KIND:N[:JOB], KIND one of " + ", ".join(KINDS))
    parser.add_argument("--offsets", default="-3:3",
                        help="cycles from each target to the first cycle of the abort")
    parser.add_argument("--backpressure", type=int, default=0)
    parser.add_argument("--abort-ctx", type=int, default=0, help="context to abort (contexts)")
    parser.add_argument("--lag", type=int, default=6,
                        help="first guess of the cycles from the CTRL write to the abort")
    parser.add_argument("--require-hit", action="store_true",
                        help="fail unless, for every seed and target, one run raises the abort "
                        "in the target's own cycle")
    parser.add_argument("--require-replay", action="store_true",
                        help="fail unless in some run another context reads samples again "
                        "(contexts)")
    parser.add_argument("--require-in-flight", default="",
                        help="fail unless every run has a pass of this type in flight when the "
                        "abort rises")
    args = parser.parse_args()

    seeds = [int(s) for s in args.seeds.split(",")]
    targets = [parse_target(t) for t in args.targets.split(",")]
    offsets = parse_offsets(args.offsets)
    digest = hashlib.sha1(" ".join(sys.argv[1:]).encode()).hexdigest()[:8]
    folder = os.path.join(simlib.BUILD, "tb", f"sweep_{args.case.replace(':', '_')}_{digest}")
    os.makedirs(folder, exist_ok=True)
    case_dir = run_tb.generate_case(args.case, os.path.join(folder, "cases"), "")
    binary = simlib.build("tb_top", "vmd_tb_top", run_tb.top_sources())
    base = [f"+out={folder}", f"+backpressure={args.backpressure}", f"+case={case_dir}",
            "+test=" + args.mode, "+abort_exact", "+check_abort_order"]
    base += ["+check_partial"] if args.mode == "case" else ["+ctx_resume"]

    failures = 0
    runs = 0
    hits = 0
    presented = 0
    withdrawn = 0
    replayed = 0
    lag = args.lag
    print(f"sweep of {args.case}: {len(seeds)} seeds, {len(targets)} targets, offsets "
          f"{offsets[0]} to {offsets[-1]} ({len(offsets)} runs each)", flush=True)
    for seed in seeds:
        reference = os.path.join(folder, f"reference_{seed}.txt")
        print(f"seed {seed}: run without the abort", flush=True)
        code, text = run(binary, base + [f"+pass_log={reference}"], seed, folder, "reference")
        if not verdict(code, text):
            failures += 1
            report_failure(f"seed {seed}: the run without the abort", text)
            continue
        reads = summarize(text)["reads"]
        events = read_events(reference)
        counts = {k: sum(1 for e in events if e[0] == k) for k in KINDS}
        print(f"seed {seed}: reference events " +
              ", ".join(f"{k} {n}" for k, n in counts.items() if n), flush=True)

        for kind, number, job in targets:
            name = f"{kind}:{number}" + ("" if job is None else f":{job}")
            target = find_target(events, kind, number, job)
            if target is None:
                failures += 1
                print(f"FAIL: seed {seed}: target {name} not in the run without the abort")
                continue
            hit = False
            for offset in offsets:
                start = target + offset - lag
                if start < 0:
                    continue
                plusargs = base + [f"+pass_reference={reference}"]
                plusargs += [f"+ctx_abort_cycle={start}", f"+ctx_abort_ctx={args.abort_ctx}"] \
                    if args.mode == "contexts" else [f"+abort_at_cycle={start}"]
                tag = f"{seed}_{name.replace(':', '_')}_{offset}"
                code, text = run(binary, plusargs, seed, folder, tag)
                runs += 1
                info = summarize(text)
                passed = verdict(code, text)
                line = f"seed {seed} {name} at {target}, offset {offset:+d}: write at {start}"
                if "abort_at" in info:
                    lag = info["lag"]
                    landed = info["abort_at"] - target
                    hit = hit or landed == 0
                    hits += landed == 0
                    presented += info.get("presented", "none") != "none"
                    line += (f", abort rose at {info['abort_at']} ({landed:+d}), pass presented "
                             f"{info.get('presented', '?')}, in flight {info.get('flight', '?')}, "
                             f"reference {info.get('reference', '?')}")
                    if args.require_in_flight and \
                            args.require_in_flight not in info.get("flight", "").split():
                        passed = False
                        print(f"FAIL: seed {seed} {name} offset {offset:+d}: no "
                              f"{args.require_in_flight} pass in flight when the abort rose")
                elif args.mode == "case":
                    passed = False
                    print(f"FAIL: seed {seed} {name} offset {offset:+d}: the monitor saw no abort")
                else:
                    line += ", no drain"
                withdrawn += sum(1 for p in info["flush_presented"] if p != "none")
                if info["flush_presented"]:
                    line += ", at the flush " + "/".join(info["flush_presented"])
                # A slice that runs again reads its samples again
                again = [g for (g, c), n in info["reads"].items()
                         if c != args.abort_ctx and n > reads.get((g, c), 0)]
                if again:
                    replayed += 1
                    line += ", samples read again for job " + ",".join(str(g) for g in again)
                if info["jobs"]:
                    line += "; " + info["jobs"]
                print(line + ("; pass" if passed else "; FAIL"), flush=True)
                if not passed:
                    failures += 1
                    report_failure(f"seed {seed} {name} offset {offset:+d}", text)
            if args.require_hit and not hit:
                failures += 1
                print(f"FAIL: seed {seed}: no run raised the abort in the cycle of {name} "
                      f"({target})")

    print(f"sweep: {runs} runs, {hits} with the abort in a target's own cycle, {presented} with "
          f"a pass presented when the abort rose, {withdrawn} flushes with a pass presented, "
          f"{replayed} with a slice run again")
    if args.require_replay and replayed == 0:
        failures += 1
        print("FAIL: no run of the sweep ran a slice again")
    if failures:
        print(f"FAIL: {failures} runs or checks of the sweep failed")
        return 1
    print(f"PASS: abort sweep of {args.case}")
    return 0


def run(binary, plusargs, seed, folder, tag):
    """Run the testbench once, keep its log and return its exit code and output."""
    args = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+seed={seed}"]
    args += plusargs
    if simlib.coverage_on("tb_top"):
        args.append("+verilator+coverage+file+" +
                    simlib.coverage_file(f"{os.path.basename(folder)}_{tag}"))
    try:
        result = subprocess.run(args, cwd=simlib.ROOT, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, timeout=900)
        code, text = result.returncode, result.stdout
    except subprocess.TimeoutExpired:
        code, text = 1, "FAIL: wall-clock time-out after 900 s\n"
    with open(os.path.join(folder, f"run_{tag}.log"), "w") as handle:
        handle.write(" ".join(args) + "\n" + text)
    return code, text


def report_failure(what, text):
    """Print a failed run's FAIL lines and the end of its output."""
    print(f"FAIL: {what}")
    lines = text.splitlines()
    fails = [line for line in lines if line.startswith("FAIL")][:10]
    for line in fails + ["  ..."] + lines[-8:]:
        print("  | " + line)


if __name__ == "__main__":
    sys.exit(main())
