#!/usr/bin/env python3
"""Prove with eqy that one mutant of the table is equivalent to the original RTL."""

import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import run  # noqa: E402

# Each proof names the module, its other RTL sources and a harness in proofs/ that
# holds the module as an instance. Every other net of the same name in gold and
# gate is a cut point, so a proof covers the cone of the mutated line; nomatch
# lists the nets of that cone and groups joins wide nets into one partition each.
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

PORT = re.compile(r"^\s*(?:input|output)\s+(?:wire|reg)?\s*(?:signed\s+)?(?:\[[^\]]*\])?\s*(\w+)\s*,?\s*$")


def module_ports(module, source):
    """Port names of a module, read from its header."""
    with open(source) as handle:
        text = handle.read()
    header = text[text.index(f"module {module}"):]
    header = header[:header.index(");")]
    return [m.group(1) for m in map(PORT.match, header.splitlines()) if m]


def write_config(path, proof, gold, gate, tree):
    harness = os.path.join(HERE, "proofs", proof["harness"])
    top = os.path.splitext(proof["harness"])[0]
    ports = module_ports(proof["module"], gold)
    others = " ".join(os.path.join(tree, s) for s in proof["sources"])
    include = "-I" + os.path.join(tree, "rtl")
    lines = []
    for side, mutated in (("gold", gold), ("gate", gate)):
        lines += [f"[{side}]",
                  f"read_verilog -sv {include} {mutated} {others} {harness}",
                  f"prep -flatten -top {top}", "memory", ""]

    # Port names inside the instance alias harness nets and are not cut
    lines += [f"[match {top}]"]
    lines += [f"gold-nomatch {proof['instance']}.{name}" for name in ports]
    lines += [f"gold-nomatch {name}" for name in proof["nomatch"]]
    lines += ["", f"[collect {top}]"] + [f"group {name}" for name in proof["groups"]]
    lines += ["", "[strategy sby]", "use sby", f"depth {proof['depth']}",
              "engine " + proof["engine"], ""]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def main():
    mutant = sys.argv[1]
    if mutant not in PROOFS:
        print(f"FAIL: no proof set up for {mutant}")
        return 1
    proof = PROOFS[mutant]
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
    print(f"{proof['module']} in {proof['harness']}, k-induction to depth {proof['depth']}", flush=True)

    config = os.path.join(work, mutant + ".eqy")
    write_config(config, proof, gold, gate, tree)
    command = ["eqy", "-f", "-j", "2", "-d", os.path.join(work, "eqy"), config]
    try:
        result = subprocess.run(command, cwd=work, capture_output=True, text=True, timeout=1200)
    except FileNotFoundError:
        print("FAIL: eqy is not on PATH")
        return 1
    except subprocess.TimeoutExpired:
        print("FAIL: the proof timed out, which is no proof")
        return 1
    output = result.stdout + result.stderr
    for line in output.splitlines():
        if "Failed to prove" in line or "ERROR" in line or "Successfully proved designs" in line:
            print(line)
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in output \
        and "Failed to prove" not in output
    if not proved:
        print(output[-1500:])
        print(f"FAIL: {mutant} not proved equivalent (eqy returned {result.returncode})")
        return 1
    print(f"PASS: {mutant} proved equivalent, k-induction to depth {proof['depth']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
