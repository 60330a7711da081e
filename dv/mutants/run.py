#!/usr/bin/env python3
"""Apply one row of the mutant table to a copy of the repository and run its test."""

import os
import re
import shutil
import signal
import subprocess
import sys
import threading

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
COPY_DIRS = ["rtl", "dv", "sw"]

# Verilator's report of $stop in a running simulation, which a build never prints
STOPPED = re.compile(r"^%Error: \S+:\d+: Verilog \$stop$")


def load_row(mutant_id):
    with open(TABLE) as handle:
        lines = [l for l in handle.read().splitlines() if l and not l.startswith("#")]
    header = lines[0].split("\t")
    for line in lines[1:]:
        row = dict(zip(header, line.split("\t")))
        if row["id"] == mutant_id:
            return row
    raise SystemExit(f"FAIL: no mutant {mutant_id} in the table")


def test_command(name):
    for test, _, command in run_tests.load_entries():
        if test == name:
            return command
    raise SystemExit(f"FAIL: test {name} not in any manifest")


def matching_lines(path, text):
    with open(path) as handle:
        return [n for n, line in enumerate(handle, 1) if line.strip() == text]


def locate(work, row):
    """File and line of the row's old text: at its recorded place, else its
    only occurrence in the recorded file, else its only occurrence in the
    RTL, because refactoring moves lines between and within files."""
    path = os.path.join(work, row["file"])
    number = int(row["line"])
    if os.path.exists(path):
        hits = matching_lines(path, row["old"])
        if number in hits:
            return path, number
        if len(hits) == 1:
            return path, hits[0]
        if hits:
            return None
    rtl = os.path.join(work, "rtl")
    hits = [(os.path.join(rtl, name), n) for name in sorted(os.listdir(rtl)) if name.endswith(".v")
            for n in matching_lines(os.path.join(rtl, name), row["old"])]
    return hits[0] if len(hits) == 1 else None


def apply(path, number, new):
    with open(path) as handle:
        lines = handle.readlines()
    indent = re.match(r"\s*", lines[number - 1]).group(0)
    lines[number - 1] = indent + new + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)


def run_test(command, work, env, timeout):
    """Run the test and return its output, exit code and whether it timed out.

    The test is stopped at its first FAIL line other than a build failure, or
    at the $stop of a failed assertion, because it has failed by then and its
    remaining seeds would only add time. Every unit script counts a run that
    exits nonzero, as a run does after $stop, as a failure."""
    process = subprocess.Popen(command, shell=True, cwd=work, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    expired = threading.Event()

    def stop():
        expired.set()
        os.killpg(process.pid, signal.SIGKILL)

    timer = threading.Timer(timeout, stop)
    timer.start()
    lines = []
    for line in process.stdout:
        lines.append(line)
        failed = line.startswith("FAIL") and not line.startswith("FAIL: build of")
        if failed or STOPPED.search(line):
            lines.append("stopped at the first failure\n")
            os.killpg(process.pid, signal.SIGKILL)
            break
    process.stdout.close()
    code = process.wait()
    timer.cancel()
    run_tests.reap_orphans()
    return "".join(lines), code, expired.is_set()


def main():
    # Reap the test's processes that a stop at its first failure leaves, so that
    # their CPU time is counted with this run
    run_tests.adopt_orphans()
    row = load_row(sys.argv[1])
    work = os.path.join(os.environ.get("VMD_BUILD", os.path.join(ROOT, "build")), "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in COPY_DIRS:
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(work, folder),
                        ignore=shutil.ignore_patterns("__pycache__"))

    found = locate(work, row)
    if found is None:
        print(f"FAIL: '{row['old']}' is no longer one line of {row['file']} or of one other RTL file")
        return 1
    path, number = found
    apply(path, number, row["new"])
    where = os.path.relpath(path, work)
    print(f"mutant {row['id']}: {where}:{number}: {row['old']}  ->  {row['new']}", flush=True)

    # An equivalence proof compares the copy with this tree and must succeed
    env = dict(os.environ, VMD_BUILD=os.path.join(work, "build"), VMD_MUTANT_ORIGINAL=ROOT,
               VMD_MUTANT_FILE=where)
    # Mutant runs need no coverage data
    env.pop("VMD_COVERAGE", None)
    # Compile the copy's model at -O0. Its one build is used by one test, which
    # mostly stops at its first failure, and -O1 takes about twice the compile
    # time for runs that are about seven times faster.
    env.setdefault("VMD_OPT_FAST", "-O0")
    command = test_command(row["test"])
    proof = row["test"].startswith("equiv_")
    output, code, expired = run_test(command, work, env, 1500)
    if expired:
        print(f"FAIL: {row['test']} hit the wall-clock limit, which is no kill")
        return 1
    passed = run_tests.verdict(code, output)
    if proof:
        if not passed:
            print(output[-2000:])
            print(f"FAIL: mutant {row['id']} not proved equivalent by {row['test']}")
            return 1
        sys.stdout.write("".join("  " + line + "\n" for line in output.splitlines()[-6:]))
        print(f"PASS: mutant {row['id']} proved equivalent by {row['test']}")
        shutil.rmtree(work, ignore_errors=True)
        return 0
    if "FAIL: build of" in output:
        print(output[-2000:])
        print(f"FAIL: mutant {row['id']} does not build, which is no kill")
        return 1
    if passed:
        print(output[-1500:])
        print(f"FAIL: mutant {row['id']} survived {row['test']}")
        return 1
    reason = next((l for l in output.splitlines() if l.startswith(("FAIL", "%Error", "ERROR", "Error"))), "")
    print(f"caught by {row['test']}: {reason[:200]}")
    print(f"PASS: mutant {row['id']} killed")
    shutil.rmtree(work, ignore_errors=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
