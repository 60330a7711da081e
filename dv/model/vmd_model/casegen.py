"""Case generator: named case definitions or seeds to case folders.

A case definition is a text file of lines:

    seed <n>
    setup <key> <value...>          copied to setup.txt (rd_latency, backpressure, ...)
    unsupported <feature...>        features the build rejects (default: iterative)
    job key=value ...               one descriptor, keys as in JOB_DEFAULTS
    random <jobs>                   that many jobs drawn from the seed
    sweep <jobs>                    that many jobs drawn across the whole range
    context <c> key=value ...       rings and slicing of context c, keys as in
                                    contexts.CONTEXT_DEFAULTS
    fault <kind> key=value ...      a read or write error, keys as in FAULT_DEFAULTS
    abort key=value ...             an abort of one context, keys as in ABORT_DEFAULTS

A case with a context line, or with a job of ctx above 0, runs every
context on its own rings (see contexts.py).

A name of the form random:<seed> or random:<seed>:<jobs> draws a mixed
slot from the seed instead.
"""

import math
import os

import numpy as np

from . import channel as ch
from . import contexts as cx
from . import job as jb
from .descriptor import pack
from .memory import Memory
from .numerics import QM

JOB_DEFAULTS = {
    "mode": "direct", "iters": 2, "antennas": 64, "layers": 4, "ues": "", "mods": "4",
    "prb_start": 0, "prb_count": 1, "mask": "0x3ffb", "block": 1, "time": "hold",
    "est": 1, "cfg": "", "whiten": 0, "noise": "flat", "snr": 30.0, "channel": "rayleigh",
    "level": 0.0, "fullscale": 0, "unaligned": 0, "invalid": "", "tag": -1,
    "power": "", "variance": 0.0, "ctx": 0, "phase": 0, "slot": -1,
}

FAULT_DEFAULTS = {"ctx": 0, "job": 0, "prb": 0, "ue": 0, "symbol": 0, "offset": 0, "resp": 2}
ABORT_DEFAULTS = {"ctx": 0, "cycle": -1, "records": -1, "write_back": -1, "fetch": -1,
                  "outstanding": -1, "job": 0, "slice": -1, "delay": 0, "after": 0}

BLOCK_CODE = {1: 0, 2: 1, 4: 2}
MOD_CODE = {"qpsk": 1, "16qam": 2, "64qam": 3, "256qam": 4, "1": 1, "2": 2, "3": 3, "4": 4}
CHANNELS = {"rayleigh": 0.0, "corr0.3": 0.3, "corr0.5": 0.5}
SAMPLE_RMS = 2 ** 15 / 4          # complex RMS of a sample at level 0 dB


class Allocator:
    """Bump allocator of non-overlapping regions."""

    def __init__(self, rng, base=0x10000):
        self.rng = rng
        self.next = base

    def take(self, length, unaligned=False, align=64):
        start = (self.next + align - 1) // align * align
        if unaligned:
            start += int(self.rng.integers(1, 64))
        self.next = start + length + 64
        return start


def parse_case(path):
    case = {"seed": 1, "setup": [], "unsupported": ["iterative"], "jobs": [], "contexts": {},
            "faults": [], "aborts": []}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#")[0].strip()
            if not line:
                continue
            key, _, rest = line.partition(" ")
            if key == "seed":
                case["seed"] = int(rest)
            elif key == "setup":
                case["setup"].append(rest.strip())
            elif key == "unsupported":
                case["unsupported"] = rest.split()
            elif key == "random":
                case["jobs"] += random_case(case["seed"], int(rest))["jobs"]
            elif key == "sweep":
                case["jobs"] += sweep_case(case["seed"], int(rest))["jobs"]
            elif key == "context":
                number, _, fields = rest.partition(" ")
                case["contexts"][int(number)] = cx.parse_fields(fields, cx.CONTEXT_DEFAULTS)
            elif key == "fault":
                kind, _, fields = rest.partition(" ")
                fault = cx.parse_fields(fields, FAULT_DEFAULTS)
                fault["kind"] = kind
                case["faults"].append(fault)
            elif key == "abort":
                case["aborts"].append(abort_event(cx.parse_fields(rest, ABORT_DEFAULTS)))
            elif key == "job":
                params = dict(JOB_DEFAULTS)
                for token in rest.split():
                    name, _, value = token.partition("=")
                    if name not in JOB_DEFAULTS:
                        raise SystemExit(f"{path}:{number}: unknown job key '{name}'")
                    params[name] = value
                case["jobs"].append(params)
            else:
                raise SystemExit(f"{path}:{number}: cannot parse '{line}'")
    return case


