#!/usr/bin/env python3
"""Synthesize the 16-PE build to ASAP7 cells and run it in Icarus from an unknown state."""

import argparse
import gzip
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
BUILD = os.path.join(os.environ.get("VMD_BUILD", os.path.join(ROOT, "build")), "gate")
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
from vmd_model.memory import Memory  # noqa: E402

# Keep the datapath units behavioral, because with them the netlist would hold about
# 2.5 million cells, more than Yosys and Icarus can take on the machine. Keep the macro
# models behavioral too. Each of these is instantiated with one set of parameters only,
# which a black box of the slang front end needs for its port widths.
BEHAVIORAL = ["vmd_ldl_solver", "vmd_mac_array", "vmd_chan_cond", "vmd_array_seq",
              "vmd_demapper", "vmd_fakeram7_256x256", "vmd_fakeram7_64x256",
              "vmd_fakeram7_128x64", "vmd_fakeram7_256x32", "vmd_fakeregfile_128x64",
              "vmd_fakeregfile_64x64", "vmd_fakeregfile_32x46"]
LIBS = ["asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib",
        "asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz",
        "asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz",
        "asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz",
        "asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz"]
DONT_USE = ["*x1p*_ASAP7*", "*xp*_ASAP7*", "SDF*", "ICG*"]
CYCLES_BYTE = 28


def fail(message):
    print(f"FAIL: {message}", flush=True)
    sys.exit(1)


def expand(path, seen_defines):
    """Files of a list, with nested lists expanded and +define+ lines collected."""
    files = []
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("+define+"):
                seen_defines.append(line[len("+define+"):])
            elif line.startswith("-f"):
                files += expand(line.split()[1], seen_defines)
            else:
                files.append(line)
    return files


def run(command, log, limit, cwd=ROOT):
    start = time.time()
    with open(log, "w") as handle:
        try:
            result = subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                    env=dict(os.environ, TMPDIR="/tmp"), timeout=limit)
        except subprocess.TimeoutExpired:
            fail(f"{command[0]} stopped at the {limit} s limit, see {log}")
    if result.returncode != 0:
        fail(f"{command[0]} exited with {result.returncode}, see {log}")
    return time.time() - start


def liberty_files():
    """The RVT liberty files of the typical corner, unpacked into the build folder."""
    platform = os.path.join(os.environ["FLOW_HOME"], "platforms", "asap7")
    lib_dir = os.path.join(BUILD, "lib")
    os.makedirs(lib_dir, exist_ok=True)
    libs = []
    for name in LIBS:
        source = os.path.join(platform, "lib", "NLDM", name)
        target = os.path.join(lib_dir, name.replace(".gz", ""))
        if not os.path.exists(source):
            fail(f"liberty file {name} not found in the platform")
        if not os.path.exists(target):
            opener = gzip.open if name.endswith(".gz") else open
            with opener(source, "rb") as src, open(target, "wb") as dst:
                shutil.copyfileobj(src, dst)
        libs.append(target)
    return libs


def synthesize(netlist, defines, args):
    """Map everything but the behavioral units to ASAP7 RVT cells, flat."""
    liberty = " ".join(f"-liberty {lib}" for lib in liberty_files())
    dont_use = " ".join(f"-dont_use {cell}" for cell in DONT_USE)
    blackboxes = " ".join(f"--blackboxed-module {name}" for name in BEHAVIORAL)
    define_args = " ".join(f"-D {define}" for define in defines)
    script = os.path.join(BUILD, "gate.ys")
    with open(script, "w") as handle:
        handle.write(f"read_slang -Irtl {define_args} -f {args.filelist} --top vmd_top "
                     f"{blackboxes}\n")
        handle.write("hierarchy -top vmd_top\n")
        handle.write("synth -flatten -top vmd_top -run :fine\n")
        handle.write("synth -top vmd_top -run fine:check -noabc\n")
        handle.write(f"dfflibmap {liberty} {dont_use}\n")
        handle.write(f"abc {liberty} {dont_use}\n")
        handle.write("opt_clean -purge\n")
        handle.write("hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L\n")
        handle.write(f"tee -o {os.path.join(BUILD, 'gate_stat.txt')} stat\n")
        handle.write(f"write_verilog -noattr -noexpr {netlist}\n")
    print(f"gate: synthesizing the {args.filelist} build with {', '.join(BEHAVIORAL[:5])} and "
          "the macro models behavioral", flush=True)
    seconds = run(["yosys", "-q", "-s", script], os.path.join(BUILD, "yosys.log"), args.synth_limit)
    if "Resizing cell port" in open(os.path.join(BUILD, "yosys.log")).read():
        fail("Yosys resized the ports of a behavioral unit, see yosys.log")
    stat = open(os.path.join(BUILD, "gate_stat.txt")).read()
    cells = re.findall(r"^\s+(\d+)\s+cells$", stat, re.M)
    if not cells:
        fail("no cell count in the Yosys statistics")
    print(f"gate: netlist of {cells[-1]} cells in {seconds:.0f} s", flush=True)


