#!/usr/bin/env python3
"""Synthesize the datapath units at their layout sizes to ASAP7 cells and run each in Icarus."""

import argparse
import os
import random
import re
import resource
import shutil
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "units", "mac_array"))
sys.path.insert(0, os.path.join(HERE, "..", "units", "chan_cond"))
sys.path.insert(0, os.path.join(HERE, "..", "units", "ldl_solver"))
import numpy as np  # noqa: E402
import run_gate as gate  # noqa: E402
import run_mac_array as mac_array_test  # noqa: E402
import run_chan_cond as chan_cond_test  # noqa: E402
import run_ldl_solver as ldl_solver_test  # noqa: E402
from vmd_model import numerics  # noqa: E402
from vmd_model.fixed import saturate  # noqa: E402

ROOT = gate.ROOT
BUILD = gate.BUILD
MEMORY_LIMIT = 6000000000
COMMON = "rtl/vmd_common.f"
MAC_ARRAY = "rtl/vmd_mac_array.f"
DEMAPPER_VECTORS = "dv/units/demapper/gen_demapper.py"

# Simulation lines echoed as they come
PROGRESS = ("gate:", "FAIL", "PASS", "demapper:", "tb_mac_array:", "tb_chan_cond:",
            "tb_ldl_solver:", "cycle ")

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
        "gate": "vmd_llr_calc_gate",
        "source": "rtl/vmd_llr_calc.v",
        "wrapper": "dv/gate/gate_llr_calc.v",
        "rtl_copy": "vmd_llr_calc_rtl",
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
        "gate": "vmd_ldl_mul_gate",
        "source": "rtl/vmd_ldl_mul.v",
        "wrapper": "dv/gate/gate_ldl_mul.v",
        "rtl_copy": "vmd_ldl_mul_rtl",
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
        return netlist, cell_count(folder), origin(folder)
    if not args.no_wait:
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
    say(f"{name}: synthesizing {module} ({setting}) under a {memory_limit() / 1e9:.1f} GB limit")
    seconds = gate.run(["prlimit", f"--as={memory_limit()}", "yosys", "-q", "-s", script],
                       os.path.join(folder, "yosys.log"), args.synth_limit)
    cells = cell_count(folder)
    say(f"{name}: netlist of {cells} cells in {seconds:.0f} s")
    with open(os.path.join(folder, "origin.txt"), "w") as handle:
        handle.write(f"{source_commit()} {seconds:.0f}\n")
    return netlist, cells, origin(folder)


def source_commit():
    """The commit of the RTL, marked when the RTL differs from it."""
    head = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT, capture_output=True,
                          text=True).stdout.strip() or "unknown"
    changed = subprocess.run(["git", "status", "--porcelain", "rtl"], cwd=ROOT,
                             capture_output=True, text=True).stdout.strip()
    return head + ("+changes" if changed else "")


def origin(folder):
    """Commit and Yosys seconds of a netlist, as its synthesis recorded them."""
    path = os.path.join(folder, "origin.txt")
    if not os.path.exists(path):
        return "synthesized at an unrecorded commit"
    commit, seconds = open(path).read().split()
    return f"synthesized at {commit} in {seconds} s"


def memory_limit():
    """The address-space limit of Yosys, lowered to any limit this script runs under."""
    _, hard = resource.getrlimit(resource.RLIMIT_AS)
    return MEMORY_LIMIT if hard == resource.RLIM_INFINITY else min(MEMORY_LIMIT, hard)


def given_netlist(name, spec, folder):
    """A netlist made elsewhere, in FOLDER/<name>/ as synthesize() lays it out."""
    netlist = os.path.join(os.path.abspath(folder), name, f"{spec['gate']}.v")
    if not os.path.exists(netlist):
        gate.fail(f"{name}: no netlist {spec['gate']}.v in {os.path.join(folder, name)}")
    say(f"{name}: taking {netlist}")
    if os.path.exists(os.path.join(os.path.dirname(netlist), "stat.txt")):
        return netlist, cell_count(os.path.dirname(netlist)), origin(os.path.dirname(netlist))

    # Count the cell instances when no Yosys statistics come with the netlist
    cells = len(re.findall(r"^\s+\w+_ASAP7_75t_\w+\s+[^\s(]+\s*\(", open(netlist).read(), re.M))
    if cells == 0:
        gate.fail(f"{name}: {netlist} holds no ASAP7 cell")
    return netlist, cells, origin(os.path.dirname(netlist))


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


