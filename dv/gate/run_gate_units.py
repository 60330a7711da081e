#!/usr/bin/env python3
"""Synthesize the datapath units at their layout sizes to ASAP7 cells and run each in Icarus."""

import argparse
import os
import random
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "units", "mac_array"))
sys.path.insert(0, os.path.join(HERE, "..", "units", "chan_cond"))
import numpy as np  # noqa: E402
import run_gate as gate  # noqa: E402
import run_mac_array as mac_array_test  # noqa: E402
import run_chan_cond as chan_cond_test  # noqa: E402
from vmd_model import numerics  # noqa: E402

ROOT = gate.ROOT
BUILD = gate.BUILD
MEMORY_LIMIT = 6000000000
COMMON = "rtl/vmd_common.f"
MAC_ARRAY = "rtl/vmd_mac_array.f"

# Netlists at the layout sizes of syn/Makefile. A netlist that stands in for its
# module inside a unit is renamed, and a wrapper of the module's own name in
# dv/gate builds the unit's instance from it.
NETLISTS = {
    "mac_pe": {
        "module": "vmd_mac_pe",
        "params": {"LANES": 1},
        "lists": [COMMON, MAC_ARRAY],
        "gate": "vmd_mac_pe_lane1_gate",
        "source": "rtl/vmd_mac_pe.v",
        "wrapper": "dv/gate/gate_mac_pe.v",
    },
    "adder_tree": {
        "module": "vmd_adder_tree",
        "params": {},
        "lists": [COMMON, MAC_ARRAY],
        "gate": "vmd_adder_tree_gate",
        "source": "rtl/vmd_adder_tree.v",
        "wrapper": "dv/gate/gate_adder_tree.v",
    },
    "llr_calc": {
        "module": "vmd_llr_calc",
        "params": {},
        "lists": [COMMON, "rtl/vmd_demapper.f"],
        "gate": "vmd_llr_calc",
        "source": "rtl/vmd_llr_calc.v",
        "wrapper": None,
    },
    "chan_norm": {
        "module": "vmd_chan_norm",
        "params": {"TAG_W": 10, "LAYERS": 1},
        "lists": [COMMON, MAC_ARRAY, "rtl/vmd_chan_cond.f"],
        "gate": "vmd_chan_norm_layer1_gate",
        "source": "rtl/vmd_chan_norm.v",
        "wrapper": "dv/gate/gate_chan_norm.v",
    },
    "ldl_mul": {
        "module": "vmd_ldl_mul",
        "params": {},
        "lists": [COMMON, "rtl/vmd_ldl_solver.f"],
        "gate": "vmd_ldl_mul",
        "source": "rtl/vmd_ldl_mul.v",
        "wrapper": None,
    },
}


def say(message):
    print(f"gate: {message}", flush=True)


def layout_running():
    """Names of the layout or flow synthesis processes that share the machine."""
    found = []
    for pattern in ("openroad", "yosys.*ORFS|yosys -c", "scripts/flow.sh", "flow/Makefile"):
        result = subprocess.run(["pgrep", "-af", pattern], capture_output=True, text=True)
        found += [line for line in result.stdout.splitlines() if line.strip()]
    return found


def wait_for_layout(limit):
    """Hold a synthesis back until no layout flow runs, up to limit seconds."""
    start = time.time()
    reported = -1
    while True:
        running = layout_running()
        if not running:
            return
        waited = time.time() - start
        if waited > limit:
            gate.fail(f"a layout flow was still running after {limit} s: {running[0][:100]}")
        if int(waited) // 300 != reported:
            reported = int(waited) // 300
            say(f"waiting for a layout flow to end ({int(waited)} s): {running[0][:100]}")
        time.sleep(30)


def unit_files(lists):
    """RTL files of the lists, each once, in order."""
    files = []
    for name in lists:
        for path in gate.expand(name, []):
            if path not in files:
                files.append(path)
    return files


