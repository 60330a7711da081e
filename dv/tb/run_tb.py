#!/usr/bin/env python3
"""Build and run the memory model self-test and the top-level testbench."""

import argparse
import glob
import hashlib
import os
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
import simlib  # noqa: E402

TB_SOURCES = ["dv/tb/vmd_axi_mem.f", "dv/tb/vmd_axil_master.sv"]


def top_sources(filelist="rtl/vmd_top.f"):
    checkers = sorted(os.path.relpath(p, simlib.ROOT)
                      for p in glob.glob(os.path.join(simlib.ROOT, "dv", "checkers", "*.f")))
    return ([filelist] + checkers + TB_SOURCES
            + ["dv/tb/vmd_regs_dpi.cpp", "dv/tb/vmd_tb_fetch_probe.sv", "dv/tb/vmd_tb_top.sv"])


# Features that vmd_top reports as UNSUPPORTED (its FEATURES constant).
# Cases run with --as-built expect the same field code for them,
# and every other case expects the feature to work.
BUILD_UNSUPPORTED = ""

# Reduced builds: file list and the features and antenna counts they reject
VARIANTS = {
    "pe16": ("rtl/vmd_top_pe16.f", "iterative,antennas>16"),
}


def generate_case(name, out, unsupported):
    """Write the case folder with the model's generator into out and return its path."""
    result = subprocess.run([sys.executable, os.path.join(simlib.ROOT, "dv", "model", "gen_cases.py"),
                             name, "--out", out, "--unsupported", unsupported],
                            cwd=simlib.ROOT)
    folder = os.path.join(out, name.replace(":", "_"))
    if result.returncode != 0 or not os.path.isdir(folder):
        print(f"FAIL: the case generator did not write {name}")
        sys.exit(1)
    return folder


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["selftest", "case", "contexts", "ctx-regs", "regs", "reset-alone"])
    parser.add_argument("case", nargs="?", default="",
                        help="case name in dv/tests/cases, random:<seed>[:<jobs>], "
                        "built:<seed>[:<jobs>], sweep:<seed>[:<jobs>] or, for contexts, "
                        "ctx_sweep:<seed>[:<jobs>]")
    parser.add_argument("--as-built", action="store_true",
                        help="expect UNSUPPORTED for the features of BUILD_UNSUPPORTED")
    parser.add_argument("--build", choices=sorted(VARIANTS), default="",
                        help="run a reduced build in its own Verilator folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--backpressure", type=int, default=0)
    parser.add_argument("--reset-traffic", action="store_true",
                        help="reset in mid-traffic, then run the case again")
    parser.add_argument("--abort-outstanding", type=int, default=0,
                        help="abort once this many reads are outstanding")
    parser.add_argument("--inject", default="",
                        help="kind:job:offset[:resp[:ue]], kind data, chan, desc, llr, "
                        "sinr or cpl; ue picks the LLR stream")
    parser.add_argument("--abort-at-record", type=int, default=-1,
                        help="abort once this many records have arrived, then enable again")
    parser.add_argument("--abort-at-cycle", type=int, default=-1,
                        help="abort this many cycles after the doorbell, then enable again")
    parser.add_argument("--abort-at-filter", type=int, default=-1,
                        help="abort when the Nth FILTER pass is accepted, then enable again")
    parser.add_argument("--filter-iter-window", type=int, default=-1,
                        help="count only FILTER passes accepted within this many cycles "
                        "of an ITER pass")
    parser.add_argument("--require-flush-waiting", action="store_true",
                        help="fail unless a flush comes while an H load waits for its block")
    parser.add_argument("--check-partial", action="store_true",
                        help="compare the written bytes and LLR_BYTES of aborted and failed jobs")
    parser.add_argument("--check-abort-order", action="store_true",
                        help="require one run of ABORTED jobs with completed jobs after it")
    parser.add_argument("--abort-exact", action="store_true",
                        help="write CTRL.ABORT with no driver delay, so that it lands a fixed "
                        "time after its cycle")
    parser.add_argument("--pass-log", default="",
                        help="write the cycle of every pass, job start, first channel read and "
                        "slice write-back to this file")
    parser.add_argument("--pass-reference", default="",
                        help="the --pass-log file of a run without the abort, named at the abort")
    parser.add_argument("--ctx-abort-cycle", type=int, default=-1,
                        help="abort a context at this cycle after the start (contexts)")
    parser.add_argument("--ctx-abort-ctx", type=int, default=0,
                        help="the context that --ctx-abort-cycle aborts")
    parser.add_argument("--ctx-resume", action="store_true",
                        help="enable an aborted context again once its abort is done (contexts)")
    for channel in ("ar", "r", "aw", "w", "b"):
        parser.add_argument(f"--{channel}-stall", type=int, default=-1,
                            help=f"percent of cycles the {channel.upper()} channel stalls, "
                            "replacing --backpressure for it")
        parser.add_argument(f"--{channel}-stall-run", type=int, default=0,
                            help=f"cycles each {channel.upper()} stall lasts (default 1)")
    parser.add_argument("--ring-start", type=int, default=0,
                        help="start both rings at this entry, so that they wrap")
    parser.add_argument("--cpl-log2", type=int, default=0,
                        help="use a smaller completion ring than the case's")
    parser.add_argument("--cpl-hold", type=int, default=0,
                        help="cycles to keep the completion ring full after each record")
    parser.add_argument("--contexts", type=int, default=4, help="contexts of the build (ctx-regs)")
    parser.add_argument("--span-reference", type=int, default=0,
                        help="span of a reference run in cycles, compared with this run's")
    parser.add_argument("--span-tenths", type=int, default=5,
                        help="allowed distance from --span-reference in tenths of a percent")
    parser.add_argument("--span-limit", type=int, default=0,
                        help="fail when the span from the doorbell to the last write response "
                        "exceeds this many cycles")
    parser.add_argument("--reset-at", default="",
                        help="contexts: reset at each of these events in turn, then run the case "
                        "again, as comma-separated record:<job> (its record write issued) or "
                        "fetch:<job> (its descriptor read issued), jobs numbered in case order")
    parser.add_argument("--dump", action="store_true", help="write the final memory image")
    parser.add_argument("--est-dump", default="",
                        help="write every estimate that the demapper reads to this file")
    args = parser.parse_args()

    name = args.case.replace(":", "_") or args.mode
    # Give every distinct command line its own folder, so that tests run in
    # parallel on one case never write the same files
    digest = hashlib.sha1(" ".join(sys.argv[1:]).encode()).hexdigest()[:8]
    out = os.path.join(simlib.BUILD, "tb", f"{name}_{args.seed}_{digest}")
    os.makedirs(out, exist_ok=True)
    plusargs = [f"+out={out}", f"+backpressure={args.backpressure}"]
    if args.dump:
        plusargs.append("+dump")
    if args.est_dump:
        plusargs.append(f"+est_dump={os.path.abspath(args.est_dump)}")
    if args.pass_log:
        plusargs.append(f"+pass_log={os.path.abspath(args.pass_log)}")
    if args.pass_reference:
        plusargs.append(f"+pass_reference={os.path.abspath(args.pass_reference)}")
    if args.abort_exact:
        plusargs.append("+abort_exact")
    if args.check_abort_order:
        plusargs.append("+check_abort_order")

    if args.mode == "selftest":
        binary = simlib.build("tb_selftest", "vmd_tb_selftest",
                              TB_SOURCES + ["dv/tb/vmd_tb_selftest.sv"])
        return simlib.run(binary, plusargs, seed=args.seed)

    if not os.path.exists(os.path.join(simlib.ROOT, "rtl", "vmd_top.f")):
        print("FAIL: rtl/vmd_top.f not found")
        return 1
    if args.mode == "contexts":
        if not args.case:
            print("FAIL: no case named")
            return 1
        plusargs += ["+test=contexts",
                     f"+case={generate_case(args.case, os.path.join(out, 'cases'), '')}"]
        if args.reset_traffic:
            plusargs.append("+reset_kind=traffic")
        if args.ctx_abort_cycle >= 0:
            plusargs += [f"+ctx_abort_cycle={args.ctx_abort_cycle}",
                         f"+ctx_abort_ctx={args.ctx_abort_ctx}"]
        if args.ctx_resume:
            plusargs.append("+ctx_resume")
        for point, event in enumerate(e for e in args.reset_at.split(",") if e):
            kind, _, job = event.partition(":")
            if kind not in ("record", "fetch") or not job.isdigit():
                print(f"FAIL: cannot parse reset event '{event}'")
                return 1
            plusargs += [f"+ctx_reset_kind{point}={kind}", f"+ctx_reset_job{point}={job}"]
        for channel in ("ar", "r", "aw", "w", "b"):
            percent = getattr(args, f"{channel}_stall")
            if percent >= 0:
                plusargs.append(f"+{channel}_stall={percent}")
            run = getattr(args, f"{channel}_stall_run")
            if run > 0:
                plusargs.append(f"+{channel}_stall_run={run}")
    elif args.mode == "case":
        if not args.case:
            print("FAIL: no case named")
            return 1
        build_unsupported = VARIANTS[args.build][1] if args.build else BUILD_UNSUPPORTED
        unsupported = build_unsupported if args.as_built else ""
        print(f"expecting UNSUPPORTED for: {unsupported or 'nothing'}", flush=True)
        plusargs.append(f"+case={generate_case(args.case, os.path.join(out, 'cases'), unsupported)}")
        if args.reset_traffic:
            plusargs.append("+reset_kind=traffic")
        for option, value in (("ring_start", args.ring_start), ("cpl_log2", args.cpl_log2),
                              ("cpl_hold", args.cpl_hold)):
            if value:
                plusargs.append(f"+{option}={value}")
        if args.abort_outstanding:
            plusargs.append(f"+abort_outstanding={args.abort_outstanding}")
        if args.abort_at_record >= 0:
            plusargs.append(f"+abort_at_record={args.abort_at_record}")
        if args.abort_at_cycle >= 0:
            plusargs.append(f"+abort_at_cycle={args.abort_at_cycle}")
        if args.abort_at_filter > 0:
            plusargs.append(f"+abort_at_filter={args.abort_at_filter}")
        if args.filter_iter_window >= 0:
            plusargs.append(f"+filter_iter_window={args.filter_iter_window}")
        if args.check_partial:
            plusargs.append("+check_partial")
        if args.require_flush_waiting:
            plusargs.append("+require_flush_waiting")
        if args.span_reference:
            plusargs += [f"+span_reference={args.span_reference}", f"+span_tenths={args.span_tenths}"]
        if args.span_limit:
            plusargs.append(f"+span_limit={args.span_limit}")
        for channel in ("ar", "r", "aw", "w", "b"):
            percent = getattr(args, f"{channel}_stall")
            if percent >= 0:
                plusargs.append(f"+{channel}_stall={percent}")
            run = getattr(args, f"{channel}_stall_run")
            if run > 0:
                plusargs.append(f"+{channel}_stall_run={run}")
        if args.inject:
            fields = args.inject.split(":")
            plusargs += [f"+inject_kind={fields[0]}", f"+inject_job={int(fields[1])}",
                         f"+inject_offset={int(fields[2], 0):x}"]
            if len(fields) > 3:
                plusargs.append(f"+inject_resp={int(fields[3])}")
            if len(fields) > 4:
                plusargs.append(f"+inject_ue={int(fields[4])}")
    elif args.mode == "regs":
        plusargs.append("+test=regs")
    elif args.mode == "ctx-regs":
        plusargs += ["+test=ctx_regs", f"+contexts={args.contexts}"]
    else:
        plusargs.append("+test=reset")

    # Keep the coverage data of each run when the build is instrumented
    if args.build:
        print(f"reduced build {args.build}", flush=True)
        # Compile the reduced builds at -O0, because each runs two short cases
        binary = simlib.build(f"tb_top_{args.build}", "vmd_tb_top",
                              top_sources(VARIANTS[args.build][0]), brief=True)
        return simlib.run(binary, plusargs, seed=args.seed)
    binary = simlib.build("tb_top", "vmd_tb_top", top_sources())
    if simlib.coverage_on("tb_top"):
        plusargs.append("+verilator+coverage+file+" + simlib.coverage_file(os.path.basename(out)))
    return simlib.run(binary, plusargs, seed=args.seed)


if __name__ == "__main__":
    sys.exit(main())
