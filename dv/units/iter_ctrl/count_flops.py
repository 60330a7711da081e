#!/usr/bin/env python3
"""Count the iterative control's flop bits by part, and its macro bits, with Yosys."""

import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
FLOP_MEMORY_LIMIT = 4096
LISTS = ["rtl/vmd_common.f", "rtl/vmd_ldl_solver.f", "rtl/vmd_mac_array.f", "rtl/vmd_iter_ctrl.f"]

# Register name patterns by part, first match wins
PARTS = [
    ("Gram buffer and Aq writer", r"^u_gram\."),
    ("Item parameter pipeline", r"^u_param\."),
    ("Update storage", r"^u_update\.(u_x_even|u_x_odd|u_x_operand|u_y|g_x_row|g_y_row)[.[]"),
    ("Update lanes and control", r"^u_update\."),
    ("Item table and contexts", r""),
]


def run_yosys(workdir):
    """Elaborate the unit and return the dump of its flops and memories and the stat report."""
    dump = os.path.join(workdir, "dump.txt")
    stat = os.path.join(workdir, "stat.txt")
    lists = " ".join(f"-f {name}" for name in LISTS)
    script = (
        f"read_slang -Irtl {lists} --top vmd_iter_ctrl; "
        "hierarchy -top vmd_iter_ctrl; proc; flatten; opt; memory -nomap; opt_clean; "
        f"tee -q -o {stat} stat -width; "
        f"tee -q -o {dump} dump t:$*dff* t:$mem_v2"
    )
    env = dict(os.environ, TMPDIR="/tmp")
    result = subprocess.run(["yosys", "-q", "-p", script], cwd=ROOT, capture_output=True,
                            text=True, env=env)
    if result.returncode != 0:
        sys.stdout.write(result.stdout + result.stderr)
        raise SystemExit("FAIL: yosys stopped on vmd_iter_ctrl")
    with open(dump) as handle:
        dump_text = handle.read()
    with open(stat) as handle:
        stat_text = handle.read()
    return dump_text, stat_text


def stat_total(text):
    """Flop bits in the stat report: count times width of every flop cell type."""
    if re.search(r"^\s*\d+\s+\$\w*latch\w*\s*$", text, re.M):
        raise SystemExit("FAIL: a latch holds bits that this count leaves out")
    total = 0
    for count, kind in re.findall(r"^\s*(\d+)\s+(\$\w*dff\w*)\s*$", text, re.M):
        width = re.search(r"_(\d+)$", kind)
        if width is None:
            raise SystemExit(f"FAIL: no width in stat line for {kind}")
        total += int(count) * int(width.group(1))
    return total


def classify(text):
    """Flop bits by part, and macro model bits, from the dump.

    A small written memory is mapped to flops in synthesis, so its bits count
    as flops, and a larger one outside the macro models fails. A memory
    without write ports is a constant table.
    """
    bits = {label: 0 for label, _ in PARTS}
    memory_flops = 0
    macro_bits = 0
    cells = re.findall(r"^\s*cell (\$\w+) (\S+)\n(.*?)^\s*end$", text, re.M | re.S)
    if not cells:
        raise SystemExit("FAIL: no flop in the dump")
    for kind, name, body in cells:
        # Name a flop by the signal on its output, since opt renames sliced flops
        output = re.search(r"connect \\Q \{?\s*\\(\S+)", body)
        short = output.group(1) if kind != "$mem_v2" and output else name.replace("\\", "")
        width = re.search(r"parameter \\WIDTH (\d+)", body)
        if width is None:
            raise SystemExit(f"FAIL: no width for {short}")
        count = int(width.group(1))
        if kind == "$mem_v2":
            size = re.search(r"parameter \\SIZE (\d+)", body)
            writes = re.search(r"parameter \\WR_PORTS (\d+)", body)
            if size is None or writes is None:
                raise SystemExit(f"FAIL: no size or write ports for memory {short}")
            count *= int(size.group(1))
            if int(writes.group(1)) == 0:
                continue
            if re.search(r"\.u_macro\.", short):
                macro_bits += count
                continue
            if count > FLOP_MEMORY_LIMIT:
                raise SystemExit(f"FAIL: written memory {short} of {count} bits is not a macro")
            memory_flops += count
        for label, pattern in PARTS:
            if re.search(pattern, short):
                bits[label] += count
                break
    return bits, memory_flops, macro_bits


def main():
    with tempfile.TemporaryDirectory() as workdir:
        print("elaborating vmd_iter_ctrl", flush=True)
        dump_text, stat_text = run_yosys(workdir)
    bits, memory_flops, macro_bits = classify(dump_text)
    total = stat_total(stat_text) + memory_flops
    if sum(bits.values()) != total:
        raise SystemExit(f"FAIL: parts sum to {sum(bits.values())}, stat gives {total}")

    for label, _ in PARTS:
        print(f"{label:<28}{bits[label]:>10,}")
    print(f"{'Total flop bits':<28}{total:>10,}")
    print(f"{'Register-file macro bits':<28}{macro_bits:>10,}")
    print(f"PASS: vmd_iter_ctrl holds {total:,} flop bits")
    return 0


if __name__ == "__main__":
    sys.exit(main())
