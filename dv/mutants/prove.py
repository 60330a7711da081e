#!/usr/bin/env python3
"""Prove that one mutant of the table is equivalent to the original RTL.

A proof is either an eqy run over the mutated module, or a k-induction miter
in sby in which the gold and gate copies of a module share every register
except those the mutant changes, which must agree where a condition says
they are read.
"""

import fcntl
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import run  # noqa: E402
import simlib  # noqa: E402


def item_define(name):
    """A value of the sequencer's item record header, such as a field's bit."""
    with open(os.path.join(HERE, "..", "..", "rtl", "vmd_seq_item.vh")) as handle:
        found = re.search(rf"`define {name} (\d+)", handle.read())
    if found is None:
        raise SystemExit(f"FAIL: rtl/vmd_seq_item.vh defines no {name}")
    return int(found.group(1))


def hreg_owner_invariants():
    """Invariants of vmd_seq_issue that give every busy H register exactly one
    owner: the H load in progress, an item of the ring, the pass record of a
    taken pass not yet accepted, an entry of the 16-entry release record
    between its head and its fill, or the idle release. A free register has
    none. The ring runs from re_ptr to the Gram stage (items past their Gram),
    to the load stage (loaded items) and to write_ptr."""
    end_bit = item_define("VMD_SEQ_F_END")
    item_bits = item_define("VMD_SEQ_ITEM_W")
    # Release record: H registers, A^-1 buffers, then two masks of the four W slots
    record_w = 2 + 2 + 2 * 4
    re_idle, re_filter, re_group, re_grp, re_pass, re_item_group = 0, 1, 2, 3, 4, 6
    g_idle = 0

    re_ptr = "{gold:re_ptr_reg}"
    past_gram = "{{gold:gram_ptr} - {gold:re_ptr_reg}}"
    past_load = "{{gold:load_ptr_reg} - {gold:re_ptr_reg}}"
    past_write = "{{gold:write_ptr_reg} - {gold:re_ptr_reg}}"
    re_state = "{gold:equalize.re_state_reg}"
    gram_index = "{gold:gram_ptr}[1:0]"

    def place(slot):
        return "{1'b0, {2'd%d - %s[1:0]}}" % (slot, re_ptr)

    def bit(name, slot):
        return "{gold:%s}[%d]" % (name, slot)

    def in_gram(slot):
        return f"({place(slot)} < {past_gram})"

    def in_load(slot):
        return f"({place(slot)} >= {past_gram} && {place(slot)} < {past_load})"

    def re_owns(slot):
        return (f"({re_state} == 3'd{re_idle} || {re_state} == 3'd{re_filter} || "
                f"({bit('item_iter', slot)} && ({re_state} == 3'd{re_group} || {re_state} == 3'd{re_grp} || "
                f"{re_state} == 3'd{re_pass} || {re_state} == 3'd{re_item_group})))")

    def ring_end(slot):
        return "{gold:ring_reg}[%d]" % (slot * item_bits + end_bit)

    invariants = [
        # Ring pointers in order
        f"{past_gram} <= {past_load} && {past_load} <= {past_write} && {past_write} <= 3'd4",
        f"!{{gold:hload_valid}} || {past_load} < {past_write}",
        # Gram and RE stage states against their items
        f"{{gold:gram.state_reg}} == 2'd{g_idle} || ({past_gram} < {past_load} && "
        f"{{gold:loaded_item_reg}}[{gram_index}] && {{gold:solved_item}}[{gram_index}])",
        f"{re_state} == 3'd{re_idle} || {past_gram} != 3'd0",
        f"{re_state} != 3'd{re_filter} || ({{gold:solved_item}}[{re_ptr}[1:0]] && "
        f"!{{gold:item_iter}}[{re_ptr}[1:0]])",
        "{gold:slots.flight_fill_reg} <= 5'd16",
    ]
    for slot in range(4):
        invariants += [
            f"!{in_gram(slot)} || ((!{bit('item_iter', slot)} || {bit('solved_item', slot)}) && "
            f"(!{bit('solved_item', slot)} || !{ring_end(slot)}))",
            f"!{in_load(slot)} || !{bit('loaded_item_reg', slot)} || !{ring_end(slot)}",
            f"!{{gold:hload_valid}} || {place(slot)} != {past_load} || !{ring_end(slot)}",
        ]

    # Owners of each register
    for hreg in range(2):
        owners = [f"({{gold:hload_valid}} && {{gold:hload_hreg}} == 1'b{hreg})",
                  f"({{gold:pass.pass_valid_reg}} && {{gold:slots.pass_record_reg}}[{record_w - 2 + hreg}])",
                  f"{{gold:slots.idle_hreg_reg}}[{hreg}]"]
        for slot in range(4):
            named = f"{bit('item_hreg_reg', slot)} == 1'b{hreg}"
            owners += [f"({in_gram(slot)} && {bit('solved_item', slot)} && {named} && "
                       f"({place(slot)} != 3'd0 || {re_owns(slot)}))",
                       f"({in_load(slot)} && {bit('loaded_item_reg', slot)} && {named})"]
        for entry in range(16):
            owners += [f"({{1'b0, {{4'd{entry} - {{gold:slots.flight_head_reg}}}}}} < "
                       f"{{gold:slots.flight_fill_reg}} && "
                       f"{{gold:slots.flight_record_reg}}[{entry * record_w + record_w - 2 + hreg}])"]
        count = "(" + " + ".join("{4'd0, " + owner + "}" for owner in owners) + ")"
        invariants += [f"{count} <= 5'd1",
                       f"{{gold:hreg_busy_reg}}[{hreg}] == ({count} != 5'd0)"]

    # Copies of one register under the names of its submodules
    for name, alias in (("gram_ptr", "gram.gram_ptr"), ("re_ptr_reg", "gram.re_ptr"),
                        ("load_ptr_reg", "gram.load_ptr"), ("loaded_item_reg", "gram.loaded_item"),
                        ("item_hreg_reg", "gram.item_hreg"), ("solved_item", "gram.solved_item"),
                        ("item_iter", "gram.item_iter"), ("slots.flight_fill_reg", "slots.flight_fill"),
                        ("slots.flight_fill_reg", "flight_fill")):
        invariants += [f"{{gold:{name}}} == {{gold:{alias}}}"]
    for side in ("gold", "gate"):
        invariants += [f"{{{side}:hreg_loaded_reg}} == {{{side}:gram.hreg_loaded}}"]
    return invariants

