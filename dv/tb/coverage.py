#!/usr/bin/env python3
"""Line, branch and cover-property coverage of the top-level tests, with the targets."""

import argparse
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.dirname(HERE))
sys.path.insert(0, HERE)
import run_tests  # noqa: E402
import simlib  # noqa: E402

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
EXCLUSIONS = os.path.join(HERE, "coverage_exclusions.txt")

# The test plan's cover points: every cover of its own checker, the sequencer's cross-job
# and abort covers, and the full covers of the queues that top_fifo_fill fills. The other
# unit covers are reported but required only by the unit testbenches that reach them.
PLAN_CHECKER = os.path.join("dv", "checkers", "vmd_cover_checker.sv")
PLAN_UNIT_COVERS = {"c_final_held_across_jobs", "c_filter_held_by_iter", "c_wslot_direct_to_iter",
                    "c_wslot_iter_to_direct", "c_abort_re_in_flight", "c_abort_iter_in_flight",
                    "c_abort_filter_in_flight", "c_abort_filter_iter_in_flight"}
PLAN_FULL_FIFOS = ["u_rd_engine.u_ar_fifo", "u_rd_engine.u_burst_fifo",
                   "u_rd_engine.g_splitter[*].u_splitter.u_request_fifo",
                   "u_ldl_solver.u_item_fifo", "u_demapper.out_fifo",
                   "u_demapper.sinr_report.record_queue",
                   "u_wr_engine.u_stage.u_in_fifo", "u_wr_engine.u_addr.u_cmd_fifo",
                   "u_wr_engine.u_axi.u_beat_fifo",
                   "u_wr_engine.u_sinr_payload_fifo"]
PLAN_FULL_COVERS = {f"{fifo}.u_fifo_checker.{name}" for fifo in PLAN_FULL_FIFOS
                    for name in ("c_full", "c_push_pop_full")}
PLAN_FULL_COVERS.add("u_rd_engine.u_axi_rd_checker.c_full_outstanding")


def select_tests():
    """(name, command) of every top-level test of the test suite, in manifest order."""
    return [(name, command) for name, suite, command in run_tests.load_entries()
            if suite == "test" and run_tests.build_key(command) == "tb_top"]


def data_files(name):
    return sorted(glob.glob(os.path.join(simlib.BUILD, "coverage", "data", name, "*.dat")))


def run_test(name, command, logdir):
    """Run one test on the coverage build, as the test suite does under CI."""
    env = dict(os.environ, VMD_COVERAGE="tb_top", VMD_TEST=name)
    for stale in data_files(name):
        os.remove(stale)
    log = os.path.join(logdir, name + ".log")
    start = time.time()
    with open(log, "w") as handle:
        code = subprocess.run(command, shell=True, cwd=ROOT, env=env, stdout=handle,
                              stderr=subprocess.STDOUT).returncode
    with open(log) as handle:
        passed = run_tests.verdict(code, handle.read())
    return name, passed, time.time() - start


def load_exclusions():
    """[(file, first line, last line, reason)] from the exclusion list; a bad line fails."""
    rules = []
    with open(EXCLUSIONS) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = re.match(r"(rtl/\S+?)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)$", line)
            if not match:
                raise SystemExit(f"FAIL: {os.path.relpath(EXCLUSIONS, ROOT)}:{number}: cannot parse '{line}'")
            first = int(match.group(2)) if match.group(2) else 0
            last = int(match.group(3) or match.group(2) or 10 ** 9)
            rules.append((match.group(1), first, last, match.group(4)))
    return rules