def synthesize(name, spec, args):
    """Map one module at its layout size to ASAP7 RVT cells, flat, and rename it."""
    folder = os.path.join(BUILD, name)
    os.makedirs(folder, exist_ok=True)
    netlist = os.path.join(folder, f"{spec['gate']}.v")
    if args.reuse and os.path.exists(netlist):
        say(f"{name}: reusing {os.path.relpath(netlist, ROOT)}")
        return netlist, cell_count(folder)
    wait_for_layout(args.wait_limit)
    liberty = " ".join(f"-liberty {lib}" for lib in gate.liberty_files())
    dont_use = " ".join(f"-dont_use {cell}" for cell in gate.DONT_USE)
    params = " ".join(f"-G {key}={value}" for key, value in spec["params"].items())
    lists = " ".join(f"-f {path}" for path in spec["lists"])
    module = spec["module"]
    script = os.path.join(folder, "synth.ys")
    with open(script, "w") as handle:
        handle.write(f"read_slang -Irtl {params} {lists} --top {module}\n")
        handle.write(f"hierarchy -top {module}\n")
        handle.write(f"synth -flatten -top {module} -run :fine\n")
        handle.write(f"synth -top {module} -run fine:check -noabc\n")
        handle.write(f"dfflibmap {liberty} {dont_use}\n")
        handle.write(f"abc {liberty} {dont_use}\n")
        handle.write("opt_clean -purge\n")
        handle.write("hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L\n")
        handle.write(f"rename -top {spec['gate']}\n")
        handle.write(f"tee -o {os.path.join(folder, 'stat.txt')} stat\n")
        handle.write(f"write_verilog -noattr -noexpr {netlist}\n")
    setting = ", ".join(f"{key} {value}" for key, value in spec["params"].items()) or "defaults"
    say(f"{name}: synthesizing {module} ({setting})")
    seconds = gate.run(["prlimit", f"--as={MEMORY_LIMIT}", "yosys", "-q", "-s", script],
                       os.path.join(folder, "yosys.log"), args.synth_limit)
    cells = cell_count(folder)
    say(f"{name}: netlist of {cells} cells in {seconds:.0f} s")
    return netlist, cells


def cell_count(folder):
    stat = open(os.path.join(folder, "stat.txt")).read()
    cells = re.findall(r"^\s+(\d+)\s+cells$", stat, re.M)
    if not cells:
        gate.fail(f"no cell count in {folder}/stat.txt")
    return int(cells[-1])


def cell_models():
    stdcell = os.path.join(os.environ["FLOW_HOME"], "platforms", "asap7", "verilog", "stdcell")
    models = sorted(os.path.join(stdcell, name) for name in os.listdir(stdcell)
                    if "RVT" in name and name.endswith(".v"))
    return models + [os.path.join(stdcell, "empty.v")]


def compile_bench(name, tops, files, defines, netlist):
    """Icarus build of a testbench with the netlist, or with the RTL when netlist is None."""
    binary = os.path.join(BUILD, name, f"{name}{'_rtl' if netlist is None else ''}.vvp")
    command = (["iverilog", "-g2012", "-Irtl", "-o", binary]
               + [f"-s{top}" for top in tops]
               + [f"-D{key}={value}" for key, value in defines.items()]
               + files)
    if netlist is not None:
        command += [netlist] + cell_models()
    seconds = gate.run(command, os.path.join(BUILD, name, "iverilog.log"), 3600)
    say(f"{name}: compiled in {seconds:.0f} s")
    return binary


def simulate(name, binary, plusargs, limit, tag):
    """Run one simulation and return its log; a FAIL line or a time-out fails."""
    log = os.path.join(BUILD, name, f"vvp_{tag}.log")
    start = time.time()
    with open(log, "w") as handle:
        try:
            result = subprocess.run(["vvp", "-n", binary] + plusargs, cwd=ROOT, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=limit)
        except subprocess.TimeoutExpired:
            gate.fail(f"{name}: simulation {tag} stopped at the {limit} s limit, see {log}")
    text = open(log).read()
    for line in text.splitlines():
        if line.startswith(("gate:", "FAIL")):
            print(f"{name} {tag}: {line}", flush=True)
    say(f"{name}: simulation {tag} took {time.time() - start:.0f} s")
    if result.returncode != 0 or "FAIL" in text:
        gate.fail(f"{name}: simulation {tag} failed, see {log}")
    return text