# Each eqy proof names the module, its other RTL sources and, where its ports
# need conditioning, a harness in proofs/ that holds the module as an instance.
# Every other net of the same name in gold and gate is a cut point, so a proof
# covers the cone of the mutated line; nomatch lists the nets of that cone and
# groups joins wide nets into one partition each.
PROOFS = {
    "M29": dict(module="vmd_ldl_diag", harness="equiv_diag_mse.sv", instance="u_diag",
                sources=["rtl/vmd_ldl_mul.v", "rtl/vmd_ldl_partial.v"],
                nomatch=["q_prev_reg", "q_prev2_reg", "q_held", "mse_value_raw", "rest_value_raw",
                         "u_diag.g_sum_reg", "u_diag.rest_sum_reg", "u_diag.g_value",
                         "u_diag.rest_value", "u_diag.u_mul_mse.*"],
                groups=["u_diag.g_product", "diag_wr_value", "diag_wr_valid", "peak",
                        "u_diag.tree_lane", "u_diag.tree_leaf", "mse_layer", "u_diag.diag_wr_layer"],
                engine="smtbmc bitwuzla", depth=4),
}

# Induction proofs: the module and its file lists, the active-low reset if any,
# the registers whose copies may differ with the condition under which they must
# agree, outputs compared only under a condition (their valid bit), any input
# assumptions and further invariants (asserted, so proved), and trackers, miter
# registers of a width and next value that conditions can name. Every other
# register is shared by both copies, which must compute the same next state.
# Invariants that read the RTL's headers are given as a function, which is
# called only when that proof runs, so that a changed header stops only it.
INDUCTION = {
    # The issue ring takes item_data only with item_valid
    "M23": dict(module="vmd_seq_items", filelists=["rtl/vmd_array_seq.f"], reset="rst_n",
                holds={"block_reg": "!{gold:started_reg} || {gold:block_reg} == {gate:block_reg}"},
                outputs={"item_data": "{gold:item_valid}"}, engine="smtbmc bitwuzla", depth=2),
    # The demapper and the SINR report take grp_job_end only with grp_valid. The
    # demapper's grp_ready follows it at all times, and grp_ready is a free input here.
    "M18": dict(module="vmd_seq_equalize", filelists=["rtl/vmd_array_seq.f"], reset="rst_n",
                holds={"grp_job_end": "!{gold:grp_valid} || {gold:grp_job_end} == {gate:grp_job_end}"},
                outputs={"grp_job_end": "{gold:grp_valid}"}, engine="smtbmc bitwuzla", depth=2),
    # The demapper and the SINR report read grp_drop only for a group command, never for
    # an end marker, and every group command writes it
    "M50": dict(module="vmd_seq_equalize", filelists=["rtl/vmd_array_seq.f"], reset="rst_n",
                holds={"grp_drop": "!{gold:grp_valid} || {gold:grp_job_end} || {gold:grp_drop} == {gate:grp_drop}"},
                outputs={"grp_drop": "{gold:grp_valid} && !{gold:grp_job_end}"},
                engine="smtbmc bitwuzla", depth=2),
    # The H register loaded flag is read only for the loaded item at the Gram stage,
    # whose register is busy, and a load clears the flag of the free register it
    # takes. The array reports pass_done only for a pass in flight and keeps at most
    # 16 in flight, as a_flight_done and a_flight_bound of vmd_array_seq_checker
    # assert in every top-level testbench run.
    "M16": dict(module="vmd_seq_issue", filelists=["rtl/vmd_array_seq.f"], reset="rst_n",
                holds={"hreg_loaded_reg":
                       "(!{gold:hreg_busy_reg}[0] || {gold:hreg_loaded_reg}[0] == {gate:hreg_loaded_reg}[0])"
                       " && {gold:hreg_loaded_reg}[1] == {gate:hreg_loaded_reg}[1]"},
                assumes=["!{gold:rst_n} || !{gold:pass_done_valid} || {gold:slots.flight_fill_reg} != 5'd0",
                         "!{gold:rst_n} || !({gold:pass_valid} && {gold:pass_ready} && !{gold:pass_done_valid}) || "
                         "{gold:slots.flight_fill_reg} != 5'd16"],
                invariants=hreg_owner_invariants, engine="smtbmc bitwuzla", depth=2),
    # The scheduler starts jobs in slots 0 to 2, and a queue entry read while
    # invalid (slot 3 in the gate) would select an undefined bit of job_fail
    "M06": dict(module="vmd_array_seq", filelists=["rtl/vmd_array_seq.f"], reset="rst_n",
                holds={"queue_slot_reg":
                       "(!{gold:queue_valid_reg}[0] || {gold:queue_slot_reg}[1:0] == {gate:queue_slot_reg}[1:0])"
                       " && (!{gold:queue_valid_reg}[1] || {gold:queue_slot_reg}[3:2] == {gate:queue_slot_reg}[3:2])"},
                assumes=["{gold:job_start_slot} != 2'd3"],
                invariants=["{gold:queue_slot_reg}[1:0] != 2'd3 && {gold:queue_slot_reg}[3:2] != 2'd3"],
                engine="smtbmc bitwuzla", depth=2),
    # Both last flags are read only together with their valid flags
    "M33": dict(module="vmd_iter_gram", filelists=["rtl/vmd_iter_ctrl.f"], reset="rst_n",
                holds={"beat_last_reg": "!{gold:beat_valid_reg} || {gold:beat_last_reg} == {gate:beat_last_reg}",
                       "lanes_last_reg": "!{gold:lanes_valid_reg} || {gold:lanes_last_reg} == {gate:lanes_last_reg}"},
                engine="smtbmc bitwuzla", depth=2),
    # The mutated bit only feeds the lint sink "unused", which has no load
    "M34": dict(module="vmd_rd_engine", filelists=["rtl/vmd_common.f", "rtl/vmd_rd_engine.f"],
                reset="rst_n", holds={}, engine="smtbmc bitwuzla", depth=2),
    # Operand lanes at and past the layer count of the context read may differ. The
    # array multiplies them by Aq entries that vmd_iter_gram zeroes past the layer count.
    "M55": dict(module="vmd_iter_update",
                filelists=["rtl/vmd_common.f", "rtl/vmd_ldl_solver.f", "rtl/vmd_mac_array.f",
                           "rtl/vmd_iter_ctrl.f"],
                reset="rst_n",
                trackers={"x_rd_written_layers": (5, "{gold:x_rd_valid_reg} ? {gold:x_rd_layers_reg} : "
                                                     "{gold:x_rd_written_layers}")},
                holds={"x_rd_data": " && ".join(
                    f"({{gold:x_rd_written_layers}} <= 5'd{lane} || "
                    f"{{gold:x_rd_data}}[{32 * lane + 31}:{32 * lane}] == "
                    f"{{gate:x_rd_data}}[{32 * lane + 31}:{32 * lane}])" for lane in range(16))},
                outputs={"x_rd_data": "1'b0"}, engine="smtbmc yices", depth=2),
    # sigma_n may differ in the second cycle after a column load starts, when the
    # rounding half still belongs to the previous shift, and before the first load
    # since reset. The core reads sigma_n only with a diagonal write, which never falls
    # there (a_sigma_settled in vmd_ldl_solver_checker).
    "M61": dict(module="vmd_ldl_prep", filelists=["rtl/vmd_ldl_solver.f"], reset="rst_n",
                trackers={"load_seen": (1, "!{gold:rst_n} ? 1'b0 : ({gold:load_start} || {gold:load_seen})"),
                          "load_past1": (1, "{gold:load_start}"),
                          "load_past2": (1, "{gold:load_past1}")},
                holds={"sigma_n": "!{gold:load_seen} || {gold:load_past1} || {gold:load_past2} || "
                                  "{gold:sigma_n} == {gate:sigma_n}"},
                outputs={"sigma_n": "{gold:load_seen} && !{gold:load_past1} && !{gold:load_past2}"},
                engine="smtbmc bitwuzla", depth=3),
    # A segment end taken as the smaller of two layers is the same with < or <=
    "M35": dict(module="vmd_wr_stage", filelists=["rtl/vmd_common.f", "rtl/vmd_wr_engine.f"],
                reset="rst_n", holds={}, engine="smtbmc bitwuzla", depth=2),
    # The longer sign extension is cut back to the width of "anchor"
    "M42": dict(module="vmd_iter_lane",
                filelists=["rtl/vmd_ldl_solver.f", "rtl/vmd_iter_ctrl.f"],
                reset="", holds={}, engine="smtbmc bitwuzla", depth=2),
}

