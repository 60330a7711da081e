"""Transaction model of one job: descriptor and memory in, writes out."""

import numpy as np

from . import numerics as nm
from .descriptor import completion_record, field_code, status_code, unpack

BLOCK_PRBS = {0: 1, 1: 2, 2: 4}
RE_PER_PRB = 12
SYMBOLS = 14
INTERP_ONE = 32768


def validate(desc, unsupported=()):
    """Code of the first failing validation rule, 0 when the descriptor is valid."""
    mode = desc["MODE"]
    if mode not in (0, 1):
        return field_code("MODE")
    if mode == 1 and not 1 <= desc["ITERS"] <= 4:
        return field_code("ITERS")
    if desc["BLOCK"] > 2:
        return field_code("BLOCK")
    if desc["TIME_MODE"] == 1 and desc["EST_COUNT"] != 2:
        return field_code("TIME_MODE")
    if not 1 <= desc["EST_COUNT"] <= 4:
        return field_code("EST_COUNT")
    antennas = desc["ANTENNAS"]
    if not (8 <= antennas <= 64 and antennas % 8 == 0):
        return field_code("ANTENNAS")
    layers = desc["LAYERS"]
    if not (1 <= layers <= 16 and layers <= antennas):
        return field_code("LAYERS")
    start, count = desc["PRB_START"], desc["PRB_COUNT"]
    if not (start <= 272 and 1 <= count <= 273 and start + count <= 273):
        return field_code("PRB")
    mask = desc["SYMBOL_MASK"]
    if mask == 0:
        return field_code("SYMBOL_MASK")
    for s in range(SYMBOLS):
        if mask >> s & 1:
            cfg = desc["SYMBOL_CFG"][s]
            if desc["TIME_MODE"] == 0 and cfg >= desc["EST_COUNT"]:
                return field_code("SYMBOL_CFG")
            if desc["TIME_MODE"] == 1 and cfg > INTERP_ONE:
                return field_code("SYMBOL_CFG")
    mods = desc["LAYER_MOD"][:layers]
    if any(not 1 <= m <= 4 for m in mods):
        return field_code("LAYER_MOD")
    ues = desc["LAYER_UE"][:layers]
    if ues[0] != 0:
        return field_code("LAYER_UE")
    for l in range(1, layers):
        if ues[l] not in (ues[l - 1], ues[l - 1] + 1):
            return field_code("LAYER_UE")
        if ues[l] == ues[l - 1] and mods[l] != mods[l - 1]:
            return field_code("LAYER_UE")
    if desc["SYMBOL_STRIDE"] < (start + count) * RE_PER_PRB * antennas * 4:
        return field_code("STRIDE")
    if feature_set(desc) & set(unsupported) or antennas > antenna_limit(unsupported):
        return field_code("UNSUPPORTED")
    return 0


def antenna_limit(unsupported):
    """Most antennas that a build takes: the least N of its antennas>N entries, else 64."""
    limits = [int(name.split(">", 1)[1]) for name in unsupported if name.startswith("antennas>")]
    return min(limits, default=64)


def feature_set(desc):
    """Names of the optional features that a valid descriptor uses."""
    features = set()
    if desc["MODE"] == 1:
        features.add("iterative")
    if desc["WHITEN"]:
        features.add("whiten")
    if desc["TIME_MODE"] == 1:
        features.add("interp")
    if desc["BLOCK"] != 0:
        features.add("block")
    if desc["ANTENNAS"] != 64:
        features.add("packing")
    return features


def ue_layout(desc):
    """List of (first layer, layer count, modulation) per UE."""
    layers = desc["LAYERS"]
    ues = desc["LAYER_UE"][:layers]
    layout = []
    for u in range(ues[-1] + 1):
        members = [l for l in range(layers) if ues[l] == u]
        layout.append((members[0], len(members), desc["LAYER_MOD"][members[0]]))
    return layout