def control_known(name, text, tag):
    """Cycles out of reset from the watch, with no unknown control output."""
    found = re.search(r"gate: control outputs checked on (\d+) cycles out of reset, (\d+) unknown",
                      text)
    if not found:
        gate.fail(f"{name}: no control output summary in simulation {tag}")
    if int(found.group(2)) != 0 or int(found.group(1)) == 0:
        gate.fail(f"{name}: {found.group(2)} unknown control outputs in {found.group(1)} cycles")
    return int(found.group(1))


def unit_sources(spec, netlist, extra, testbench, watch):
    """Watch first for its time scale, then the wrapper, the RTL and the testbench."""
    rtl = unit_files(spec["lists"]) + extra
    files = [watch]
    if netlist is not None:
        rtl = [path for path in rtl if path != spec["source"]]
        if spec["wrapper"]:
            files.append(spec["wrapper"])
    return files + rtl + [testbench]


def run_mac_array(name, spec, netlist, args, pe, seeds, items, groups, antennas):
    """The MAC array's unit testbench against the model, with the netlist inside."""
    files = unit_sources(spec, netlist, ["rtl/vmd_data_lane.v"],
                         "dv/units/mac_array/tb_mac_array.sv",
                         "dv/gate/tb_gate_watch_mac_array.v")
    binary = compile_bench(name, ["tb_mac_array", "tb_gate_watch_mac_array"], files,
                           {"PE_COUNT": pe}, netlist)
    results = 0
    cycles = 0
    for seed in seeds:
        rng = np.random.default_rng(seed)
        batch = mac_array_test.make_items(rng, pe, items, groups, False, antennas)
        stim = os.path.join(BUILD, name, f"stim_{seed}.txt")
        out = os.path.join(BUILD, name, f"out_{seed}.txt")
        mac_array_test.write_stimulus(stim, batch)
        if os.path.exists(out):
            os.remove(out)
        say(f"{name}: seed {seed}, {items} items at {pe} PEs")
        text = simulate(name, binary, [f"+stim={stim}", f"+out={out}", "+gap=0", "+reset_at=0",
                                       f"+seed={seed}"], args.sim_limit, f"seed{seed}")
        cycles += control_known(name, text, f"seed {seed}")
        if not os.path.exists(out):
            gate.fail(f"{name}: seed {seed} wrote no results")
        if mac_array_test.compare(out, batch):
            gate.fail(f"{name}: seed {seed} differs from the model")
        results += sum(1 for line in open(out) if line[:1] in ("G", "E"))
    return (f"tb_mac_array at {pe} PEs, seeds {','.join(map(str, seeds))}: {len(seeds) * items} "
            f"items, {results} Gram entries and estimates equal to the model, control outputs "
            f"known on all {cycles} cycles out of reset")