PORT = re.compile(r"^\s*(?:input|output)\s+(?:wire|reg)?\s*(?:signed\s+)?(?:\[[^\]]*\])?\s*(\w+)\s*,?\s*$")


def module_ports(module, source):
    """Port names of a module, read from its header."""
    with open(source) as handle:
        text = handle.read()
    header = text[text.index(f"module {module}"):]
    header = header[:header.index(");")]
    return [m.group(1) for m in map(PORT.match, header.splitlines()) if m]


def write_config(path, proof, gold, gate, tree):
    harness = os.path.join(HERE, "proofs", proof["harness"]) if proof.get("harness") else ""
    top = os.path.splitext(proof["harness"])[0] if harness else proof["module"]
    others = " ".join(os.path.join(tree, s) for s in proof["sources"])
    include = "-I" + os.path.join(tree, "rtl")
    lines = []
    for side, mutated in (("gold", gold), ("gate", gate)):
        if proof.get("slang"):
            read = f"read_slang {include} --top {top} {mutated} {others} {harness}".rstrip()
        else:
            read = f"read_verilog -sv {include} {mutated} {others} {harness}".rstrip()
        lines += [f"[{side}]", read, f"prep -flatten -top {top}", "memory", ""]

    # Port names inside the instance alias harness nets and are not cut
    lines += [f"[match {top}]"]
    if harness:
        lines += [f"gold-nomatch {proof['instance']}.{name}"
                  for name in module_ports(proof["module"], gold)]
    lines += [f"gold-nomatch {name}" for name in proof.get("nomatch", [])]
    lines += ["", f"[collect {top}]"] + [f"group {name}" for name in proof.get("groups", [])]
    lines += ["", "[strategy sby]", "use sby", f"depth {proof['depth']}",
              "engine " + proof["engine"], ""]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def run_prover(command, work):
    """Run eqy or sby and return its exit code and output, or None as the
    output where it could not run or did not finish."""
    try:
        result = subprocess.run(command, cwd=work, capture_output=True, text=True, timeout=1200)
    except FileNotFoundError:
        print(f"FAIL: {command[0]} is not on PATH")
        return None, None
    except subprocess.TimeoutExpired:
        print("FAIL: the proof timed out, which is no proof")
        return None, None
    return result.returncode, result.stdout + result.stderr


