#!/usr/bin/env python3
"""Run the tests listed in dv/**/tests.txt for one suite and summarize."""

import argparse
import concurrent.futures
import ctypes
import glob
import os
import re
import shutil
import signal
import subprocess
import resource
import sys
import tempfile
import time

PR_SET_CHILD_SUBREAPER = 36
ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def load_entries():
    """Every manifest line as (name, suite, command), names unique across suites."""
    entries = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "**", "tests.txt"), recursive=True)):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                fields = line.split(None, 2)
                if len(fields) != 3:
                    raise SystemExit(f"{os.path.relpath(path, ROOT)}:{number}: cannot parse '{line}'")
                entries.append(tuple(fields))
    names = [name for name, _, _ in entries]
    duplicates = sorted({n for n in names if names.count(n) > 1})
    if duplicates:
        raise SystemExit("duplicate test names: " + ", ".join(duplicates))
    return entries


def load_manifest(suite):
    return [(name, command) for name, test_suite, command in load_entries() if test_suite == suite]


def load_known():
    known = {}
    path = os.path.join(ROOT, "dv", "known_failures.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def verdict(code, text):
    """A run passes when it exits 0, prints a PASS line and no FAIL line."""
    return code == 0 and re.search(r"^PASS\b", text, re.M) is not None \
        and re.search(r"^FAIL\b", text, re.M) is None


def run_one(name, command, logdir, timeout):
    """Run one test and return its name, verdict, wall and CPU seconds and log.

    The CPU time is that of the test's whole process tree, builds included."""
    log = os.path.join(logdir, name + ".log")
    start = time.time()
    # Drop the coverage data of an earlier run, so that a failed run leaves none
    build = os.environ.get("VMD_BUILD", os.path.join(ROOT, "build"))
    shutil.rmtree(os.path.join(build, "coverage", "data", name), ignore_errors=True)
    env = dict(os.environ, VMD_TEST=name)
    with open(log, "w") as handle:
        process = subprocess.Popen(command, shell=True, cwd=ROOT, stdout=handle, env=env,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            _, status, usage = wait_limited(process, timeout)
            code = os.waitstatus_to_exitcode(status)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            _, _, usage = os.wait4(process.pid, 0)
            handle.write(f"\nFAIL: wall-clock time-out after {timeout} s\n")
            code = -1
    with open(log) as handle:
        text = handle.read()
    passed = verdict(code, text)
    return name, passed, time.time() - start, usage.ru_utime + usage.ru_stime, log


def wait_limited(process, timeout):
    """os.wait4 on the process, raising TimeoutExpired after timeout seconds."""
    deadline = time.time() + timeout
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            return pid, status, usage
        if time.time() > deadline:
            raise subprocess.TimeoutExpired(process.args, timeout)
        time.sleep(0.5)


def build_key(command):
    """Name of the shared Verilator build that a test command starts with, if any."""
    if re.search(r"dv/tb/run_tb\.py selftest", command):
        return "tb_selftest"
    variant = re.search(r"dv/tb/run_tb\.py .*--build (\S+)", command)
    if variant:
        return "tb_top_" + variant.group(1)
    if re.search(r"dv/tb/(run_tb|accuracy_rtl|iterative_rtl|abort_sweep)\.py", command):
        return "tb_top"
    script = re.search(r"dv/units/\S+\.py", command)
    if script:
        return " ".join([script.group(0)] + re.findall(r"--pe \d+|--small|--ram", command))
    return None


def schedule(tests, jobs, logdir, timeout):
    """Run the tests on jobs workers and yield each result as it ends.

    The first test of each shared build runs alone, and the others that need
    that build wait for it without holding a worker, because they would only
    sit on the build lock. A mutant whose row names an equivalence proof
    that also runs here waits for it, because it takes that proof's pass
    (dv/mutants/prove.py). Long work starts first: the top-level build and
    the equivalence proofs, then the formal suite's tasks, then the mutants
    and the other builds, then everything else. The equivalence proofs go
    ahead of the tasks, because the longest of them outlasts any task. A
    coverage test waits for every top-level test of the run, because it
    merges their data."""
    leaders = {}
    waiting = {}
    ready = []
    top_left = {name for name, command in tests if build_key(command) == "tb_top"}
    names = {name for name, _ in tests}
    after_top = []
    for order, (name, command) in enumerate(tests):
        key = build_key(command)
        mutant = re.search(r"dv/mutants/run\.py (M\d+)", command)
        proof = "equiv_" + mutant.group(1) if mutant else None
        if proof in names:
            waiting.setdefault(proof, []).append((order, name, command))
        elif command.startswith("python3 dv/tb/coverage.py") and top_left:
            after_top.append((-1, order, name, command))
        elif key is None or key not in leaders:
            if key is not None:
                leaders[key] = name
            if key == "tb_top" or "dv/mutants/prove.py" in command:
                rank = 0
            elif "dv/formal/" in command:
                rank = 1
            else:
                rank = 2 if key or "dv/mutants/" in command else 3
            ready.append((rank, order, name, command))
        else:
            waiting.setdefault(leaders[key], []).append((order, name, command))
    ready.sort()

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        running = {}
        while ready or running:
            while ready and len(running) < jobs:
                _, _, name, command = ready.pop(0)
                running[pool.submit(run_one, name, command, logdir, timeout)] = name
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                name = running.pop(future)
                # Release the tests of a finished build ahead of the queue
                ready = [(-1, order, n, c) for order, n, c in waiting.pop(name, [])] + ready
                top_left.discard(name)
                if not top_left:
                    ready += after_top
                    after_top = []
                ready.sort()
                yield future.result()


def adopt_orphans():
    """Make this process the reaper of its orphaned descendants (Linux)."""
    ctypes.CDLL(None, use_errno=True).prctl(PR_SET_CHILD_SUBREAPER, 1, 0, 0, 0)


def reap_orphans(limit=30):
    """Reap the adopted descendants, waiting at most limit seconds for them to end."""
    deadline = time.time() + limit
    while True:
        try:
            pid, _ = os.waitpid(-1, os.WNOHANG)
        except ChildProcessError:
            return
        if not pid:
            if time.time() > deadline:
                return
            time.sleep(0.2)


def mutant_tally(results, known, whole):
    """Count the rows of the mutant table by outcome. A row without a test
    fails a run of the whole mutants suite, so no row is left out silently."""
    with open(os.path.join(ROOT, "dv", "mutants", "table.tsv")) as handle:
        lines = [l for l in handle.read().splitlines() if l and not l.startswith("#")]
    header = lines[0].split("\t")
    rows = {row["id"]: row["test"] for row in (dict(zip(header, l.split("\t"))) for l in lines[1:])}
    outcome = {name[len("mutant_"):]: ok for name, ok in results if name.startswith("mutant_")}
    ran = [mutant for mutant in rows if mutant in outcome]
    killed = sum(1 for m in ran if outcome[m] and not rows[m].startswith("equiv_"))
    proved = sum(1 for m in ran if outcome[m] and rows[m].startswith("equiv_"))
    listed = [m for m in ran if not outcome[m] and f"mutant_{m}" in known]
    waived = sum(1 for m in listed if known[f"mutant_{m}"].startswith("Waived"))
    survived = len(ran) - killed - proved - len(listed)
    print(f"mutant table: {len(ran)} of {len(rows)} rows run, {killed} killed by their tests, "
          f"{proved} proved equivalent, {waived} waived, {len(listed) - waived} surviving and "
          f"listed as known, {survived} surviving unlisted")
    missing = sorted(set(rows) - set(ran))
    if whole and missing:
        print("FAIL: rows of the mutant table without a test: " + ", ".join(missing))
        return 1
    return 0


def main():
    # Take over the orphans of tests that are stopped early, so that their CPU
    # time is counted
    adopt_orphans()
    # Share one compiler cache with the mutants' copies of the tree
    build = os.environ.get("VMD_BUILD", os.path.join(ROOT, "build"))
    os.environ.setdefault("CCACHE_DIR", os.path.join(build, "ccache"))
    os.environ.setdefault("CCACHE_BASEDIR", ROOT)
    # Keep the passes of equivalence proofs for this run only
    os.makedirs(build, exist_ok=True)
    proof_results = tempfile.mkdtemp(prefix="proof_results_", dir=build)
    os.environ["VMD_PROOF_RESULTS"] = proof_results
    parser = argparse.ArgumentParser()
    parser.add_argument("suite")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("-k", "--filter", default="", help="comma-separated name parts")
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    tests = []
    parts = args.filter.split(",")
    for suite in args.suite.split(","):
        tests += [t for t in load_manifest(suite) if any(part in t[0] for part in parts)]
    known = load_known()
    logdir = os.path.join(os.environ.get("VMD_BUILD", os.path.join(ROOT, "build")), "logs")
    os.makedirs(logdir, exist_ok=True)
    print(f"running {len(tests)} tests of {args.suite} on {args.jobs} jobs", flush=True)

    results = []
    started = time.time()
    for name, passed, seconds, cpu, log in schedule(tests, args.jobs, logdir, args.timeout):
        results.append((name, passed))
        state = "pass" if passed else ("known failure" if name in known else "FAIL")
        print(f"  {state:13s} {name} ({seconds:.0f} s, {cpu:.0f} s CPU)", flush=True)
        if not passed and name not in known:
            with open(log) as handle:
                tail = handle.readlines()[-15:]
            sys.stdout.write("".join("      | " + line for line in tail))

    passed = sum(1 for _, ok in results if ok)
    expected_fail = sorted(n for n, ok in results if not ok and n in known)
    failed = sum(1 for n, ok in results if not ok and n not in known)
    for name in expected_fail:
        print(f"known failure, listed in the README: {name}: {known[name]}")
    unexpected_pass = sorted(n for n, ok in results if ok and n in known)
    for name in unexpected_pass:
        print(f"listed as a known failure but passed: {name}")
    if not tests:
        print("no tests ran")
        failed += 1
    if any(name.startswith("mutant_M") for name, _ in results):
        whole = "mutants" in args.suite.split(",") and not args.filter
        failed += mutant_tally(results, known, whole)
    reap_orphans()
    shutil.rmtree(proof_results, ignore_errors=True)
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"CPU time {(usage.ru_utime + usage.ru_stime) / 60:.1f} minutes, "
          f"wall time {(time.time() - started) / 60:.1f} minutes")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