def run_chan_cond(name, spec, netlist, args, runs):
    """The conditioner's unit testbench against the model, with the netlists inside."""
    files = unit_sources(spec, netlist, [], "dv/units/chan_cond/tb_chan_cond.sv",
                         "dv/gate/tb_gate_watch_chan_cond.v")
    binary = compile_bench(name, ["tb_chan_cond", "tb_gate_watch_chan_cond"], files, {}, netlist)
    rows = 0
    loads = 0
    cycles = 0
    for number, (case, seed) in enumerate(runs):
        rng = np.random.default_rng(seed)
        jobs, blocks = chan_cond_test.make_case(rng, case, number)
        stim = os.path.join(BUILD, name, f"stim_{case}_{seed}.txt")
        out = os.path.join(BUILD, name, f"out_{case}_{seed}.txt")
        chan_cond_test.write_stimulus(stim, jobs, blocks)
        if os.path.exists(out):
            os.remove(out)
        say(f"{name}: case {case}, seed {seed}")
        text = simulate(name, binary, [f"+stim={stim}", f"+out={out}", "+gap=0", "+disturb=0",
                                       "+start_delay=0", f"+seed={seed}"],
                        args.sim_limit, f"{case}{seed}")
        cycles += control_known(name, text, f"{case} {seed}")
        if not os.path.exists(out):
            gate.fail(f"{name}: case {case} seed {seed} wrote no results")
        expected = chan_cond_test.expected_loads(jobs, blocks)
        if chan_cond_test.compare(out, jobs, expected):
            gate.fail(f"{name}: case {case} seed {seed} differs from the model")
        loads += len(expected)
        rows += sum(len(load["rows"]) for load in expected)
    names = ", ".join(f"{case} {seed}" for case, seed in runs)
    return (f"tb_chan_cond, cases {names}: {loads} loads with {rows} rows equal to the model, "
            f"control outputs known on all {cycles} cycles out of reset")


def llr_vectors(path, count, seed):
    """Random demapper lane inputs with the model's LLR bytes."""
    rng = random.Random(seed)
    with open(path, "w") as handle:
        for _ in range(count):
            mod = rng.randint(1, 4)
            valid = int(rng.random() < 0.9)
            zero = int(rng.random() < 0.05)
            if rng.random() < 0.2:
                real, imag = rng.randint(-32768, 32767), rng.randint(-32768, 32767)
            else:
                real, imag = [max(-32768, min(32767, int(rng.gauss(0, 4096)))) for _ in range(2)]
            # Gains near 1/d and weights from SINRs, as the demapper's own test draws them
            if rng.random() < 0.15:
                unbias = rng.randint(0, (1 << numerics.UNBIAS_W) - 1)
                scale = rng.randint(0, (1 << 18) - 1)
            else:
                unbias = int(numerics.INV_D[mod] / 16 * rng.uniform(0.9, 1.6))
                if rng.random() < 0.05:
                    unbias = (1 << numerics.UNBIAS_W) - 1
                unbias = min(unbias, (1 << numerics.UNBIAS_W) - 1)
                sinr = int(4096 * 10 ** (rng.uniform(-5, 60) / 10))
                if rng.random() < 0.03:
                    sinr = (1 << 32) - 1
                scale = numerics.llr_scale_from_sinr(sinr, mod)
            word = 0
            if valid and not zero:
                r_re, r_im = numerics.unbiased(np.array([real]), np.array([imag]), unbias)
                for index, value in enumerate(numerics.llrs(r_re, r_im, scale, mod)[0]):
                    word |= (int(value) & 0xFF) << (8 * index)
            value = (valid | zero << 1 | mod << 2 | (real & 0xFFFF) << 5 | (imag & 0xFFFF) << 21
                     | unbias << 37 | scale << 55 | word << 96)
            handle.write(f"{value:040x}\n")


def product_vectors(path, count, seed):
    """Random 33-bit signed operands, corners first, with their exact products."""
    rng = random.Random(seed)
    width = 33
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    corners = [low, low + 1, -1, 0, 1, high - 1, high, 1 << 16, -(1 << 16), (1 << 16) - 1]
    pairs = [(a, b) for a in corners for b in corners]
    while len(pairs) < count:
        choice = rng.random()
        if choice < 0.6:
            pairs.append((rng.randint(low, high), rng.randint(low, high)))
        elif choice < 0.8:
            pairs.append((rng.randint(0, high), rng.randint(0, high)))
        else:
            bits = rng.randint(1, width)
            pairs.append((rng.randint(-(1 << (bits - 1)), (1 << (bits - 1)) - 1),
                          rng.randint(low, high)))
    mask = (1 << width) - 1
    with open(path, "w") as handle:
        for a, b in pairs[:count]:
            product = (a * b) & ((1 << (2 * width)) - 1)
            handle.write(f"{(a & mask) | (b & mask) << width | product << (2 * width):033x}\n")