def prove_eqy(mutant, proof, gold, gate, tree, work):
    where = f"in {proof['harness']}" if proof.get("harness") else "as the top"
    print(f"eqy: {proof['module']} {where}, k-induction to depth {proof['depth']}", flush=True)
    config = os.path.join(work, mutant + ".eqy")
    write_config(config, proof, gold, gate, tree)
    code, output = run_prover(["eqy", "-f", "-j", "2", "-d", os.path.join(work, "eqy"), config], work)
    if output is None:
        return 1
    for line in output.splitlines():
        if "Failed to prove" in line or "ERROR" in line or "Successfully proved designs" in line:
            print(line)
    proved = code == 0 and "Successfully proved designs equivalent" in output \
        and "Failed to prove" not in output
    if not proved:
        print(output[-1500:])
        print(f"FAIL: {mutant} not proved equivalent (eqy returned {code})")
        return 1
    print(f"PASS: {mutant} proved equivalent, k-induction to depth {proof['depth']}")
    return 0


def flatten_side(side, proof, mutated, tree, work):
    """Flatten one copy of the module and turn each register into a state
    input (name.q) and a next-state output (name.d). Return the original
    ports and the registers, each as {name: (direction or None, width)}."""
    sources = [f for filelist in proof["filelists"] for f in simlib.read_filelist(filelist)
               if os.path.basename(f) != os.path.basename(mutated)] + [mutated]
    script = [f"read_slang -I{os.path.join(tree, 'rtl')} --top {proof['module']} " + " ".join(sources),
              f"hierarchy -check -top {proof['module']}", "proc", "flatten",
              f"hierarchy -top {proof['module']}", "memory", "opt_clean",
              "design -save flat", "delete t:*", f"write_json {side}_ports.json", "design -load flat",
              "expose -dff -evert-dff", "opt_clean",
              f"rename {proof['module']} {proof['module']}_{side}",
              f"write_rtlil {side}.il", "delete t:*", f"write_json {side}.json"]
    result = subprocess.run(["yosys", "-q", "-l", f"{side}.log", "-p", "; ".join(script)],
                            cwd=work, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout[-1500:] + result.stderr[-1500:])
        raise SystemExit(f"FAIL: yosys could not flatten the {side} copy of {proof['module']}")
    ports = {}
    for name, suffix in (("original", "_ports.json"), ("everted", ".json")):
        # Both files hold the module without its cells, because only port and
        # net names are read here and the full netlists in JSON ran to
        # hundreds of megabytes on the larger units
        with open(os.path.join(work, side + suffix)) as handle:
            modules = json.load(handle)["modules"]
        os.remove(os.path.join(work, side + suffix))
        module = modules.get(proof["module"]) or modules[proof["module"] + "_" + side]
        ports[name] = {port: (info["direction"], len(info["bits"]))
                       for port, info in module["ports"].items()}
        if name == "original":
            nets = {}
            for net, info in module["netnames"].items():
                nets.setdefault(tuple(info["bits"]), []).append(net)
    everted = ports.pop("everted")
    ports["registers"] = {name[:-2]: (None, width) for name, (_, width) in everted.items()
                          if name.endswith(".q") and name[:-2] + ".d" in everted}

    # Flattening leaves a register under several names, each everted alone
    ports["aliases"] = {name: [other for other in group if other != name and other in ports["registers"]]
                        for group in nets.values() for name in group if name in ports["registers"]}
    return ports