def read_points(path):
    """Every point of a merged data file as (fields, count)."""
    points = []
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            match = re.match(r"C '(.*)' (\d+)$", line.strip())
            if match:
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                              if "\x02" in item)
                points.append((fields, int(match.group(2))))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=2)
    args = parser.parse_args()
    os.environ["VMD_COVERAGE"] = "tb_top"
    workdir = os.path.join(simlib.BUILD, "coverage")
    logdir = os.path.join(workdir, "logs")
    os.makedirs(logdir, exist_ok=True)
    tests = select_tests()
    rules = load_exclusions()
    start = time.time()

    # Bring the coverage build up to date, then rerun each test whose data is missing or older
    import run_tb  # noqa: E402
    binary = simlib.build("tb_top", "vmd_tb_top", run_tb.top_sources())
    built = os.path.getmtime(binary)
    stale = [(n, c) for n, c in tests
             if not data_files(n) or any(os.path.getmtime(f) < built for f in data_files(n))]
    print(f"{len(tests)} top-level tests, {len(tests) - len(stale)} with data from this build", flush=True)
    failed = []
    if stale:
        print(f"running {len(stale)} tests on the coverage build on {args.jobs} jobs", flush=True)
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(run_test, name, command, logdir) for name, command in stale]
            for future in concurrent.futures.as_completed(futures):
                name, passed, seconds = future.result()
                print(f"  {'pass' if passed else 'failed':7s} {name} ({seconds:.0f} s)", flush=True)
                if not passed:
                    failed.append(name)
    missing = [n for n, _ in tests if not data_files(n)]
    data = [f for n, _ in tests for f in data_files(n)]

    # Merge every run's data
    merged = os.path.join(workdir, "merged.dat")
    if not data:
        print("FAIL: no coverage data")
        return 1
    result = subprocess.run(["verilator_coverage", "--write", merged] + data, cwd=ROOT,
                            capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        print(result.stdout + result.stderr)
        print("FAIL: verilator_coverage could not merge the runs")
        return 1
    print(f"merged {len(data)} data files in {time.time() - start:.0f} s", flush=True)

    # Sort the points into RTL line and branch points and cover properties
    totals = {}
    excluded = {}
    covers = []
    sources = {}
    for fields, count in read_points(merged):
        name = fields.get("f", "")
        if name not in sources:
            sources[name] = os.path.relpath(os.path.realpath(os.path.join(ROOT, name)), ROOT)
        source = sources[name]
        kind = fields.get("t", "")
        if kind == "user" or fields.get("page", "").startswith("v_user"):
            covers.append((fields.get("h", "") + "." + fields.get("o", ""), source,
                           fields.get("l", ""), count))
            continue
        if kind not in ("line", "branch") or not source.startswith("rtl" + os.sep):
            continue
        line = int(fields.get("l", "0") or 0)
        rule = next((r for r in rules if r[0] == source and r[1] <= line <= r[2]), None)
        if rule:
            excluded.setdefault(rule, 0)
            excluded[rule] += 1
            continue
        entry = totals.setdefault((source, kind), [0, 0])
        entry[0] += count > 0
        entry[1] += 1

    # Per-file table, least covered lines first
    files = sorted({source for source, _ in totals})

    def column(hit, total):
        return f"{hit:6d}/{total:<6d} {percent(hit, total):6.1f}"

    print(f"{'RTL file':28s} {'Lines':>13s} {'%':>6s} {'Branches':>13s} {'%':>6s}")
    for source in sorted(files, key=lambda f: percent(*totals.get((f, "line"), (0, 0)))):
        print(f"{os.path.basename(source):28s} "
              + " ".join(column(*totals.get((source, k), (0, 0))) for k in ("line", "branch")))
    summary = {}
    for kind in ("line", "branch"):
        summary[kind] = [sum(v[i] for (_, k), v in totals.items() if k == kind) for i in (0, 1)]
    print(f"{'total':28s} " + " ".join(column(*summary[k]) for k in ("line", "branch")))

    # Exclusions, each with its reason
    print(f"{sum(excluded.values())} unhit points excluded by "
          f"{os.path.relpath(EXCLUSIONS, ROOT)}:")
    for (source, first, last, reason), count in sorted(excluded.items()):
        where = source if first == 0 else f"{source}:{first}" + (f"-{last}" if last != first else "")
        print(f"  {count:4d} {where}: {reason}")
    unused = [r for r in rules if r not in excluded]
    for source, first, last, _ in unused:
        print(f"  unused exclusion: {source}:{first}-{last}")

    # Every cover property, from the test plan's checker and the unit checkers
    def planned(cover):
        below_top = cover[0].partition(".dut.")[2].rsplit(".", 1)[0]
        return (cover[1] == PLAN_CHECKER or cover[0].rsplit(".", 1)[-1] in PLAN_UNIT_COVERS
                or below_top in PLAN_FULL_COVERS)
    hit = [c for c in covers if c[3] > 0]
    plan = [c for c in covers if planned(c)]
    plan_hit = [c for c in plan if c[3] > 0]
    print(f"cover properties: {len(hit)} of {len(covers)} hit, "
          f"{len(plan_hit)} of the test plan's {len(plan)}")
    for where, source, line, count in sorted(covers):
        if count == 0:
            kind = "test plan" if planned((where, source)) else "unit, not required"
            print(f"  never hit ({kind}): {where} ({source}:{line})")

    failures = []
    present = {c[0].partition(".dut.")[2].rsplit(".", 1)[0] for c in covers}
    absent = sorted(PLAN_FULL_COVERS - present)
    if absent:
        failures.append("test plan covers not in the data: " + ", ".join(absent))
    if missing:
        failures.append("no coverage data from " + ", ".join(missing))
    if failed:
        failures.append("tests failed on the coverage build: " + ", ".join(sorted(failed)))
    if not summary["line"][1]:
        failures.append("no line points in rtl/")
    if not plan:
        failures.append("no test plan cover properties in the data")
    for kind, target in (("line", LINE_TARGET), ("branch", BRANCH_TARGET)):
        value = percent(*summary[kind])
        if value < target:
            failures.append(f"{kind} coverage {value:.1f} percent, below {target:.0f}")
    if len(plan_hit) < len(plan):
        failures.append(f"{len(plan) - len(plan_hit)} test plan cover properties never hit")
    for failure in failures:
        print("FAIL: " + failure)
    if failures:
        return 1
    print(f"PASS: {percent(*summary['line']):.1f} percent of line and "
          f"{percent(*summary['branch']):.1f} percent of branch points of rtl/ from {len(data)} runs "
          f"of {len(tests)} tests, {len(plan)} test plan cover properties hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