def llr_regions(desc):
    """(address, length) of every UE's LLR stream."""
    data_symbols = bin(desc["SYMBOL_MASK"]).count("1")
    regions = []
    for u, (_, count, mod) in enumerate(ue_layout(desc)):
        chunk = RE_PER_PRB * count * nm.QM[mod]
        regions.append((desc["LLR_BASE"][u], chunk * desc["PRB_COUNT"] * data_symbols))
    return regions


def items_of(desc):
    """Items of a block as lists of (symbol, data-symbol index) with their H selector."""
    data_symbols = [s for s in range(SYMBOLS) if desc["SYMBOL_MASK"] >> s & 1]
    items = []
    for d, s in enumerate(data_symbols):
        cfg = desc["SYMBOL_CFG"][s]
        if desc["TIME_MODE"] == 1:
            items.append({"select": ("interp", cfg), "symbols": [(s, d)]})
        elif items and items[-1]["select"] == ("hold", cfg):
            items[-1]["symbols"].append((s, d))
        else:
            items.append({"select": ("hold", cfg), "symbols": [(s, d)]})
    return items


class JobResult:
    def __init__(self):
        self.status = 0
        self.detail = 0
        self.writes = []          # (address, bytes)
        self.estimates = []       # (prb, data symbol, re, layer, I, Q)
        self.pivot_items = 0
        self.llr_bytes = 0
        self.items = []           # per item: dict of stage outputs for unit tests
        self.record = b""
        self.regions = []         # (kind, address, length)


def _read_iq(memory, address, count):
    raw = np.frombuffer(memory.read(address, 4 * count), dtype="<i2").reshape(count, 2)
    return raw[:, 0].astype(np.int64), raw[:, 1].astype(np.int64)


def read_channel(memory, desc, block, estimate):
    """Channel record of one block and estimate as (re, im) [antenna][16]."""
    antennas = desc["ANTENNAS"]
    base = desc["CHANNEL_BASE"] + (block * desc["EST_COUNT"] + estimate) * antennas * 64
    re, im = _read_iq(memory, base, antennas * 16)
    return re.reshape(antennas, 16), im.reshape(antennas, 16)


def read_group(memory, desc, symbol, prb):
    """Samples of the 12 REs of one PRB in one symbol as (re, im) [antenna][re]."""
    antennas = desc["ANTENNAS"]
    k0 = RE_PER_PRB * (desc["PRB_START"] + prb)
    base = desc["SAMPLE_BASE"] + symbol * desc["SYMBOL_STRIDE"] + k0 * antennas * 4
    re, im = _read_iq(memory, base, RE_PER_PRB * antennas)
    return re.reshape(RE_PER_PRB, antennas).T, im.reshape(RE_PER_PRB, antennas).T


def condition_block(memory, desc, block, weights, noise_job):
    """Whitened, normalized estimates of one block, its exponent and sigma^2."""
    records = [read_channel(memory, desc, block, e) for e in range(desc["EST_COUNT"])]
    return nm.condition(records, weights, noise_job, desc["LAYERS"])


def item_channel(normalized, select):
    kind, value = select
    if kind == "hold":
        return normalized[value]
    return nm.interpolate(normalized[0], normalized[1], value)