def escaped(name):
    return "\\" + name + " "


def write_miter(path, proof, ports):
    """The miter: both copies on the same inputs and the same registers,
    except the held ones, which each copy keeps for itself. The copies must
    compute the same next state for every shared register, the held ones
    must agree under their conditions, and the outputs under theirs. The
    first cycle is a reset from one state."""
    original, registers = ports["original"], ports["registers"]
    held = dict(proof["holds"])
    missing = [n for n in held if n not in registers]
    for name, condition in proof["holds"].items():
        for alias in ports["aliases"].get(name, []):
            held[alias] = condition.replace(f":{name}}}", f":{alias}}}")
    missing += [n for n in proof.get("outputs", {}) if n not in original]
    if missing:
        raise SystemExit("FAIL: not found in the flattened module: " + ", ".join(missing))
    wire = {name: f"r{index}_" + re.sub(r"\W", "_", name)[:40]
            for index, name in enumerate(sorted(registers))}

    inputs = [n for n, (d, _) in original.items() if d == "input"]
    outputs = [n for n, (d, _) in original.items() if d == "output"]

    def state(side, name):
        return f"{side if name in held else 'gold'}_{wire[name]}"

    def signal(side, name):
        if name in registers:
            return state(side, name)
        if name in inputs:
            return escaped(name)
        if name in outputs:
            return f"{side}_out_{outputs.index(name)}"
        if name in proof.get("trackers", {}):
            return f"track_{name}"
        raise SystemExit(f"FAIL: {name} is neither a register nor an output")

    def expand(text):
        return re.sub(r"\{(gold|gate):([^}]+)\}", lambda m: signal(m.group(1), m.group(2)), text)

    lines = ["module vmd_mutant_miter ("]
    lines += [",\n".join(f"    input wire [{original[n][1] - 1}:0] {escaped(n)}" for n in inputs), ");", ""]
    lines += ["  reg checking = 1'b0;", "", "  always @(posedge clk) checking <= 1'b1;", ""]

    # Trackers are miter registers that remember a value of the gold copy, for
    # conditions that refer to the cycle in which a held register was written
    for name, (width, update) in proof.get("trackers", {}).items():
        lines += [f"  reg [{width - 1}:0] track_{name};",
                  f"  always @(posedge clk) track_{name} <= {expand(update)};", ""]
    for side in ("gold", "gate"):
        kept = [n for n in sorted(registers) if side == "gold" or n in held]
        lines += [f"  reg [{registers[n][1] - 1}:0] {side}_{wire[n]};" for n in kept]
        lines += [f"  wire [{registers[n][1] - 1}:0] {side}_{wire[n]}_next;" for n in sorted(registers)]
        lines += [f"  wire [{original[n][1] - 1}:0] {side}_out_{index};" for index, n in enumerate(outputs)]
        lines += [f"  always @(posedge clk) {side}_{wire[n]} <= {side}_{wire[n]}_next;" for n in kept]
        connections = [f"      .{escaped(n)}({escaped(n)})" for n in inputs]
        connections += [f"      .{escaped(n)}({side}_out_{index})" for index, n in enumerate(outputs)]
        connections += [f"      .{escaped(n + '.q')}({state(side, n)})" for n in sorted(registers)]
        connections += [f"      .{escaped(n + '.d')}({side}_{wire[n]}_next)" for n in sorted(registers)]
        lines += [f"  {proof['module']}_{side} {side} (", ",\n".join(connections), "  );", ""]

    # The reset cycle starts both copies from one state, so their next states
    # can differ there only in the held registers or through bits the model
    # leaves undefined (an out-of-range select), which the hardware computes
    # alike in both; the shared registers are compared from the next cycle on.
    lines += ["  always @* begin"]
    lines += [f"    assume ({expand(condition)});" for condition in proof.get("assumes", [])]
    lines += ["    if (!checking) begin"]
    if proof["reset"]:
        lines += [f"      assume (!{escaped(proof['reset'])});"]
    lines += [f"      assume (gold_{wire[n]} == gate_{wire[n]});" for n in held]
    lines += ["    end else begin"]
    lines += [f"      assert (gold_{wire[n]}_next == gate_{wire[n]}_next);" for n in sorted(registers)
              if n not in held]
    lines += [f"      assert ({expand(condition)});" for condition in held.values()]
    lines += [f"      assert ({expand(condition)});" for condition in proof.get("invariants", [])]
    for index, name in enumerate(outputs):
        condition = expand(proof.get("outputs", {}).get(name, "1'b1"))
        lines += [f"      assert (!({condition}) || gold_out_{index} == gate_out_{index});"]
    lines += ["    end", "  end", "", "endmodule", ""]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return len(registers)


