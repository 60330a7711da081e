#!/usr/bin/env python3
"""Run a fixed set of top-level tests with line and toggle coverage and report it per RTL file."""

import argparse
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

# Direct directed tests, error tests and the as-built sweeps of dv/tb/tests.txt
DIRECTED = ["top_regs", "top_reset_alone", "top_smoke", "top_layers", "top_mods", "top_ues",
            "top_prbs", "top_masks", "top_unaligned", "top_back_to_back", "top_exponent",
            "top_corners", "top_pivot", "top_whitening", "top_invalid", "top_ring_wrap",
            "top_cpl_full", "top_hold_intervals", "top_shift_range", "top_antennas",
            "top_exponent_packed", "top_blocks", "top_interp", "top_blocks_interp", "top_whiten"]
ERRORS = ["top_reset_traffic", "top_slverr_data", "top_slverr_chan", "top_decerr_llr",
          "top_desc_read_error", "top_abort_outstanding", "top_slverr_sinr", "top_decerr_data",
          "top_decerr_chan", "top_slverr_cpl"]
ERROR_PREFIXES = ["top_packed_"]
SWEEPS = ["top_sweep_1", "top_sweep_2", "top_sweep_3", "top_sweep_4",
          "top_slot40", "top_random_1", "top_random_2", "top_random_3", "top_random_4",
          "top_built_1", "top_built_2", "top_built_3", "top_built_4"]


def select_tests():
    """(name, command) of the coverage set, in manifest order."""
    tests = []
    with open(os.path.join(ROOT, "dv", "tb", "tests.txt")) as handle:
        for line in handle:
            fields = line.split(None, 2)
            if len(fields) < 3 or line.startswith("#"):
                continue
            name, suite, command = fields
            if suite == "test" and (name in DIRECTED + ERRORS + SWEEPS
                                    or any(name.startswith(p) for p in ERROR_PREFIXES)):
                tests.append((name, command.strip()))
    missing = sorted(set(DIRECTED + ERRORS + SWEEPS) - {name for name, _ in tests})
    if missing:
        raise SystemExit("FAIL: not in dv/tb/tests.txt: " + ", ".join(missing))
    return tests


def run_test(name, command, build, logdir):
    env = dict(os.environ, VMD_BUILD=build, VMD_COVERAGE="1")
    log = os.path.join(logdir, name + ".log")
    start = time.time()
    with open(log, "w") as handle:
        code = subprocess.run(command, shell=True, cwd=ROOT, env=env, stdout=handle,
                              stderr=subprocess.STDOUT).returncode
    text = open(log).read()
    passed = code == 0 and re.search(r"^PASS\b", text, re.M) and not re.search(r"^FAIL\b", text, re.M)
    return name, bool(passed), time.time() - start


def read_points(path):
    """{(RTL file, type): [points hit, points]} from a merged coverage data file."""
    totals = {}
    sources = {}
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            match = re.match(r"C '(.*)' (\d+)$", line.strip())
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            name = fields.get("f", "")
            if name not in sources:
                sources[name] = os.path.relpath(os.path.realpath(os.path.join(ROOT, name)), ROOT)
            source = sources[name]
            if not source.startswith("rtl" + os.sep):
                continue
            entry = totals.setdefault((source, fields.get("t", "")), [0, 0])
            entry[0] += int(match.group(2)) > 0
            entry[1] += 1
    return totals


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--report-only", action="store_true", help="merge the data of an earlier run")
    args = parser.parse_args()
    build = os.path.join(os.environ.get("VMD_BUILD", os.path.join(ROOT, "build")), "coverage")
    logdir = os.path.join(build, "logs")
    os.makedirs(logdir, exist_ok=True)
    tests = select_tests()

    # Run the tests with the coverage build
    if not args.report_only:
        for stale in glob.glob(os.path.join(build, "tb", "*", "coverage.dat")):
            os.remove(stale)
        print(f"running {len(tests)} top-level tests with coverage on {args.jobs} jobs", flush=True)
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(run_test, name, cmd, build, logdir) for name, cmd in tests]
            for future in concurrent.futures.as_completed(futures):
                name, passed, seconds = future.result()
                print(f"  {'pass' if passed else 'failed':7s} {name} ({seconds:.0f} s)", flush=True)

    # Merge the data of every run
    data = sorted(glob.glob(os.path.join(build, "tb", "*", "coverage.dat")))
    if len(data) < len(tests):
        print(f"FAIL: {len(data)} coverage files for {len(tests)} tests")
        return 1
    merged = os.path.join(build, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + data, cwd=ROOT,
                            capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        print("FAIL: verilator_coverage could not merge the runs")
        return 1

    # Print line, branch and toggle coverage per RTL file, least covered lines first
    points = read_points(merged)
    files = sorted({source for source, _ in points})
    if not any(kind == "line" for _, kind in points):
        print("FAIL: no line coverage points in rtl/")
        return 1

    def column(hit, total):
        return f"{hit:6d}/{total:<6d} {percent(hit, total):6.1f}"

    kinds = ("line", "branch", "toggle")
    print(f"{'RTL file':30s} {'Lines':>13s} {'%':>6s} {'Branches':>13s} {'%':>6s} {'Toggles':>13s} {'%':>6s}")
    for source in sorted(files, key=lambda f: percent(*points.get((f, "line"), (0, 0)))):
        print(f"{os.path.basename(source):30s} "
              + " ".join(column(*points.get((source, k), (0, 0))) for k in kinds))
    totals = [[sum(v[i] for (_, k), v in points.items() if k == kind) for i in (0, 1)] for kind in kinds]
    print(f"{'total':30s} " + " ".join(column(*t) for t in totals))
    print(f"PASS: coverage of {len(files)} RTL files from {len(data)} runs "
          f"(merged data in {os.path.relpath(merged, ROOT)})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