def abort_event(fields):
    """One abort from its keys: at a cycle, after records of its context, at the first write
    burst of a slice of another context's job, at the descriptor read of a job, or once this
    many reads are outstanding while the job before job computes and job is not yet read.
    delay adds cycles between the event and the CTRL write, and after holds the event off
    until that many cycles after the start."""
    for event in ("cycle", "records", "write_back", "fetch", "outstanding"):
        if fields[event] >= 0:
            return {"ctx": fields["ctx"], "event": event, "value": fields[event],
                    "job": fields["job"], "slice": fields["slice"], "delay": fields["delay"],
                    "after": fields["after"]}
    raise SystemExit(f"abort of context {fields['ctx']} names no event")


def is_contexts(case):
    return bool(case.get("contexts")) or any(int(p["ctx"]) for p in case["jobs"])


def _draw_ue_sizes(rng, layers):
    """Layers per UE, drawn in order until every layer has a UE."""
    sizes = []
    left = layers
    while left:
        size = int(rng.integers(1, left + 1))
        sizes.append(size)
        left -= size
    return sizes


def random_case(seed, jobs=None, avoid=()):
    """A mixed slot drawn from a seed, drawing no job that uses a feature in avoid."""
    rng = np.random.default_rng([seed, 0x5EED])
    jobs = jobs or int(rng.integers(2, 6))
    case = {"seed": seed, "setup": [], "unsupported": ["iterative"], "jobs": []}
    carrier = 0
    for _ in range(jobs):
        params = dict(JOB_DEFAULTS)
        antennas = int(rng.choice([8, 16, 24, 32, 40, 48, 56, 64]))
        layers = int(rng.integers(1, min(16, antennas) + 1))
        sizes = _draw_ue_sizes(rng, layers)
        mask = 0
        while mask == 0:
            mask = int(rng.integers(0, 1 << 14)) & int(rng.integers(0, 1 << 14))
        time_mode = str(rng.choice(["hold", "hold", "interp"]))
        est = 2 if time_mode == "interp" else int(rng.integers(1, 5))
        count = int(rng.integers(1, 6))
        start = carrier % 260
        carrier += count
        params.update({
            "antennas": antennas, "layers": layers, "ues": ",".join(map(str, sizes)),
            "mods": ",".join(str(int(rng.integers(1, 5))) for _ in sizes),
            "prb_start": start, "prb_count": count, "mask": hex(mask),
            "block": int(rng.choice([1, 2, 4])), "time": time_mode, "est": est,
            "whiten": int(rng.integers(0, 2)), "noise": str(rng.choice(["flat", "spread"])),
            "snr": float(rng.choice([10, 20, 30])),
            "channel": str(rng.choice(list(CHANNELS))), "level": float(rng.choice([0, -10, -40])),
            "unaligned": int(rng.integers(0, 2)),
        })
        if "packing" in avoid:
            params["antennas"] = 64
        if "block" in avoid:
            params["block"] = 1
        if "interp" in avoid:
            params["time"] = "hold"
        if "whiten" in avoid:
            params["whiten"] = 0
        if rng.random() < 0.15:
            params["invalid"] = str(rng.choice(INVALID_FIELDS))
        case["jobs"].append(params)
    return case