def prove_induction(mutant, proof, gold, gate, tree, work):
    print(f"sby: {proof['module']} flattened, gold and gate in one miter, "
          f"k-induction to depth {proof['depth']}", flush=True)
    ports = flatten_side("gold", proof, gold, tree, work)
    if ports != flatten_side("gate", proof, gate, tree, work):
        print(f"FAIL: the gold and gate copies of {proof['module']} do not flatten to the same registers")
        return 1
    count = write_miter(os.path.join(work, "miter.sv"), proof, ports)
    print(f"{count} registers compared", flush=True)
    for name, condition in proof["holds"].items():
        print(f"  {name} where {condition}", flush=True)
    # Merge the logic that both copies compute from shared registers before
    # anything else, rather than run prep on the doubled netlist. On
    # vmd_iter_update prep took about 400 s of CPU, and sby's own preparation
    # runs opt on the merged model afterwards. The purge drops the public
    # names of internal nets that are unused or alias another name, which
    # cut the SMT model of vmd_iter_update from 165 to 127 MB, so a failed
    # proof's trace can lack some of the copies' internal nets.
    config = ["[options]", "mode prove", f"depth {proof['depth']}", "",
              "[engines]", proof["engine"], "",
              "[script]", f"read_rtlil {os.path.join(work, 'gold.il')}",
              f"read_rtlil {os.path.join(work, 'gate.il')}",
              "read_verilog -formal miter.sv", "hierarchy -check -top vmd_mutant_miter",
              "proc", "flatten", "opt_merge", "opt_clean -purge", "",
              "[files]", "miter.sv", ""]
    with open(os.path.join(work, mutant + ".sby"), "w") as handle:
        handle.write("\n".join(config))
    code, output = run_prover(["sby", "-f", mutant + ".sby"], work)
    tidy(work)
    if output is None:
        return 1
    status = re.findall(r"DONE \((\w+), rc=", output)
    for line in output.splitlines():
        if "summary:" in line or "Assert failed" in line or "DONE" in line:
            print(line)
    if code != 0 or status != ["PASS"]:
        print(output[-1500:])
        print(f"FAIL: {mutant} not proved equivalent (sby {status or 'gave no status'})")
        return 1
    print(f"PASS: {mutant} proved equivalent, k-induction to depth {proof['depth']}")
    return 0