def run_vectors(name, spec, netlist, testbench, top, writer, count, seed, args):
    """A small testbench of one module against a vector file written here."""
    files = [testbench] + (unit_files(spec["lists"]) if netlist is None else [])
    binary = compile_bench(name, [top], files, {}, netlist)
    vectors = os.path.join(BUILD, name, "vectors.hex")
    writer(vectors, count, seed)
    text = simulate(name, binary, [f"+vectors={vectors}", f"+count={count}"], args.sim_limit,
                    f"seed{seed}")
    found = re.search(r"gate: (\d+) vectors checked, 0 mismatches, output unknown", text)
    if not found or "gate: finished" not in text or int(found.group(1)) != count:
        gate.fail(f"{name}: the vector run did not finish cleanly")
    return count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", default=",".join(NETLISTS),
                        help="comma-separated netlists to run: " + ", ".join(NETLISTS))
    parser.add_argument("--synth-limit", type=int, default=3600)
    parser.add_argument("--sim-limit", type=int, default=7200)
    parser.add_argument("--wait-limit", type=int, default=14400,
                        help="seconds to wait for a running layout flow before a synthesis")
    parser.add_argument("--reuse", action="store_true", help="keep existing netlists")
    parser.add_argument("--vectors", type=int, default=20000,
                        help="vectors of the LLR lane and product testbenches")
    parser.add_argument("--rtl", action="store_true",
                        help="run the same testbenches on the RTL, to check them")
    args = parser.parse_args()

    for tool in ("yosys", "iverilog", "vvp", "prlimit", "pgrep"):
        if shutil.which(tool) is None:
            gate.fail(f"{tool} not found")
    if not args.rtl and not os.environ.get("FLOW_HOME"):
        gate.fail("FLOW_HOME does not point to the OpenROAD flow scripts")
    names = [name for name in args.only.split(",") if name]
    for name in names:
        if name not in NETLISTS:
            gate.fail(f"no netlist named {name}")

    # Synthesize every netlist first, so that the waits for layout flows come together
    netlists = {}
    for name in names:
        os.makedirs(os.path.join(BUILD, name), exist_ok=True)
        netlists[name] = (None, 0) if args.rtl else synthesize(name, NETLISTS[name], args)

    summary = []
    for name in names:
        spec = NETLISTS[name]
        netlist, cells = netlists[name]
        if name == "mac_pe":
            result = run_mac_array(name, spec, netlist, args, 4, [1, 2, 3], 8, 2, [])
        elif name == "adder_tree":
            result = run_mac_array(name, spec, netlist, args, 64, [1], 8, 2,
                                   [16, 24, 40, 56, 8, 48, 32, 64])
        elif name == "chan_norm":
            result = run_chan_cond(name, spec, netlist, args,
                                   [("seeds", 1), ("whiten", 11), ("interp", 19)])
        elif name == "llr_calc":
            count = run_vectors(name, spec, netlist, "dv/gate/tb_gate_llr_calc.v",
                                "tb_gate_llr_calc", llr_vectors, args.vectors, 1, args)
            result = (f"tb_gate_llr_calc: {count} vectors equal to the model's LLR bytes, "
                      "output unknown before the first result")
        else:
            count = run_vectors(name, spec, netlist, "dv/gate/tb_gate_ldl_mul.v",
                                "tb_gate_ldl_mul", product_vectors, args.vectors, 1, args)
            result = (f"tb_gate_ldl_mul: {count} vectors equal to the exact products, "
                      "output unknown before the first result")
        level = "RTL" if args.rtl else f"netlist of {cells} cells"
        summary.append(f"{name} ({level}): {result}")
        print(f"PASS: {summary[-1]}", flush=True)

    with open(os.path.join(BUILD, "datapath_rtl.txt" if args.rtl else "datapath.txt"), "w") as out:
        out.write("\n".join(summary) + "\n")
    print(f"PASS: {len(summary)} datapath {'RTL runs' if args.rtl else 'netlists'} match their "
          "expected values", flush=True)


if __name__ == "__main__":
    main()
