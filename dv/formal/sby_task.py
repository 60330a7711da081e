"""Run one SymbiYosys task under a time limit and judge its result."""

import os
import re
import shutil
import signal
import subprocess
import time


def depth(sby_file, task):
    """The depth option of a task in an .sby file, or None."""
    with open(sby_file) as handle:
        for line in handle:
            match = re.match(rf"\s*(?:\S+\s+)*{task}(?:\s+\S+)*:\s*depth\s+(\d+)", line)
            if match:
                return int(match.group(1))
    return None


def run(sby_file, task, workdir, limit, cwd=None, env=None):
    """Run the task and return True only for DONE (PASS) within limit seconds.

    The solvers run in their own process group, which is killed on expiry,
    because sby leaves its engines running when only sby is stopped."""
    if shutil.which("sby") is None:
        print("FAIL: sby is not on PATH")
        return False
    shutil.rmtree(workdir, ignore_errors=True)
    os.makedirs(os.path.dirname(workdir), exist_ok=True)
    command = ["sby", "-f", "-d", workdir, sby_file, task]
    print(f"run sby task {task} of {os.path.basename(sby_file)}, limit {limit} s", flush=True)
    start = time.time()
    process = subprocess.Popen(command, cwd=cwd or os.path.dirname(sby_file), env=env,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        print(f"FAIL: task {task} undecided after {limit} s, the limit")
        return False
    for line in output.splitlines():
        if re.search(r"summary:|DONE|Assert failed|failed assertion|Unreached|reached cover", line):
            print("  " + line.split("] ", 1)[-1])
    passed = process.returncode == 0 and re.search(r"DONE \(PASS", output) is not None
    print(f"task {task} {'passed' if passed else 'did not pass'} in {time.time() - start:.0f} s",
          flush=True)
    return passed