def sweep_case(seed, jobs=None):
    """Jobs drawn across the whole parameter range, iterative mode included."""
    rng = np.random.default_rng([seed, 0x5A1E])
    jobs = jobs or int(rng.integers(3, 7))
    case = {"seed": seed, "setup": [], "unsupported": [], "jobs": []}
    carrier = int(rng.integers(0, 273))
    for _ in range(jobs):
        params = dict(JOB_DEFAULTS)
        antennas = int(rng.choice([8, 16, 24, 32, 40, 48, 56, 64]))
        layers = int(rng.integers(1, min(16, antennas) + 1))
        sizes = _draw_ue_sizes(rng, layers)

        # Draw the PRB range, sometimes ending at the top of the carrier
        count = int(rng.integers(1, 7))
        start = carrier % 273
        if rng.random() < 0.2 or start + count > 273:
            start = 273 - count
        carrier = start + count

        # Draw the symbols and their channel selection
        mask = 0
        while mask == 0:
            mask = int(rng.integers(0, 1 << 14)) & int(rng.integers(0, 1 << 14))
        data_symbols = [s for s in range(14) if mask >> s & 1]
        time_mode = str(rng.choice(["hold", "hold", "interp"]))
        est = 2 if time_mode == "interp" else int(rng.integers(1, 5))
        if time_mode == "interp":
            cfg = [int(rng.choice([0, 32768, int(rng.integers(0, 32769))])) for _ in data_symbols]
        else:
            cfg = [int(rng.integers(0, est)) for _ in data_symbols]

        noise = str(rng.choice(["flat", "flat", "spread", "one_zero", "dead", "zero"]))
        mode = str(rng.choice(["direct", "iterative"]))
        params.update({
            "mode": mode, "iters": int(rng.integers(1, 5)),
            "antennas": antennas, "layers": layers, "ues": ",".join(map(str, sizes)),
            "mods": ",".join(str(int(rng.integers(1, 5))) for _ in sizes),
            "prb_start": start, "prb_count": count, "mask": hex(mask),
            "block": int(rng.choice([1, 2, 4])), "time": time_mode, "est": est,
            "cfg": ",".join(map(str, cfg)),
            "whiten": int(rng.integers(0, 2)), "noise": noise,
            "snr": float(rng.choice([10, 20, 30])),
            "channel": str(rng.choice(["rayleigh", "rayleigh", "corr0.3", "corr0.5"])),
            "level": float(rng.choice([0, -10, -40])),
            "fullscale": int(rng.random() < 0.1),
            "unaligned": int(rng.integers(0, 2)),
        })
        if len(sizes) > 1 and rng.random() < 0.3:
            params["power"] = ",".join(str(int(rng.choice([-6, 0, 0, 10]))) for _ in sizes)
        if rng.random() < 0.1:
            params["invalid"] = str(rng.choice(INVALID_FIELDS))
        case["jobs"].append(params)
    return case


def ctx_sweep_case(seed, jobs=None):
    """Jobs of the whole range over two to four contexts, with slicing, faults and an abort."""
    rng = np.random.default_rng([seed, 0xC7A5])
    count = int(rng.integers(2, 5))
    jobs = jobs or int(rng.integers(5, 11))
    case = sweep_case(seed, jobs)
    case.update({"contexts": {}, "faults": [], "aborts": [], "drop_faults": True})
    held = int(rng.integers(0, count))
    for c in range(count):
        setup = dict(cx.CONTEXT_DEFAULTS)
        setup.update({"slice": int(rng.choice([0, 1, 2, 3, 4, 5, 8, 16])),
                      "weight": int(rng.integers(1, 4)),
                      "doorbell": int(rng.choice([0, 0, int(rng.integers(1, 4000))])),
                      "ring_start": int(rng.integers(0, 4))})
        if rng.random() < 0.5:
            setup["cpl_log2"] = int(rng.integers(1, 3))
        if c == held:
            setup["hold"] = int(rng.integers(300, 3000))
        case["contexts"][c] = setup

    # Spread the jobs over the contexts, some of them long enough for several slices
    per_context = [0] * count
    for params in case["jobs"]:
        c = int(rng.integers(0, count))
        params["ctx"] = c
        params["job_index"] = per_context[c]
        per_context[c] += 1
        if rng.random() < 0.3:
            params["prb_count"] = int(rng.integers(8, 25))
            params["prb_start"] = int(rng.integers(0, 274 - params["prb_count"]))
    for c in range(count):
        setup = case["contexts"][c]
        needed = max(1, math.ceil(math.log2(per_context[c] + 1 + setup["ring_start"])))
        setup["desc_log2"] = needed

    # Place read and write errors on valid jobs, and one abort at a record
    for params in case["jobs"]:
        if params["invalid"] or rng.random() > 0.25:
            continue
        case["faults"].append({
            "kind": str(rng.choice(["data", "chan", "llr", "sinr"])), "ctx": params["ctx"],
            "job": params["job_index"], "prb": int(rng.integers(0, int(params["prb_count"]))),
            "ue": 0, "symbol": 0, "offset": 0, "resp": int(rng.choice([2, 3]))})
    if rng.random() < 0.6:
        c = int(rng.integers(0, count))
        case["aborts"].append({"ctx": c, "event": "records",
                               "value": int(rng.integers(0, per_context[c] + 1)), "job": 0,
                               "slice": -1})
    for params in case["jobs"]:
        del params["job_index"]
    return case


