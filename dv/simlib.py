"""Verilator build and run helpers shared by the testbench scripts."""

import fcntl
import os
import random
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.environ.get("VMD_BUILD", os.path.join(ROOT, "build"))

WARN_OFF = [
    "DECLFILENAME", "UNUSEDSIGNAL", "UNUSEDPARAM", "PINCONNECTEMPTY",
    "GENUNNAMED", "WIDTHEXPAND", "WIDTHTRUNC", "MULTIDRIVEN", "UNOPTFLAT",
    "BLKSEQ", "INITIALDLY", "SYNCASYNCNET", "CASEINCOMPLETE", "VARHIDDEN",
]

# Compile the model's C++ at -O1 and one file per compiler run. Verilator's
# default groups the files of a -j 4 build into four translation units and
# compiles them at -Os, which costs many times the CPU for models this size.
# VMD_OPT_FAST replaces the level for a tree whose every build runs briefly,
# as a mutant's copy does (dv/mutants/run.py).
OPT_FAST = os.environ.get("VMD_OPT_FAST", "-O1")

# Compile the Verilator runtime at -O2 instead of its default -Os. Its coverage
# tables are built at start-up and written at the end of every run, which took
# about 0.4 s of CPU more per top-level run at -Os, and -O2 compiles it in the
# same time.
OPT_GLOBAL = "-O2"


def read_filelist(path, options=None):
    """Expand a .f file list into source paths; collect +define options."""
    files = []
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("-f "):
                files += read_filelist(line[3:].strip(), options)
            elif line.startswith("+define+"):
                if options is not None:
                    options.append(line)
            elif line.startswith("+") or line.startswith("-"):
                continue
            else:
                files.append(os.path.join(ROOT, line))
    return files


def coverage_on(name):
    """Whether VMD_COVERAGE names this build, as CI and make coverage do."""
    return name in os.environ.get("VMD_COVERAGE", "").split(",")


def coverage_file(tag):
    """Coverage data file of one run, kept under the name of the test that ran it."""
    folder = os.path.join(BUILD, "coverage", "data", os.environ.get("VMD_TEST", "manual"))
    os.makedirs(folder, exist_ok=True)
    return os.path.join(folder, tag + ".dat")


def build(name, top, sources, defines=None, flags=None, coverage=False, brief=False):
    """Build a Verilator binary once per source set and return its path.

    A build that VMD_COVERAGE names gets line, branch and cover-property
    coverage and its own folder. A brief build, whose every run takes a few
    seconds, compiles at -O0, which halves its compile time."""
    defines = defines or {}
    level = "-O0" if brief else OPT_FAST
    if coverage or coverage_on(name):
        coverage = True
        name += "_cov"
    mdir = os.path.join(BUILD, "sim", name)
    os.makedirs(mdir, exist_ok=True)
    binary = os.path.join(mdir, "V" + top)
    expanded = []
    options = []
    for src in sources:
        expanded += read_filelist(src, options) if src.endswith(".f") else [os.path.join(ROOT, src)]
    seen = set()
    expanded = [f for f in expanded if not (f in seen or seen.add(f))]
    watch = expanded + [os.path.join(ROOT, "rtl", "vmd_defs.vh")]
    watch += [os.path.join(ROOT, "dv", "checkers", f)
              for f in os.listdir(os.path.join(ROOT, "dv", "checkers"))]
    cmd = ["verilator", "--binary", "--timing", "--assert", "-j", "4", "-O2",
           "--output-groups", "0", "-MAKEFLAGS", "OPT_FAST=" + level,
           "-MAKEFLAGS", "OPT_GLOBAL=" + OPT_GLOBAL,
           "--x-initial", "unique", "--x-assign", "unique",
           "-I" + os.path.join(ROOT, "rtl"), "-I" + os.path.join(ROOT, "dv", "checkers"),
           "--top-module", top, "--Mdir", mdir, "-Wno-fatal"]
    cmd += ["-Wno-" + w for w in WARN_OFF]
    if coverage:
        cmd += ["--coverage-line", "--coverage-user"]
    cmd += [f"+define+{k}={v}" for k, v in defines.items()]
    cmd += options
    cmd += flags or []
    cmd += expanded
    with open(os.path.join(mdir, ".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp = os.path.join(mdir, "stamp")
        key = repr(cmd)
        fresh = os.path.exists(binary) and os.path.exists(stamp)
        if fresh:
            with open(stamp) as handle:
                fresh = handle.read() == key
        if fresh:
            built = os.path.getmtime(binary)
            fresh = all(os.path.getmtime(f) <= built for f in watch if os.path.exists(f))
        if not fresh:
            print(f"building {name}", flush=True)
            # Date the binary from the start of its build, so that a source edited
            # during the build makes it stale
            started = time.time()
            log = os.path.join(mdir, "build.log")
            with open(log, "w") as handle:
                result = subprocess.run(cmd, stdout=handle, stderr=subprocess.STDOUT, cwd=ROOT,
                                        env=compile_env())
            if result.returncode != 0:
                with open(log) as handle:
                    sys.stdout.write("".join(handle.readlines()[-40:]))
                raise SystemExit(f"FAIL: build of {name}")
            with open(stamp, "w") as handle:
                handle.write(key)
            os.utime(binary, (started, started))
            # Keep the binary, its stamp and log; the generated C++, objects and
            # precompiled headers (up to 300 MB a build) are not used again
            for entry in os.listdir(mdir):
                if entry not in (os.path.basename(binary), "stamp", "build.log", ".lock"):
                    path = os.path.join(mdir, entry)
                    if os.path.isdir(path):
                        shutil.rmtree(path)
                    else:
                        os.remove(path)
    return binary


def compile_env():
    """Environment of a Verilator build: its C++ compiles go through ccache when it is there.

    The cache sits in the build folder of the tree that started the run, and
    paths below that tree are hashed relative to it, so the mutants' copies of
    the repository hit the objects of the original builds."""
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", os.path.join(BUILD, "ccache"))
        env.setdefault("CCACHE_BASEDIR", ROOT)
    return env


def run(binary, plusargs=None, seed=1, timeout=1800, cwd=None):
    """Run a testbench from random initial state; return its exit code."""
    args = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+seed={seed}"]
    args += plusargs or []
    print("run " + " ".join(os.path.relpath(a, ROOT) if a.startswith(ROOT) else a
                            for a in args), flush=True)
    try:
        result = subprocess.run(args, cwd=cwd or ROOT, timeout=timeout)
    except subprocess.TimeoutExpired:
        print(f"FAIL: wall-clock time-out after {timeout} s")
        return 1
    return result.returncode


def seeded(seed):
    """Return a private random generator for a named seed."""
    return random.Random(seed)