def header_parameters(files, module):
    """Parameter names of a module's header, from the RTL file that defines it."""
    for name in files:
        text = open(os.path.join(ROOT, name)).read()
        found = re.search(r"\bmodule\s+" + module + r"\s*#\((.*?)\)\s*\(", text, re.S)
        if found:
            return set(re.findall(r"parameter\s+(?:\w+\s+)?(?:\[[^\]]*\]\s*)?(\w+)\s*=",
                                  found.group(1)))
        if re.search(r"\bmodule\s+" + module + r"\b", text):
            return set()
    fail(f"no RTL file defines {module}")


def keep_header_parameters(netlist, files):
    """Drop the local parameters that the front end put on the behavioral instances."""
    allowed = {module: header_parameters(files, module) for module in BEHAVIORAL}
    lines = open(netlist).read().split("\n")
    out = []
    module = None
    opening = ""
    kept = []
    for line in lines:
        opened = re.match(r"^(\s*)(\w+) #\($", line)
        if module is None and opened and opened.group(2) in allowed:
            module = opened.group(2)
            opening = line
            kept = []
            continue
        if module is not None:
            value = re.match(r"^\s*\.(\w+)\((.*?)\),?$", line)
            if value:
                if value.group(1) in allowed[module]:
                    kept.append(f"    .{value.group(1)}({value.group(2)})")
                continue
            if kept:
                out += [opening, ",\n".join(kept), line]
            else:
                out.append(opening.replace(" #(", " ") + line.strip()[1:].strip())
            module = None
            continue
        out.append(line)
    with open(netlist, "w") as handle:
        handle.write("\n".join(out))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", default="gate_small")
    parser.add_argument("--filelist", default="rtl/vmd_top_pe16.f")
    parser.add_argument("--synth-limit", type=int, default=3600)
    parser.add_argument("--sim-limit", type=int, default=7200)
    parser.add_argument("--max-cycles", type=int, default=2000000)
    parser.add_argument("--reuse", action="store_true", help="keep an existing netlist")
    parser.add_argument("--rtl", action="store_true",
                        help="run the RTL top instead of a netlist, to check the testbench")
    args = parser.parse_args()

    for tool in ("yosys", "iverilog", "vvp"):
        if shutil.which(tool) is None:
            fail(f"{tool} not found")
    if not os.environ.get("FLOW_HOME"):
        fail("FLOW_HOME does not point to the OpenROAD flow scripts")
    os.makedirs(BUILD, exist_ok=True)

    # Netlist
    defines = []
    files = expand(args.filelist, defines)
    netlist = os.path.join(BUILD, "vmd_top_gate.v")
    if args.rtl:
        netlist = os.path.join(ROOT, "rtl", "vmd_top.v")
        print("gate: running the RTL top, no netlist", flush=True)
    elif args.reuse and os.path.exists(netlist):
        print(f"gate: reusing {netlist}", flush=True)
    else:
        synthesize(netlist, defines, args)
        keep_header_parameters(netlist, files)

    # Case from the model's generator, its image rewritten with beat addresses for $readmemh
    cases = os.path.join(BUILD, "cases")
    result = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "model", "gen_cases.py"),
                             args.case, "--out", cases, "--unsupported", ""], cwd=ROOT)
    folder = os.path.join(cases, args.case)
    if result.returncode != 0 or not os.path.isdir(folder):
        fail(f"the case generator did not write {args.case}")
    initial = Memory.load_hex(os.path.join(folder, "memory.hex"))
    expected = Memory.load_hex(os.path.join(folder, "expect.hex"))
    image = os.path.join(BUILD, "memory_beats.hex")
    with open(image, "w") as handle:
        for address in sorted(initial.beats):
            handle.write(f"@{address >> 6:x}\n{bytes(reversed(initial.beats[address])).hex()}\n")
    setup = {}
    for line in open(os.path.join(folder, "setup.txt")):
        fields = line.split()
        if len(fields) == 2:
            setup[fields[0]] = fields[1]
    for key in ("desc_base", "desc_log2", "cpl_base", "cpl_log2", "jobs"):
        if key not in setup:
            fail(f"setup.txt has no {key}")

    # Icarus build: the netlist, the behavioral units and the ASAP7 cell models
    stdcell = os.path.join(os.environ["FLOW_HOME"], "platforms", "asap7", "verilog", "stdcell")
    models = sorted(os.path.join(stdcell, name) for name in os.listdir(stdcell)
                    if "RVT" in name and name.endswith(".v"))
    iter_files = set(expand("rtl/vmd_iter_ctrl.f", []))
    rtl = [name for name in files if name != "rtl/vmd_top.v" and name not in iter_files]
    binary = os.path.join(BUILD, "tb_gate.vvp")
    command = (["iverilog", "-g2005", "-Irtl", "-s", "tb_gate", "-o", binary]
               + [f"-D{define}" for define in defines]
               + ["dv/gate/tb_gate.v", netlist] + rtl + models
               + [os.path.join(stdcell, "empty.v")])
    print("gate: compiling with Icarus", flush=True)
    seconds = run(command, os.path.join(BUILD, "iverilog.log"), 3600)
    print(f"gate: compiled in {seconds:.0f} s", flush=True)

    # Simulation
    dump = os.path.join(BUILD, "written.txt")
    if os.path.exists(dump):
        os.remove(dump)
    plusargs = [f"+memory={image}", f"+dump={dump}", f"+max_cycles={args.max_cycles}"] + \
        [f"+{key}={setup[key]}" for key in ("desc_base", "desc_log2", "cpl_base", "cpl_log2",
                                             "jobs")]
    print(f"gate: running case {args.case}", flush=True)
    log = os.path.join(BUILD, "vvp.log")
    start = time.time()
    with open(log, "w") as handle:
        process = subprocess.Popen(["vvp", "-n", binary] + plusargs, cwd=ROOT,
                                   stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        try:
            for line in process.stdout:
                handle.write(line)
                if line.startswith(("gate:", "FAIL")):
                    print(line.rstrip(), flush=True)
                if time.time() - start > args.sim_limit:
                    process.kill()
                    fail(f"simulation stopped at the {args.sim_limit} s limit")
        finally:
            process.wait()
    print(f"gate: simulated in {time.time() - start:.0f} s", flush=True)
    text = open(log).read()
    if "FAIL" in text or "gate: finished" not in text or not os.path.exists(dump):
        fail(f"simulation did not finish cleanly, see {log}")

    # Compare the output regions with the model's image
    final = initial.copy()
    for line in open(dump):
        index, data = line.split()
        final.beats[int(index, 16) << 6] = bytearray(reversed(bytes.fromhex(data.zfill(128))))
    checked = 0
    mismatches = 0
    for line in open(os.path.join(folder, "regions.txt")):
        fields = line.split()
        if len(fields) != 3:
            continue
        kind, base, length = fields[0], int(fields[1], 16), int(fields[2])
        actual = final.read(base, length)
        wanted = expected.read(base, length)
        for offset in range(length):
            if kind == "cpl" and CYCLES_BYTE <= offset % 64 < CYCLES_BYTE + 4:
                continue
            checked += 1
            if actual[offset] != wanted[offset]:
                mismatches += 1
                if mismatches <= 10:
                    print(f"FAIL: {kind} byte {base + offset:x} reads {actual[offset]:02x}, "
                          f"expected {wanted[offset]:02x}")
    if checked == 0:
        fail("no region bytes checked")
    if mismatches:
        fail(f"{mismatches} of {checked} region bytes differ from the model")
    level = "RTL" if args.rtl else "gate-level"
    print(f"PASS: {level} {args.case} matches the model in {checked} bytes, control outputs "
          "known from reset", flush=True)


if __name__ == "__main__":
    main()