def tidy(work):
    """Remove the netlists and models of a finished proof, which take
    gigabytes on the larger units, and keep its logs and reports."""
    for folder, _, files in os.walk(work):
        for name in files:
            if name.endswith((".il", ".json", ".smt2", ".aig", ".aim", ".btor", ".ywa")):
                os.remove(os.path.join(folder, name))


def built(proof):
    """The proof with its invariants as text, calling the function that gives them if any."""
    if callable(proof.get("invariants")):
        return dict(proof, invariants=proof["invariants"]())
    return proof


def proof_key(mutant, proof, gold, gate, tree, relative):
    """Digest of everything a proof reads: its setup, this script, the gold
    and gate files, every other RTL file of the tree, any harness and the
    prover versions."""
    # Hash the text of every condition, never the repr of a function
    setup = json.dumps([mutant, built(proof), relative], sort_keys=True)
    digest = hashlib.sha256(setup.encode())
    paths = [os.path.abspath(__file__), gold, gate]
    rtl = os.path.join(tree, "rtl")
    paths += [os.path.join(rtl, name) for name in sorted(os.listdir(rtl))
              if name != os.path.basename(relative)]
    if proof.get("harness"):
        paths.append(os.path.join(HERE, "proofs", proof["harness"]))
    for path in paths:
        digest.update(os.path.basename(path).encode())
        with open(path, "rb") as handle:
            digest.update(handle.read())
    for tool in ("yosys", "sby", "eqy"):
        try:
            version = subprocess.run([tool, "--version"], capture_output=True, text=True).stdout
        except FileNotFoundError:
            version = "missing"
        digest.update(version.encode())
    return digest.hexdigest()