def describe(params):
    """One line naming what a job definition draws."""
    keys = ["mode", "iters", "antennas", "layers", "ues", "mods", "prb_start", "prb_count", "mask",
            "block", "time", "est", "cfg", "whiten", "noise", "snr", "channel", "level",
            "fullscale", "unaligned", "power", "variance", "invalid"]
    fields = []
    for key in keys:
        value = params[key]
        if key == "iters" and params["mode"] != "iterative":
            continue
        if value != JOB_DEFAULTS[key] or key in ("mode", "iters", "antennas", "layers", "prb_count",
                                                 "mask"):
            fields.append(f"{key}={value}")
    return " ".join(fields)


INVALID_FIELDS = ["MODE", "ITERS", "BLOCK", "TIME_MODE", "EST_COUNT", "ANTENNAS", "LAYERS",
                  "PRB", "SYMBOL_MASK", "SYMBOL_CFG", "LAYER_MOD", "LAYER_UE", "STRIDE"]


def _ue_sizes(params, layers):
    if params["ues"]:
        sizes = [int(v) for v in str(params["ues"]).split(",")]
    else:
        sizes = [layers]
    if sum(sizes) != layers:
        raise SystemExit(f"UE sizes {sizes} do not add up to {layers} layers")
    mods = [MOD_CODE[v.lower()] for v in str(params["mods"]).split(",")]
    if len(mods) == 1:
        mods = mods * len(sizes)
    return sizes, mods


def _layer_gains(params, sizes):
    """Amplitude of every layer from the per-UE power offsets in dB."""
    if not params["power"]:
        return np.ones(sum(sizes))
    offsets = [float(v) for v in str(params["power"]).split(",")]
    if len(offsets) != len(sizes):
        raise SystemExit(f"{len(offsets)} power offsets for {len(sizes)} UEs")
    return np.concatenate([np.full(size, 10 ** (db / 20)) for size, db in zip(sizes, offsets)])