def compile_bench(name, tops, files, defines, netlist, label=None):
    """Icarus build of a testbench with the netlist, or with the RTL when netlist is None."""
    label = label or name
    binary = os.path.join(BUILD, name, f"{label}{'_rtl' if netlist is None else ''}.vvp")
    command = (["iverilog", "-g2012", "-Irtl", "-o", binary]
               + [f"-s{top}" for top in tops]
               + [f"-D{key}={value}" for key, value in defines.items()]
               + files)
    if netlist is not None:
        command += [netlist] + cell_models()
    seconds = gate.run(command, os.path.join(BUILD, name, f"iverilog_{label}.log"), 3600)
    say(f"{name}: {label} compiled in {seconds:.0f} s")
    return binary


def simulate(name, binary, plusargs, limit, tag):
    """Run one simulation, echo its progress and return its log; a FAIL or time-out fails."""
    log = os.path.join(BUILD, name, f"vvp_{tag}.log")
    start = time.time()
    # Ask for line-buffered output, so that progress lines arrive while the simulation runs
    process = subprocess.Popen(["stdbuf", "-oL", "vvp", "-n", binary] + plusargs, cwd=ROOT,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    stopped = threading.Event()

    def stop():
        stopped.set()
        process.kill()

    timer = threading.Timer(limit, stop)
    timer.start()
    with open(log, "w") as handle:
        for line in process.stdout:
            handle.write(line)
            if line.startswith(PROGRESS):
                print(f"{name} {tag} {time.time() - start:.0f} s: {line.rstrip()}", flush=True)
    code = process.wait()
    timer.cancel()
    if stopped.is_set():
        gate.fail(f"{name}: simulation {tag} stopped at the {limit} s limit, see {log}")
    text = open(log).read()
    say(f"{name}: simulation {tag} took {time.time() - start:.0f} s")
    if code != 0 or "FAIL" in text:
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


def rtl_copy(name, spec):
    """The RTL module renamed, for the uses that a wrapper keeps behavioral."""
    text = open(os.path.join(ROOT, spec["source"])).read()
    pattern = rf"^module {spec['module']}\b"
    if len(re.findall(pattern, text, re.M)) != 1:
        gate.fail(f"{name}: no single module {spec['module']} in {spec['source']}")
    path = os.path.join(BUILD, name, f"{spec['rtl_copy']}.v")
    with open(path, "w") as handle:
        handle.write(re.sub(pattern, f"module {spec['rtl_copy']}", text, flags=re.M))
    return path


def wrapper_files(name, spec):
    """The wrapper that builds the unit's instance from the netlist, and the RTL it may keep."""
    files = [spec["wrapper"]] if spec["wrapper"] else []
    if spec.get("rtl_copy"):
        files.append(rtl_copy(name, spec))
    return files


def unit_sources(name, spec, netlist, extra, testbench, watches):
    """Watches first for their time scale, then the wrapper, the RTL and the testbench."""
    rtl = unit_files(spec["lists"]) + extra
    files = watches + ["dv/gate/tb_gate_watch.v"]
    if netlist is not None:
        rtl = [path for path in rtl if path != spec["source"]]
        files += wrapper_files(name, spec)
    return files + rtl + [testbench]


def run_mac_array(name, spec, netlist, args, pe, seeds, items, groups, antennas):
    """The MAC array's unit testbench against the model, with the netlist inside."""
    files = unit_sources(name, spec, netlist, ["rtl/vmd_data_lane.v"],
                         "dv/units/mac_array/tb_mac_array.sv",
                         ["dv/gate/tb_gate_watch_mac_array.v"])
    binary = compile_bench(name, ["tb_mac_array", "tb_gate_watch_mac_array"], files,
                           {"PE_COUNT": pe}, netlist, "tb_mac_array")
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
    files = unit_sources(name, spec, netlist, [], "dv/units/chan_cond/tb_chan_cond.sv",
                         ["dv/gate/tb_gate_watch_chan_cond.v"])
    binary = compile_bench(name, ["tb_chan_cond", "tb_gate_watch_chan_cond"], files, {}, netlist,
                           "tb_chan_cond")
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


def run_demapper(name, spec, netlist, args, runs):
    """The demapper against the model's LLR words, with the lane netlist in lane 0."""
    watches = ["dv/gate/tb_gate_watch_demapper.v"]
    tops = ["tb_gate_demapper", "tb_gate_watch_demapper"]
    if netlist is not None:
        watches.append("dv/gate/gate_llr_calc_lane.v")
        tops.append("gate_llr_calc_lane")
    files = unit_sources(name, spec, netlist, unit_files(["rtl/vmd_sinr_report.f"]),
                         "dv/gate/tb_gate_demapper.v", watches)
    binary = compile_bench(name, tops, files, {}, netlist, "tb_gate_demapper")
    words = 0
    cycles = 0
    for seed, groups, stall in runs:
        folder = os.path.join(BUILD, name, f"demapper_seed{seed}")
        say(f"{name}: seed {seed}, {groups} groups from the model, {stall} percent stalls")
        gate.run([sys.executable, os.path.join(ROOT, DEMAPPER_VECTORS), "--seed", str(seed),
                  "--groups", str(groups), "--out", folder],
                 os.path.join(BUILD, name, f"gen_demapper_{seed}.log"), 600)
        text = simulate(name, binary, [f"+vectors={folder}", f"+stall={stall}", "+ports=16",
                                       f"+seed={seed}"], args.sim_limit, f"demapper{seed}")
        cycles += control_known(name, text, f"seed {seed}")
        found = re.search(r"^PASS: demapper against the model, (\d+) words$", text, re.M)
        expected = sum(1 for _ in open(os.path.join(folder, "expect.txt")))
        if not found or int(found.group(1)) != expected:
            gate.fail(f"{name}: the demapper run of seed {seed} did not check all {expected} "
                      "words")
        words += expected
    seeds = ",".join(str(seed) for seed, _, _ in runs)
    lanes = "lane 0 the netlist, lanes 1 to 7 RTL" if netlist is not None else "RTL"
    return (f"tb_gate_demapper ({lanes}), seeds {seeds}: {words} LLR words and job ends equal "
            f"to the model and known, control outputs known on all {cycles} cycles out of reset")


def icarus_ldl_solver(name):
    """tb_ldl_solver.sv with two changes for Icarus, written into the build folder.

    Icarus 13 cannot read with $fscanf into an element of a two-dimensional array, so the
    Gram entries are read through temporaries. The A^-1 read index starts unknown instead
    of zero: the read address logic of vmd_ldl_ainv_buf is an always @(*) block, which a
    Verilog event simulator runs only when an input changes, and a first read of index 0
    from buffer 0 changes none of them.
    """
    source = os.path.join(ROOT, "dv", "units", "ldl_solver", "tb_ldl_solver.sv")
    text = open(source).read()
    changes = [
        ('        count = $fscanf(file, "%h %h\\n", case_re[c][e], case_im[c][e]);\n',
         '        count = $fscanf(file, "%h %h\\n", entry_re, entry_im);\n'
         "        case_re[c][e] = entry_re;\n"
         "        case_im[c][e] = entry_im;\n"),
        ("    integer count;\n    file = $fopen(path, \"r\");\n",
         "    integer count;\n    reg [39:0] entry_re;\n    reg [39:0] entry_im;\n"
         "    file = $fopen(path, \"r\");\n"),
        ("  reg [5:0] ainv_rd_index = 0;\n", "  reg [5:0] ainv_rd_index;\n"),
    ]
    for old, new in changes:
        if text.count(old) != 1:
            gate.fail(f"{name}: tb_ldl_solver.sv no longer holds one copy of {old.strip()!r}")
        text = text.replace(old, new)
    path = os.path.join(BUILD, name, "tb_ldl_solver_icarus.sv")
    with open(path, "w") as handle:
        handle.write(text)
    return path


def run_ldl_solver(name, spec, netlist, args, seeds, cases):
    """The solver against the model, with the product netlist in its 33 x 33 uses."""
    watches = ["dv/gate/tb_gate_watch_ldl_solver.v"]
    tops = ["tb_ldl_solver", "tb_gate_watch_ldl_solver"]
    if netlist is not None:
        watches.append("dv/gate/gate_ldl_mul_uses.v")
        tops.append("gate_ldl_mul_uses")
    files = unit_sources(name, spec, netlist, [], icarus_ldl_solver(name), watches)
    binary = compile_bench(name, tops, files, {}, netlist, "tb_ldl_solver")
    cycles = 0
    for seed in seeds:
        rng = np.random.default_rng(seed)
        batch = ldl_solver_test.make_cases(rng, cases, [])
        stim = os.path.join(BUILD, name, f"stim_{seed}.txt")
        out = os.path.join(BUILD, name, f"out_{seed}.txt")
        ldl_solver_test.write_stimulus(stim, batch)
        if os.path.exists(out):
            os.remove(out)
        say(f"{name}: seed {seed}, {cases} cases of the solver test, isolated")
        text = simulate(name, binary, [f"+stim={stim}", f"+out={out}", "+isolated=1",
                                       "+item_stall=30", "+disrupt=0", f"+seed={seed}"],
                        args.sim_limit, f"solver{seed}")
        cycles += control_known(name, text, f"seed {seed}")
        if "tb_ldl_solver: finished" not in text or not os.path.exists(out):
            gate.fail(f"{name}: the solver run of seed {seed} did not finish")
        for line in open(out):
            if re.search(r"[xXzZ]", " ".join(line.split()[1:])):
                gate.fail(f"{name}: seed {seed} wrote an unknown value: {line.strip()[:100]}")
        failures, _ = ldl_solver_test.compare(out, batch, 1)
        if failures:
            gate.fail(f"{name}: seed {seed} differs from the model in {failures} cases")
    uses = "u_mul_sinr, u_mul_unbias and u_mul_llr the netlist, u_mul_mse RTL" \
        if netlist is not None else "RTL"
    return (f"tb_ldl_solver ({uses}), seeds {','.join(map(str, seeds))}: {len(seeds) * cases} "
            f"cases, every A^-1 entry, completion and item equal to the model and known, "
            f"control outputs known on all {cycles} cycles out of reset")


def write_vectors(path, rows, in_width, out_width):
    """One hex line per vector: stimulus, expected response and compare mask, low to high."""
    digits = (in_width + 2 * out_width + 3) // 4
    with open(path, "w") as handle:
        for stimulus, expected, care in rows:
            value = stimulus | (expected & care) << in_width | care << (in_width + out_width)
            handle.write(f"{value:0{digits}x}\n")


def signed_draw(rng, width):
    """A signed value of width bits, corners and small values more often than chance."""
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    choice = rng.random()
    if choice < 0.05:
        return rng.choice([low, low + 1, -1, 0, 1, high - 1, high])
    if choice < 0.3:
        bits = rng.randint(1, width)
        return rng.randint(-(1 << (bits - 1)), (1 << (bits - 1)) - 1)
    return rng.randint(low, high)


def llr_vectors(count, seed):
    """Random demapper lane inputs with the model's LLR bytes."""
    rng = random.Random(seed)
    rows = []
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
        stimulus = (valid | zero << 1 | mod << 2 | (real & 0xFFFF) << 5 | (imag & 0xFFFF) << 21
                    | unbias << 37 | scale << 55)
        rows.append((stimulus, word, (1 << 64) - 1))
    return rows


def product_vectors(count, seed):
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
    full = (1 << (2 * width)) - 1
    return [((a & mask) | (b & mask) << width, (a * b) & full, full) for a, b in pairs[:count]]


def adder_tree_vectors(count, seed):
    """Copy sums of 64 lane sums at the array's spans, one input word a cycle."""
    rng = random.Random(seed)
    count_in, in_width, sum_width = 64, 33, 39
    rows = []
    for number in range(count):
        span = 3 + number % 4 if number < 64 else rng.randint(3, 6)
        high = rng.randint(0, 1)
        # Draw every lane at a corner now and then, so the widest sums are reached
        if rng.random() < 0.05:
            corner = rng.choice([-(1 << (in_width - 1)), (1 << (in_width - 1)) - 1])
            values = [corner] * count_in
        else:
            values = [signed_draw(rng, in_width) for _ in range(count_in)]
        stimulus = span | high << 3
        for index, value in enumerate(values):
            stimulus |= (value & ((1 << in_width) - 1)) << (4 + in_width * index)
        # Spans of 8 give eight copies, and copy_high passes the upper four
        size = 1 << span
        copies = count_in >> span
        expected = 0
        care = 0
        for output in range(4):
            copy = output + (4 if span == 3 and high else 0)
            if copy >= copies:
                continue
            total = sum(values[copy * size:(copy + 1) * size])
            expected |= (total & ((1 << sum_width) - 1)) << (sum_width * output)
            care |= ((1 << sum_width) - 1) << (sum_width * output)
        rows.append((stimulus, expected, care))
    return rows


def chan_norm_vectors(count, seed):
    """One-layer rows through the model's whitening, normalization and interpolation."""
    rng = random.Random(seed)
    latency = 7
    tag_width = 10
    draws = []
    for number in range(count):
        exponent = rng.randint(0, 15)
        weight = rng.choice([0, 1, numerics.WEIGHT_ONE]) if rng.random() < 0.05 else \
            rng.randint(1, numerics.WEIGHT_ONE)
        # Keep most rows inside the block exponent's bound of |H w| <= 2^(31 - e)
        if rng.random() < 0.8 and weight:
            bound = min(32767, (1 << (31 - exponent)) // weight)
            parts = [rng.randint(-bound, bound) for _ in range(4)]
        else:
            parts = [signed_draw(rng, 16) for _ in range(4)]
        draws.append({
            "flush": int(number >= 16 and rng.random() < 0.01),
            "valid": int(rng.random() < 0.85),
            "tag": rng.randint(0, (1 << tag_width) - 1),
            "mask": int(rng.random() < 0.9),
            "exp": exponent,
            "weight": weight,
            "pair": int(rng.random() < 0.6),
            "interp": rng.choice([0, 1 << 15]) if rng.random() < 0.1 else rng.randint(0, 1 << 15),
            "parts": parts,
        })

    rows = []
    for number, draw in enumerate(draws):
        stimulus = (draw["flush"] | draw["valid"] << 1 | draw["tag"] << 2 | draw["mask"] << 12
                    | draw["exp"] << 13 | draw["weight"] << 17 | draw["pair"] << 34
                    | draw["interp"] << 35)
        for index, part in enumerate(draw["parts"]):
            stimulus |= (part & 0xFFFF) << (51 + 16 * index)

        # A row is dropped by a flush beside it or in the six cycles after it
        window = draws[number:number + latency]
        valid = draw["valid"] and not any(later["flush"] for later in window)

        raw0 = np.array(draw["parts"][:2], dtype=np.int64) * draw["mask"]
        raw1 = np.array(draw["parts"][2:], dtype=np.int64) * (draw["mask"] & draw["pair"])
        norm0 = numerics.normalize_entries(*numerics.whiten_entries(raw0[:1], raw0[1:],
                                                                    [draw["weight"]]),
                                           draw["exp"])
        norm1 = numerics.normalize_entries(*numerics.whiten_entries(raw1[:1], raw1[1:],
                                                                    [draw["weight"]]),
                                           draw["exp"])
        interp = draw["interp"] if draw["pair"] else 0
        out_re, out_im = numerics.interpolate(norm0, norm1, interp)
        data = (int(out_re[0]) & 0xFFFF) | (int(out_im[0]) & 0xFFFF) << 16
        expected = int(valid) | draw["tag"] << 1 | data << 11
        care = 1 | (((1 << 42) - 1) << 1 if valid else 0)
        rows.append((stimulus, expected, care))
    return rows


# Input fields of the PE lane testbench, low to high, as tb_gate_mac_pe.v packs them
PE_FIELDS = [("pe_index", 6), ("op_type", 3), ("op_hreg", 1), ("op_row", 4), ("op_col", 4),
             ("op_wslot", 2), ("op_antennas", 7), ("op_span_log", 3), ("op_ainv", 32),
             ("op_x", 32), ("mul_conj", 1), ("mul_filter", 1), ("mul_first", 1),
             ("mul_shift", 6), ("w_write", 1), ("w_write_slot", 2), ("aq_valid", 1),
             ("aq_wslot", 2), ("aq_col", 4), ("aq_data", 32), ("y_load_lo", 1),
             ("y_load_hi", 1), ("y_commit", 1), ("y_lo", 32), ("y_hi", 32), ("row_valid", 1),
             ("row_hreg", 1), ("row_index", 6), ("row_data", 512)]
PASS_GRAM, PASS_FILTER, PASS_RE, PASS_MF, PASS_ITER = range(5)


def complex_word(word):
    """Signed (real, imag) of a 32-bit word, real in the low half."""
    return (((word & 0xFFFF) ^ 0x8000) - 0x8000, (((word >> 16) & 0xFFFF) ^ 0x8000) - 0x8000)


def complex_product(a, b, conj):
    """a b, or conj(a) b."""
    if conj:
        return (a[0] * b[0] + a[1] * b[1], a[0] * b[1] - a[1] * b[0])
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def mac_pe_vectors(count, seed):
    """One PE lane's products and filter sums from its H, sample and W registers.

    Register contents are tracked as the ports load them, and a product whose operands
    were never loaded is left out of the comparison.
    """
    rng = random.Random(seed)
    sum_width = 33
    steps = [{name: 0 for name, _ in PE_FIELDS} for _ in range(count + 4)]
    h_regs = [[None] * 16, [None] * 16]
    w_slots = [None] * 4
    y_load = None
    y_use = None
    total = None
    terms_left = 0
    shift = 0
    filter_end = -8
    writes = {}
    rows = []
    pe_index = rng.randint(0, 63)
    for step in range(count):
        fields = steps[step]
        if step % 500 == 499:
            pe_index = rng.randint(0, 63)
        fields["pe_index"] = pe_index

        # Draw the op, a filter term while a filter runs
        last = step == count - 1
        if terms_left == 0 and not last and step < count - 24 and step >= filter_end + 2 \
                and rng.random() < 0.12:
            terms_left = rng.randint(1, 16)
            # Shifts past 36 would put the bias outside the 38-bit sum
            shift = rng.choice([0, 1, 36]) if rng.random() < 0.1 else rng.randint(12, 24)
            first = True
        else:
            first = False
        kind = PASS_FILTER if terms_left else rng.choice([PASS_GRAM, PASS_RE, PASS_MF, PASS_ITER])
        fields.update(op_type=kind, op_hreg=rng.randint(0, 1), op_row=rng.randint(0, 15),
                      op_col=rng.randint(0, 15), op_wslot=rng.randint(0, 3),
                      op_antennas=rng.choice([64, 8, 16, 24, 32, 40, 48, 56, rng.randint(0, 127)]),
                      op_span_log=rng.choice([3, 4, 5, 6, rng.randint(0, 7)]),
                      op_ainv=rng.getrandbits(32), op_x=rng.getrandbits(32))
        conj = kind in (PASS_GRAM, PASS_FILTER, PASS_MF)
        if rng.random() < 0.1 and kind != PASS_FILTER:
            conj = not conj
        if last:
            conj = False

        # Combine control of this op, in the next cycle
        steps[step + 1].update(mul_conj=int(conj), mul_filter=int(kind == PASS_FILTER),
                               mul_first=int(first), mul_shift=shift)

        # Operands from the registers as the earlier cycles left them
        copy_mask = ~(0x3F << fields["op_span_log"]) & 0x3F
        active = (pe_index & copy_mask) < fields["op_antennas"]
        h_sel = h_regs[fields["op_hreg"]]
        if not active:
            a = (0, 0)
        elif kind in (PASS_RE, PASS_ITER):
            a = w_slots[fields["op_wslot"]]
        else:
            a = h_sel[fields["op_row"]]
        b = {PASS_RE: y_use, PASS_MF: y_use, PASS_FILTER: complex_word(fields["op_ainv"]),
             PASS_ITER: complex_word(fields["op_x"])}.get(kind, h_sel[fields["op_col"]])
        product = None if a is None or b is None else complex_product(a, b, conj)

        # A filter sums its terms on a rounding bias and writes W three cycles after the last
        if kind == PASS_FILTER:
            bias = (1 << (shift - 1)) if shift else 0
            base = (bias, bias) if first else total
            total = None if base is None or product is None else \
                (base[0] + product[0], base[1] + product[1])
            result = total
            terms_left -= 1
            if terms_left == 0:
                filter_end = step
                value = None if total is None else tuple(
                    saturate(component >> shift, 16) for component in total)
                writes[step + 3] = (rng.randint(0, 3), value)
        else:
            result = product
        if result is None:
            rows.append((0, 0))
        else:
            mask = (1 << sum_width) - 1
            rows.append(((result[0] & mask) | (result[1] & mask) << sum_width,
                         (1 << (2 * sum_width)) - 1))

        # Register loads at this edge, seen by the ops that follow
        if step in writes:
            slot, value = writes.pop(step)
            fields.update(w_write=1, w_write_slot=slot)
            w_slots[slot] = value
        else:
            slot = None
        if step < 8 or rng.random() < 0.1:
            aq_slot = step % 4 if step < 8 else rng.randint(0, 3)
            if aq_slot != slot:
                column = pe_index & 15 if step < 8 or rng.random() < 0.6 else rng.randint(0, 15)
                fields.update(aq_valid=1, aq_wslot=aq_slot, aq_col=column,
                              aq_data=rng.getrandbits(32))
                if column == pe_index & 15:
                    w_slots[aq_slot] = complex_word(fields["aq_data"])
        fields.update(y_lo=rng.getrandbits(32), y_hi=rng.getrandbits(32))
        if step in (4, 5) or rng.random() < 0.15:
            fields["y_commit"] = 1
            y_use = y_load
        if step < 4 or rng.random() < 0.2:
            high = rng.randint(0, 1)
            fields["y_load_hi" if high else "y_load_lo"] = 1
            y_load = complex_word(fields["y_hi" if high else "y_lo"])
        if step < 2 or rng.random() < 0.25:
            row = pe_index if step < 2 or rng.random() < 0.5 else rng.randint(0, 63)
            fields.update(row_valid=1, row_hreg=step % 2 if step < 2 else rng.randint(0, 1),
                          row_index=row, row_data=rng.getrandbits(512))
            span = row
            for bit in range(1, 6):
                span |= row >> bit
            if pe_index & span == row:
                h_regs[fields["row_hreg"]] = [complex_word(fields["row_data"] >> (32 * entry))
                                             for entry in range(16)]

    vectors = []
    for step in range(count):
        stimulus = 0
        offset = 0
        for name, width in PE_FIELDS:
            stimulus |= (steps[step][name] & ((1 << width) - 1)) << offset
            offset += width
        vectors.append((stimulus, rows[step][0], rows[step][1]))
    return vectors


# Vector testbenches: file, top, writer, input and output widths
VECTOR_BENCHES = {
    "mac_pe": ("dv/gate/tb_gate_mac_pe.v", "tb_gate_mac_pe", mac_pe_vectors,
               sum(width for _, width in PE_FIELDS), 66),
    "adder_tree": ("dv/gate/tb_gate_adder_tree.v", "tb_gate_adder_tree", adder_tree_vectors,
                   2116, 156),
    "chan_norm": ("dv/gate/tb_gate_chan_norm.v", "tb_gate_chan_norm", chan_norm_vectors,
                  115, 43),
    "llr_calc": ("dv/gate/tb_gate_llr_calc.v", "tb_gate_llr_calc", llr_vectors, 73, 64),
    "ldl_mul": ("dv/gate/tb_gate_ldl_mul.v", "tb_gate_ldl_mul", product_vectors, 66, 66),
}


def run_vectors(name, spec, netlist, count, seed, args):
    """A unit's vector testbench against a vector file written here."""
    testbench, top, writer, in_width, out_width = VECTOR_BENCHES[name]
    files = ["dv/gate/tb_gate_vectors.v", "dv/gate/tb_gate_watch.v"]
    if netlist is None:
        files += unit_files(spec["lists"])
    elif spec["wrapper"]:
        files += wrapper_files(name, spec) + [path for path in unit_files(spec["lists"])
                                              if path != spec["source"]]
    binary = compile_bench(name, [top], files + [testbench], {}, netlist, top)
    vectors = os.path.join(BUILD, name, "vectors.hex")
    say(f"{name}: writing {count} vectors, seed {seed}")
    rows = writer(count, seed)
    write_vectors(vectors, rows, in_width, out_width)
    whole = sum(1 for _, _, care in rows if care == (1 << out_width) - 1)
    text = simulate(name, binary, [f"+vectors={vectors}", f"+count={count}"], args.sim_limit,
                    f"vectors{seed}")
    found = re.search(r"gate: (\d+) vectors checked, 0 mismatches, 0 unknown, output unknown",
                      text)
    if not found or "gate: finished" not in text or int(found.group(1)) != count:
        gate.fail(f"{name}: the vector run did not finish cleanly")
    control = re.search(r"gate: control outputs checked on (\d+) cycles", text)
    return count, whole, int(control.group(1)) if control else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", default=",".join(NETLISTS),
                        help="comma-separated netlists to run: " + ", ".join(NETLISTS))
    parser.add_argument("--synth-limit", type=int, default=3600)
    parser.add_argument("--sim-limit", type=int, default=7200)
    parser.add_argument("--wait-limit", type=int, default=14400,
                        help="seconds to wait for a running layout flow before a synthesis")
    parser.add_argument("--no-wait", action="store_true",
                        help="synthesize while a layout flow runs, under a lower memory limit")
    parser.add_argument("--reuse", action="store_true", help="keep existing netlists")
    parser.add_argument("--netlists", metavar="FOLDER",
                        help="take every netlist from FOLDER/<name>/ instead of synthesizing")
    parser.add_argument("--synth-only", action="store_true",
                        help="synthesize the netlists and run nothing")
    parser.add_argument("--vectors", type=int, default=20000,
                        help="vectors of each vector testbench")
    parser.add_argument("--tree-items", type=int, default=8,
                        help="items of the 64-PE array run of the adder tree")
    parser.add_argument("--demapper-seeds", default="1,2,3,4",
                        help="seeds of the demapper runs of the LLR lane")
    parser.add_argument("--demapper-groups", type=int, default=150,
                        help="groups of each demapper run of the LLR lane")
    parser.add_argument("--solver-cases", type=int, default=48,
                        help="cases of the solver run of the split product")
    parser.add_argument("--rtl", action="store_true",
                        help="run the same testbenches on the RTL, to check them")
    args = parser.parse_args()

    for tool in ("yosys", "iverilog", "vvp", "prlimit", "pgrep", "stdbuf"):
        if shutil.which(tool) is None:
            gate.fail(f"{tool} not found")
    if not args.rtl and not os.environ.get("FLOW_HOME"):
        gate.fail("FLOW_HOME does not point to the OpenROAD flow scripts")
    if args.rtl and (args.netlists or args.synth_only):
        gate.fail("--rtl runs no netlist, so it takes neither --netlists nor --synth-only")
    # Keep RTL runs in a folder of their own, because both kinds write the same file names
    if args.rtl:
        global BUILD
        BUILD = os.path.join(BUILD, "rtl")
    names = [name for name in args.only.split(",") if name]
    for name in names:
        if name not in NETLISTS:
            gate.fail(f"no netlist named {name}")

    # Synthesize every netlist first, so that the waits for layout flows come together
    netlists = {}
    for name in names:
        os.makedirs(os.path.join(BUILD, name), exist_ok=True)
        if args.rtl:
            netlists[name] = (None, 0, "")
        elif args.netlists:
            netlists[name] = given_netlist(name, NETLISTS[name], args.netlists)
        else:
            netlists[name] = synthesize(name, NETLISTS[name], args)
    if args.synth_only:
        say(f"{len(names)} netlists written, nothing simulated")
        return

    summary = []
    failed = []
    for name in names:
        netlist, cells, made = netlists[name]
        level = "RTL" if args.rtl else f"netlist of {cells} cells, {made}"
        say(f"{name}: running the {level}")

        # Record a failed or unfinished netlist and go on with the next one
        try:
            results = run_netlist(name, netlist, args)
        except (SystemExit, Exception) as error:
            if not isinstance(error, SystemExit):
                print(f"FAIL: {name}: {type(error).__name__}: {error}", flush=True)
            failed.append(name)
            summary.append(f"FAIL: {name} ({level}): see the FAIL line above and "
                           f"{os.path.relpath(os.path.join(BUILD, name), ROOT)}")
            print(summary[-1], flush=True)
            continue
        summary.append(f"PASS: {name} ({level}): {'; '.join(results)}")
        print(summary[-1], flush=True)

    with open(os.path.join(BUILD, "datapath_rtl.txt" if args.rtl else "datapath.txt"), "w") as out:
        out.write("\n".join(summary) + "\n")
    kind = "RTL runs" if args.rtl else "netlists"
    if failed:
        gate.fail(f"{len(failed)} of {len(names)} datapath {kind} failed or did not finish: "
                  f"{', '.join(failed)}")
    print(f"PASS: {len(names)} datapath {kind} match their expected values", flush=True)


def run_netlist(name, netlist, args):
    """Every testbench of one netlist, each giving a result line."""
    spec = NETLISTS[name]
    results = []
    if name in VECTOR_BENCHES:
        count, whole, control = run_vectors(name, spec, netlist, args.vectors, 1, args)
        top = VECTOR_BENCHES[name][1]
        known = f", control outputs known on all {control} cycles out of reset" \
            if control else ""
        results.append(f"{top}: {count} vectors equal to the expected values, {whole} of "
                       f"them in every output bit, output unknown at the start{known}")
    if name == "mac_pe":
        results.append(run_mac_array(name, spec, netlist, args, 4, [1, 2, 3], 8, 2, []))
    elif name == "adder_tree":
        results.append(run_mac_array(name, spec, netlist, args, 64, [1], args.tree_items, 2,
                                     [16, 24, 40, 56, 8, 48, 32, 64]))
    elif name == "llr_calc":
        runs = [(int(seed), args.demapper_groups, 30) for seed in args.demapper_seeds.split(",")]
        results.append(run_demapper(name, spec, netlist, args, runs))
    elif name == "ldl_mul":
        results.append(run_ldl_solver(name, spec, netlist, args, [1], args.solver_cases))
    elif name == "chan_norm":
        results.append(run_chan_cond(name, spec, netlist, args,
                                     [("seeds", 1), ("whiten", 11), ("interp", 19)]))
    return results


if __name__ == "__main__":
    main()