def prove_once(mutant, proof, gold, gate, tree, work, relative):
    """Run the proof, or take the pass of the same proof from earlier in this run.

    The test runner names a results folder per run in VMD_PROOF_RESULTS.
    A mutant run and the formal suite's own test both prove the same row on
    the same files, so the second waits for the first on a lock and reports
    its pass instead of repeating it. A failed proof leaves no record, so it
    is always run again."""
    prove = prove_eqy if mutant in PROOFS else prove_induction
    results = os.environ.get("VMD_PROOF_RESULTS")
    if not results:
        return prove(mutant, proof, gold, gate, tree, work)
    os.makedirs(results, exist_ok=True)
    key = proof_key(mutant, proof, gold, gate, tree, relative)
    record = os.path.join(results, f"{mutant}_{key[:16]}.pass")
    with open(record + ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if os.path.exists(record):
            with open(record) as handle:
                first = handle.read().strip()
            print(f"same proof, files and tools as {first} in this run (digest {key[:16]})")
            print(f"PASS: {mutant} proved equivalent, k-induction to depth {proof['depth']}, "
                  f"by {first}")
            return 0
        code = prove(mutant, proof, gold, gate, tree, work)
        if code == 0:
            with open(record, "w") as handle:
                handle.write(os.environ.get("VMD_TEST", "a manual run") + "\n")
        return code


def main():
    mutant = sys.argv[1]
    proof = PROOFS.get(mutant) or INDUCTION.get(mutant)
    if proof is None:
        print(f"FAIL: no proof set up for {mutant}")
        return 1
    proof = built(proof)
    row = run.load_row(mutant)
    tree = os.getcwd()
    work = os.path.join(os.environ.get("VMD_BUILD", os.path.join(tree, "build")), "equiv", mutant)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)

    # Gold and gate: the original tree against the mutated copy run.py made, or
    # the current file against the row applied here
    original = os.environ.get("VMD_MUTANT_ORIGINAL")
    if original:
        row = dict(row, file=os.environ.get("VMD_MUTANT_FILE", row["file"]))
        gold = os.path.join(original, row["file"])
        gate = os.path.join(tree, row["file"])
        if not os.path.exists(gold) or not os.path.exists(gate):
            print(f"FAIL: {row['file']} is missing from the original or the mutated tree")
            return 1
    else:
        copy = os.path.join(work, "gate")
        os.makedirs(os.path.join(copy, "rtl"))
        for name in os.listdir(os.path.join(tree, "rtl")):
            shutil.copy(os.path.join(tree, "rtl", name), os.path.join(copy, "rtl"))
        found = run.locate(copy, row)
        if found is None:
            print(f"FAIL: '{row['old']}' is no longer one line of the RTL")
            return 1
        path, number = found
        run.apply(path, number, row["new"])
        row = dict(row, file=os.path.relpath(path, copy))
        gold = os.path.join(tree, row["file"])
        gate = os.path.join(copy, row["file"])

    # Check that the gate really differs from the gold by the row's line
    with open(gold) as handle:
        gold_lines = handle.read().splitlines()
    with open(gate) as handle:
        gate_lines = handle.read().splitlines()
    changed = [n for n, (a, b) in enumerate(zip(gold_lines, gate_lines), 1) if a != b]
    if len(gold_lines) != len(gate_lines) or len(changed) != 1 \
            or gate_lines[changed[0] - 1].strip() != row["new"]:
        print(f"FAIL: gold and gate of {mutant} do not differ by exactly the mutated line")
        return 1
    print(f"proving {mutant}: {row['file']}:{changed[0]}: {row['old']}  ->  {row['new']}", flush=True)
    return prove_once(mutant, proof, gold, gate, tree, work, row["file"])


if __name__ == "__main__":
    sys.exit(main())