def _symbol_cfg(rng, params, data_symbols, est):
    cfg = [0] * 14
    if params["cfg"]:
        values = [int(v) for v in str(params["cfg"]).split(",")]
        for index, s in enumerate(data_symbols):
            cfg[s] = values[index % len(values)]
        return cfg
    if params["time"] == "interp":
        for index, s in enumerate(data_symbols):
            cfg[s] = int(round(32768 * s / 13))
    else:
        for s in data_symbols:
            cfg[s] = min(est - 1, s * est // 14)
    return cfg


# Blocks of the shift_range channel in turn: pass shifts out of range
# (t = e + 9), exactly at the limit (t = e + 12), through the third shift
# step (t = e + 14), then a Rayleigh block
SHIFT_RANGE_BLOCKS = ["searched", "band2", "band1", "rayleigh"]


def shift_range_block(kind, antennas, layers):
    """Integer channel [antenna][layer] of one shift_range block, e = 14."""
    if layers != 14 or antennas < 16:
        raise SystemExit("the shift_range channel needs 14 layers and at least 16 antennas")
    h = np.zeros((antennas, layers), dtype=complex)
    if kind == "searched":
        path = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases", "channels", "shift_range.txt")
        with open(path) as handle:
            for line in handle:
                fields = line.split("#")[0].split()
                if fields:
                    a, l, i, q = map(int, fields)
                    h[a, l] = complex(i, q)
        return h
    supers = [1 + 1j, 1 + 1j] if kind == "band2" else [1 + 1j]
    band = np.eye(layers, dtype=complex)
    for i in range(layers):
        for k, value in enumerate(supers, 1):
            if i + k < layers:
                band[i, i + k] = value
    h[:layers, :] = band[::-1, ::-1]
    return h


def build_job(rng, params, alloc, memory, tag, record=None):
    """Fill memory with one job's inputs; return its descriptor fields.

    record, if given, receives the transmitted symbols per (symbol, PRB).
    """
    antennas = int(params["antennas"])
    layers = int(params["layers"])
    sizes, mods = _ue_sizes(params, layers)
    start, count = int(params["prb_start"]), int(params["prb_count"])
    mask = int(str(params["mask"]), 0)
    block_prbs = int(params["block"])
    est = int(params["est"])
    interp = params["time"] == "interp"
    data_symbols = [s for s in range(14) if mask >> s & 1]
    unaligned = bool(int(params["unaligned"]))

    layer_mod = [0] * 16
    layer_ue = [0] * 16
    layer = 0
    for u, size in enumerate(sizes):
        for _ in range(size):
            layer_mod[layer] = mods[u]
            layer_ue[layer] = u
            layer += 1

    stride = (start + count) * 12 * antennas * 4
    if unaligned:
        stride += int(rng.integers(1, 64))
    blocks = -(-count // block_prbs)
    desc = {
        "TAG": tag, "MODE": 1 if params["mode"] == "iterative" else 0,
        "ITERS": int(params["iters"]), "WHITEN": int(params["whiten"]),
        "BLOCK": BLOCK_CODE[block_prbs], "TIME_MODE": 1 if interp else 0, "EST_COUNT": est,
        "ANTENNAS": antennas, "LAYERS": layers, "PRB_START": start, "PRB_COUNT": count,
        "SYMBOL_MASK": mask, "SYMBOL_STRIDE": stride, "LAYER_MOD": layer_mod,
        "LAYER_UE": layer_ue, "SYMBOL_CFG": _symbol_cfg(rng, params, data_symbols, est),
        "LLR_BASE": [0] * 16, "NOISE": [0] * 64,
    }

    # Draw the noise profile and set the scale
    snr = 10 ** (float(params["snr"]) / 10)
    noise_unit = layers / snr
    profile = np.ones(antennas)
    if params["noise"] == "spread":
        profile = 10 ** (rng.uniform(0, 1.5, antennas))
    elif params["noise"] == "zero":
        profile = np.zeros(antennas)
    elif params["noise"] == "one_zero":
        profile[int(rng.integers(0, antennas))] = 0.0
    dead = -1
    if params["noise"] == "dead":
        dead = int(rng.integers(0, antennas))
        profile[dead] = 0.0
    gains = _layer_gains(params, sizes)
    signal_rms = math.sqrt(float(np.sum(gains ** 2)) + noise_unit * float(np.mean(profile)))
    scale = SAMPLE_RMS * 10 ** (float(params["level"]) / 20) / signal_rms
    if float(params["variance"]):
        scale = math.sqrt(float(params["variance"]) / noise_unit)

    # Draw channels per block and estimate
    kind = params["channel"]
    truth = []
    exact = {}
    for b in range(blocks):
        estimates = []
        if kind == "shift_range" and b % len(SHIFT_RANGE_BLOCKS) < len(SHIFT_RANGE_BLOCKS) - 1:
            exact[b] = shift_range_block(SHIFT_RANGE_BLOCKS[b % len(SHIFT_RANGE_BLOCKS)], antennas, layers)
        for _ in range(est):
            if b in exact:
                h = exact[b]
            elif kind in CHANNELS or kind == "shift_range":
                h = ch.rayleigh(rng, antennas, layers, CHANNELS.get(kind, 0.0))
            elif kind == "rankdef":
                h = ch.rayleigh(rng, antennas, layers)
                if layers > 1:
                    h[:, 1] = h[:, 0]
            elif kind == "deadlayer":
                h = ch.rayleigh(rng, antennas, layers)
                h[:, layers - 1] = 0
            elif kind == "zero":
                h = np.zeros((antennas, layers), dtype=complex)
            else:
                raise SystemExit(f"unknown channel '{kind}'")
            h = h * gains[None, :]
            if dead >= 0:
                h[dead, :] = 0
            estimates.append(h)
        truth.append(estimates)
    if int(params["fullscale"]):
        peak = max(max(np.max(np.abs(h.real)), np.max(np.abs(h.imag))) for b in truth for h in b)
        scale = 31000 / peak
    for b, h in exact.items():
        truth[b] = [h / scale] * est
    variances = noise_unit * profile * scale ** 2
    desc["NOISE"][:antennas] = [min((1 << 32) - 1, int(round(v * 256))) for v in variances]

    # Allocate regions
    channel_bytes = blocks * est * antennas * 64
    desc["CHANNEL_BASE"] = alloc.take(channel_bytes, unaligned)
    desc["SAMPLE_BASE"] = alloc.take(14 * stride, unaligned)
    desc["SINR_BASE"] = alloc.take(32 * blocks, unaligned)
    for u, size in enumerate(sizes):
        length = 12 * size * QM[mods[u]] * count * len(data_symbols)
        desc["LLR_BASE"][u] = alloc.take(length, unaligned)

    # Write channel records
    for b in range(blocks):
        for e in range(est):
            re, im = ch.quantize(truth[b][e], scale)
            rows = np.zeros((antennas, 16, 2), dtype="<i2")
            rows[:, :layers, 0] = re
            rows[:, :layers, 1] = im
            address = desc["CHANNEL_BASE"] + (b * est + e) * antennas * 64
            memory.write(address, rows.tobytes())

    # Write samples of the job's subcarriers in every data symbol
    for s in data_symbols:
        cfg = desc["SYMBOL_CFG"][s]
        for p in range(count):
            b = p // block_prbs
            if interp:
                weight = cfg / 32768
                h = truth[b][0] + weight * (truth[b][1] - truth[b][0])
            else:
                h = truth[b][min(cfg, est - 1)]
            symbols = np.zeros((layers, 12), dtype=complex)
            layer = 0
            for u, size in enumerate(sizes):
                for _ in range(size):
                    symbols[layer] = ch.modulate(ch.random_bits(rng, 12, mods[u]), mods[u])
                    layer += 1
            noise = ch.complex_noise(rng, (antennas, 12), 1.0) * np.sqrt(noise_unit * profile)[:, None]
            y = h @ symbols + noise
            if record is not None:
                record[(s, p)] = symbols
            re, im = ch.quantize(y, scale)
            words = np.zeros((12, antennas, 2), dtype="<i2")
            words[:, :, 0] = re.T
            words[:, :, 1] = im.T
            k0 = 12 * (start + p)
            memory.write(desc["SAMPLE_BASE"] + s * stride + k0 * antennas * 4, words.tobytes())

    if params["invalid"]:
        break_field(desc, params["invalid"])
    return desc


def break_field(desc, field):
    """Make one validation rule fail (and none before it)."""
    if field == "MODE":
        desc["MODE"] = 2
    elif field == "ITERS":
        desc["MODE"], desc["ITERS"] = 1, 0
    elif field == "BLOCK":
        desc["BLOCK"] = 3
    elif field == "TIME_MODE":
        desc["TIME_MODE"], desc["EST_COUNT"] = 1, 3
    elif field == "EST_COUNT":
        desc["TIME_MODE"], desc["EST_COUNT"] = 0, 5
    elif field == "ANTENNAS":
        desc["ANTENNAS"] = 12
    elif field == "LAYERS":
        desc["LAYERS"] = 0
    elif field == "PRB":
        desc["PRB_START"], desc["PRB_COUNT"] = 272, 2
    elif field == "SYMBOL_MASK":
        desc["SYMBOL_MASK"] = 0
    elif field == "SYMBOL_CFG":
        s = (desc["SYMBOL_MASK"] & -desc["SYMBOL_MASK"]).bit_length() - 1
        desc["SYMBOL_CFG"][s] = 32769 if desc["TIME_MODE"] else desc["EST_COUNT"]
    elif field == "LAYER_MOD":
        desc["LAYER_MOD"][desc["LAYERS"] - 1] = 5
    elif field == "LAYER_UE":
        desc["LAYER_UE"][0] = 1
    elif field == "STRIDE":
        desc["SYMBOL_STRIDE"] = (desc["PRB_START"] + desc["PRB_COUNT"]) * 12 * desc["ANTENNAS"] * 4 - 1
    else:
        raise SystemExit(f"unknown invalid field '{field}'")


def generate(case, folder, log=print):
    """Write one case folder; return the list of job results."""
    if is_contexts(case):
        for params in case["jobs"]:
            params["describe"] = describe(params)
        case.setdefault("faults", [])
        case.setdefault("aborts", [])
        return cx.generate(case, folder, build_job, Allocator, log)
    rng = np.random.default_rng([case["seed"], 0xCA5E])
    os.makedirs(folder, exist_ok=True)
    memory = Memory()
    alloc = Allocator(rng)
    jobs = case["jobs"]
    desc_log2 = max(1, math.ceil(math.log2(len(jobs) + 1)))
    cpl_log2 = desc_log2

    # Place rings of the sizes that the setup lines give, so that they overlap no buffer
    for line in case["setup"]:
        key, _, value = line.partition(" ")
        if key == "desc_log2":
            desc_log2 = max(desc_log2, int(value))
        elif key == "cpl_log2":
            cpl_log2 = int(value)
    desc_base = alloc.take(512 << desc_log2)
    cpl_base = alloc.take(64 << cpl_log2)

    descriptors = []
    for index, params in enumerate(jobs):
        tag = int(params["tag"]) if int(params["tag"]) >= 0 else 0x1000 + index
        log(f"draw {index}: {describe(params)}")
        desc = build_job(rng, params, alloc, memory, tag)
        raw = pack(desc)
        memory.write(desc_base + 512 * index, raw)
        descriptors.append(raw)

    final = memory.copy()
    regions = []
    estimate_lines = []
    results = []
    for index, raw in enumerate(descriptors):
        result = jb.run_job(memory, raw, index, case["unsupported"])
        results.append(result)
        for address, data in result.writes:
            final.write(address, data)
        final.write(cpl_base + 64 * index, result.record)
        regions += result.regions
        tag = int.from_bytes(raw[:4], "little")
        for prb, d, re, layer, i_value, q_value in result.estimates:
            estimate_lines.append(f"{tag} {prb} {d} {re} {layer} {i_value} {q_value}\n")
        log(f"job {index}: tag {tag:#x} status {result.status} detail {result.detail} "
            f"pivot items {result.pivot_items} llr bytes {result.llr_bytes}")
    regions.append(("cpl", cpl_base, 64 * len(descriptors)))

    touched = set()
    for _, address, length in regions:
        if length:
            touched.update(range(address & ~63, address + length, 64))
    memory.save_hex(os.path.join(folder, "memory.hex"), "initial memory, written by the case generator")
    final.save_hex(os.path.join(folder, "expect.hex"), "expected output regions, written by the case generator",
                   touched)
    with open(os.path.join(folder, "regions.txt"), "w") as handle:
        for kind, address, length in regions:
            if length:
                handle.write(f"{kind} {address:x} {length}\n")
    with open(os.path.join(folder, "setup.txt"), "w") as handle:
        handle.write(f"desc_base {desc_base:x}\ndesc_log2 {desc_log2}\n")
        handle.write(f"cpl_base {cpl_base:x}\ncpl_log2 {cpl_log2}\njobs {len(descriptors)}\n")
        for line in case["setup"]:
            handle.write(line + "\n")
    with open(os.path.join(folder, "estimates.txt"), "w") as handle:
        handle.writelines(estimate_lines)
    return results
