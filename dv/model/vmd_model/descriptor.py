"""Descriptor and completion record fields, read from rtl/vmd_defs.vh."""

import os
import re

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
DEFS_PATH = os.path.join(ROOT, "rtl", "vmd_defs.vh")


def _load_defs(path=DEFS_PATH):
    defs = {}
    pattern = re.compile(r"`define\s+(VMD_\w+)\s+(.+?)\s*(//.*)?$")
    with open(path) as handle:
        for line in handle:
            match = pattern.match(line.strip())
            if not match:
                continue
            name, value = match.group(1), match.group(2).strip()
            span = re.fullmatch(r"(\d+):(\d+)", value)
            sized = re.fullmatch(r"\d+'[dhb]([0-9a-fA-F_]+)", value)
            if span:
                defs[name] = (int(span.group(1)), int(span.group(2)))
            elif sized:
                base = {"d": 10, "h": 16, "b": 2}[value.split("'")[1][0]]
                defs[name] = int(sized.group(1).replace("_", ""), base)
            elif re.fullmatch(r"\d+", value):
                defs[name] = int(value)
    return defs


DEFS = _load_defs()

SCALAR_FIELDS = ["TAG", "MODE", "ITERS", "WHITEN", "BLOCK", "TIME_MODE", "EST_COUNT",
                 "ANTENNAS", "LAYERS", "PRB_START", "PRB_COUNT", "SYMBOL_MASK",
                 "SYMBOL_STRIDE", "SAMPLE_BASE", "CHANNEL_BASE", "SINR_BASE"]
ARRAY_FIELDS = {"SYMBOL_CFG": 14, "LAYER_MOD": 16, "LAYER_UE": 16, "LLR_BASE": 16, "NOISE": 64}


def _span(name):
    value = DEFS["VMD_D_" + name]
    if isinstance(value, tuple):
        return value[1], value[0] - value[1] + 1
    return value, 1


def _array_span(name, index):
    lsb = DEFS[f"VMD_D_{name}_LSB"]
    width = DEFS[f"VMD_D_{name}_W"]
    return lsb + index * width, width


def unpack(raw):
    """Dictionary of descriptor fields from 512 bytes."""
    word = int.from_bytes(raw, "little")
    desc = {}
    for name in SCALAR_FIELDS:
        lsb, width = _span(name)
        desc[name] = (word >> lsb) & ((1 << width) - 1)
    for name, count in ARRAY_FIELDS.items():
        values = []
        for index in range(count):
            lsb, width = _array_span(name, index)
            values.append((word >> lsb) & ((1 << width) - 1))
        desc[name] = values
    return desc


def pack(desc):
    """512 bytes from a dictionary of fields (missing fields are zero)."""
    word = 0
    for name in SCALAR_FIELDS:
        lsb, width = _span(name)
        word |= (desc.get(name, 0) & ((1 << width) - 1)) << lsb
    for name, count in ARRAY_FIELDS.items():
        values = desc.get(name, [0] * count)
        for index in range(count):
            lsb, width = _array_span(name, index)
            word |= (values[index] & ((1 << width) - 1)) << lsb
    return word.to_bytes(DEFS["VMD_DESC_BYTES"], "little")


def field_code(name):
    return DEFS["VMD_FIELD_" + name]


def status_code(name):
    return DEFS["VMD_ST_" + name]


def completion_record(tag, status, detail=0, pivot_items=0, desc_index=0,
                      error_addr=0, llr_bytes=0, cycles=0):
    """64-byte completion record."""
    word = 0
    fields = [("VMD_C_TAG", tag), ("VMD_C_STATUS", status), ("VMD_C_DETAIL", detail),
              ("VMD_C_FLAGS", 1 << DEFS["VMD_C_FLAG_PIVOT"] if pivot_items else 0),
              ("VMD_C_DESC_INDEX", desc_index), ("VMD_C_PIVOT_BLOCKS", pivot_items),
              ("VMD_C_ERROR_ADDR", error_addr), ("VMD_C_LLR_BYTES", llr_bytes),
              ("VMD_C_CYCLES", cycles)]
    for name, value in fields:
        msb, lsb = DEFS[name]
        word |= (value & ((1 << (msb - lsb + 1)) - 1)) << lsb
    return word.to_bytes(DEFS["VMD_CPL_BYTES"], "little")