def run_job(memory, raw, desc_index=0, unsupported=(), keep_items=False):
    """Model one job; memory is read only. Returns a JobResult."""
    desc = unpack(raw)
    result = JobResult()
    code = validate(desc, unsupported)
    if code:
        result.status = status_code("DESC_INVALID")
        result.detail = code
        result.record = completion_record(desc["TAG"], result.status, code, 0, desc_index)
        return result
    iterative = desc["MODE"] == 1

    antennas = desc["ANTENNAS"]
    layers = desc["LAYERS"]
    mods = desc["LAYER_MOD"][:layers]
    layout = ue_layout(desc)
    block_prbs = BLOCK_PRBS[desc["BLOCK"]]
    prb_count = desc["PRB_COUNT"]
    blocks = -(-prb_count // block_prbs)
    weights, noise_job = nm.whitening(desc["NOISE"], antennas, desc["WHITEN"])
    items = items_of(desc)
    n_data = sum(len(item["symbols"]) for item in items)

    for block in range(blocks):
        prbs = range(block * block_prbs, min(prb_count, (block + 1) * block_prbs))
        normalized, exponent, sigma2, zero = condition_block(memory, desc, block, weights, noise_job)
        symbol_sinr = [[] for _ in range(layers)]
        for item in items:
            h_re, h_im = item_channel(normalized, item["select"])
            g_re, g_im = nm.gram(h_re, h_im, layers)
            if iterative:
                solved = nm.iter_prepare(g_re, g_im, sigma2, layers, antennas, mods)
            else:
                solved = nm.solve(g_re, g_im, sigma2, layers, mods)
            assert solved.pivot or not zero

            # Flag a direct item whose estimate shift cannot reach Q3.12 as well
            filter_shift = estimate_shift = 0
            in_range = True
            if not iterative and not solved.pivot:
                filter_shift, estimate_shift, in_range = nm.pass_shifts(solved.exponent, exponent)
            flagged = solved.pivot or not in_range
            if flagged:
                result.pivot_items += 1
                filter_shift = nm.SHIFT_MAX
            if iterative:
                w_re = w_im = None
            elif flagged:
                w_re = np.zeros((layers, antennas), dtype=np.int64)
                w_im = np.zeros((layers, antennas), dtype=np.int64)
            else:
                w_re, w_im = nm.filter_w(solved.ainv_re, solved.ainv_im, h_re, h_im,
                                         layers, filter_shift)
            if keep_items:
                result.items.append({"block": block, "exponent": exponent, "sigma2": sigma2,
                                     "weights": weights, "h": (h_re, h_im), "gram": (g_re, g_im),
                                     "solve": solved, "filter_shift": filter_shift,
                                     "estimate_shift": estimate_shift, "flagged": flagged,
                                     "shift_in_range": in_range,
                                     "w": (w_re, w_im)})
            for l in range(layers):
                value = 0 if flagged else solved.sinr[l]
                symbol_sinr[l] += [value] * len(item["symbols"])
            for symbol, d in item["symbols"]:
                for prb in prbs:
                    y_re, y_im = read_group(memory, desc, symbol, prb)
                    y_re, y_im = nm.whiten_samples(y_re, y_im, weights)
                    if iterative:
                        mf_re, mf_im = nm.matched_filter(h_re, h_im, y_re, y_im, layers)
                        x_re, x_im = nm.iter_detect(solved, mf_re, mf_im, exponent, desc["ITERS"])
                    else:
                        x_re, x_im = nm.estimates(w_re, w_im, y_re, y_im, estimate_shift)
                    for re in range(RE_PER_PRB):
                        for l in range(layers):
                            result.estimates.append((prb, d, re, l, int(x_re[l, re]), int(x_im[l, re])))
                    llr = []
                    for l in range(layers):
                        if flagged:
                            llr.append(np.zeros((RE_PER_PRB, nm.QM[mods[l]]), dtype=np.int64))
                            continue
                        r_re, r_im = nm.unbiased(x_re[l], x_im[l], solved.unbias[l])
                        llr.append(nm.llrs(r_re, r_im, solved.llr_scale[l], mods[l]))
                    for u, (first, count, mod) in enumerate(layout):
                        chunk = np.stack(llr[first:first + count], axis=1)   # [re][layer][bit]
                        data = (chunk.reshape(-1) & 0xFF).astype(np.uint8).tobytes()
                        address = desc["LLR_BASE"][u] + (d * prb_count + prb) * len(data)
                        result.writes.append((address, data))
                        result.llr_bytes += len(data)
        report = np.zeros(16, dtype="<i2")
        for l in range(layers):
            report[l] = nm.sinr_report(symbol_sinr[l])
        result.writes.append((desc["SINR_BASE"] + 32 * block, report.tobytes()))

    assert n_data == bin(desc["SYMBOL_MASK"]).count("1")
    result.regions = [("llr", a, n) for a, n in llr_regions(desc)]
    result.regions.append(("sinr", desc["SINR_BASE"], 32 * blocks))
    result.status = status_code("OK")
    result.record = completion_record(desc["TAG"], result.status, 0, result.pivot_items,
                                      desc_index, 0, result.llr_bytes)
    return result
