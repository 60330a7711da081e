#!/usr/bin/env python3
"""Check every value of sw/vmd_regs.h against rtl/vmd_defs.vh."""

import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
DEFS = os.path.join(ROOT, "rtl", "vmd_defs.vh")
HEADER = os.path.join(ROOT, "sw", "vmd_regs.h")

# Definitions that software sees; the rest describe the inside of the block
VISIBLE = re.compile(
    r"^VMD_(ID_VALUE|VERSION_VALUE|CTX_|REG_|CTRL_|STATUS_|FATAL_|RING_|IRQ_|LAST_|CNT_|ATTR_|"
    r"RESP_|DESC_|D_|MODE_|BLOCK_|TIME_|MOD_|INTERP_ONE|CPL_BYTES|C_|ST_|FIELD_|DETAIL_|"
    r"STREAM_|SINR_RECORD_BYTES|SINR_W|MAX_ANT|MIN_ANT|MAX_LAYERS|MAX_UES|CARRIER_PRBS|"
    r"SYMBOLS|RE_PER_PRB|MAX_EST|CHAN_ROW_BYTES)")

# Plain numbers that are bit positions, in a register or in a record
REGISTER_BIT = re.compile(r"^VMD_(CTRL_\w+|STATUS_(IDLE|BUSY|ABORT_DONE|HALTED)|"
                          r"IRQ_(JOB_DONE|JOB_ERROR|ABORT_DONE|FATAL)|LAST_PIVOT|"
                          r"CNT_(JOBS|DESC_INV|READ_ERR|WRITE_ERR|ABORTED|PIVOT)|C_FLAG_\w+)$")
RECORD = re.compile(r"^VMD_(D|C)_")


def verilog_value(text, name):
    """Return an int, or (msb, lsb) for a range."""
    text = text.replace("_", "").strip()
    match = re.fullmatch(r"(\d+):(\d+)", text)
    if match:
        return int(match.group(1)), int(match.group(2))
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2)])
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise SystemExit(f"FAIL: cannot parse the value of {name} in vmd_defs.vh: '{text}'")


def read_defs():
    values = {}
    with open(DEFS) as handle:
        for line in handle:
            line = line.split("//")[0]
            match = re.match(r"\s*`define\s+(\w+)\s+(.+?)\s*$", line)
            if match and VISIBLE.match(match.group(1)):
                values[match.group(1)] = verilog_value(match.group(2), match.group(1))
    return values


def read_header():
    values = {}
    with open(HEADER) as handle:
        text = re.sub(r"/\*.*?\*/", "", handle.read(), flags=re.S)
    for line in text.splitlines():
        match = re.match(r"\s*#define\s+(\w+)(\(?)\s*(.*?)\s*$", line)
        if not match or match.group(2) or not match.group(3):
            continue
        literal = re.fullmatch(r"\(?\s*(0[xX][0-9a-fA-F]+|\d+)[uUlL]*\s*\)?", match.group(3))
        if not literal:
            raise SystemExit(f"FAIL: cannot parse the value of {match.group(1)} in vmd_regs.h")
        values[match.group(1)] = int(literal.group(1), 0)
    return values


def expected_header(defs):
    """Translate the visible definitions into the header's names and values."""
    expected = {}
    done = set()
    for name, value in defs.items():
        if not VISIBLE.match(name) or name in done:
            continue
        base = name[:-4] if name.endswith("_LSB") else None

        # Field given as an LSB and MSB pair
        if base and base + "_MSB" in defs:
            msb, lsb = defs[base + "_MSB"], value
            expected[base + "_SHIFT"] = lsb
            expected[base + "_MASK"] = ((1 << (msb - lsb + 1)) - 1) << lsb
            done |= {name, base + "_MSB"}
            continue

        # Array field of a record given as an LSB and an element width
        if base and base + "_W" in defs and RECORD.match(name):
            expected[base + "_BYTE"] = value // 8
            expected[base + "_SHIFT"] = value % 8
            expected[base + "_BITS"] = defs[base + "_W"]
            done |= {name, base + "_W"}
            continue
        if name.endswith("_MSB") and name[:-4] + "_LSB" in defs:
            continue
        if name.endswith("_W") and name[:-2] + "_LSB" in defs:
            continue

        # Ranges and single bits
        if isinstance(value, tuple) or REGISTER_BIT.match(name) or \
                (RECORD.match(name) and not name.startswith("VMD_C_FLAG_")):
            msb, lsb = value if isinstance(value, tuple) else (value, value)
            if RECORD.match(name) and not name.startswith("VMD_C_FLAG_"):
                expected[name + "_BYTE"] = lsb // 8
                expected[name + "_SHIFT"] = lsb % 8
                expected[name + "_BITS"] = msb - lsb + 1
            else:
                expected[name + "_SHIFT"] = lsb
                expected[name + "_MASK"] = ((1 << (msb - lsb + 1)) - 1) << lsb
            continue
        expected[name] = value
    return expected


def compile_header():
    compiler = shutil.which("cc") or shutil.which("gcc")
    if not compiler:
        print("FAIL: no C compiler to check that vmd_regs.h compiles")
        return False
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "use.c")
        with open(source, "w") as handle:
            handle.write('#include "vmd_regs.h"\nint main(void) { return 0; }\n')
        result = subprocess.run([compiler, "-std=c11", "-Wall", "-Werror", "-fsyntax-only",
                                 "-I", os.path.join(ROOT, "sw"), source],
                                capture_output=True, text=True)
    if result.returncode != 0:
        print("FAIL: vmd_regs.h does not compile\n" + result.stderr)
        return False
    return True


def main():
    defs = read_defs()
    header = read_header()
    expected = expected_header(defs)
    internal = sorted(name for name in defs if not VISIBLE.match(name))
    print(f"checking {len(header)} header values against {len(expected)} from vmd_defs.vh")
    print(f"not visible to software, so not in the header: {len(internal)} definitions "
          f"({', '.join(internal[:4])}, ...)")

    errors = 0
    for name in sorted(expected):
        if name not in header:
            print(f"FAIL: {name} = {expected[name]:#x} missing from vmd_regs.h")
            errors += 1
        elif header[name] != expected[name]:
            print(f"FAIL: {name} is {header[name]:#x} in vmd_regs.h, {expected[name]:#x} in vmd_defs.vh")
            errors += 1
    for name in sorted(set(header) - set(expected)):
        print(f"FAIL: {name} in vmd_regs.h has no counterpart in vmd_defs.vh")
        errors += 1

    print("compiling vmd_regs.h with its layout assertions")
    if not compile_header():
        errors += 1
    if errors:
        print(f"{errors} problems")
        return 1
    print(f"PASS: vmd_regs.h matches vmd_defs.vh ({len(expected)} values)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
