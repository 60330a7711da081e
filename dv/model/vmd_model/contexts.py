"""Cases of several component-carrier contexts.

Every job is modelled alone with run_job, because slicing and interleaving
change only the timing and the CYCLES field. This module adds the rings of
every context, the slices of every job, and the addresses and expected
records of injected faults, and writes them to ctx_setup.txt for the
testbench.
"""

import math
import os

import numpy as np

from . import job as jb
from .descriptor import pack, status_code
from .memory import Memory

CONTEXT_DEFAULTS = {"slice": 0, "weight": 1, "desc_log2": 0, "cpl_log2": 0, "ring_start": 0,
                    "doorbell": 0, "hold": 0, "late_slice": -1, "step": 0}
STREAM = {"desc": 0, "chan": 1, "data": 2, "llr": 3, "sinr": 3}
BLOCK_PRBS = {0: 1, 1: 2, 2: 4}


def slices(prb_count, block_prbs, slice_prbs):
    """(first PRB, PRB count) of every slice of a job."""
    if slice_prbs == 0:
        return [(0, prb_count)]
    length = block_prbs * -(-slice_prbs // block_prbs)
    return [(first, min(length, prb_count - first)) for first in range(0, prb_count, length)]


def slice_ranges(desc, first, count):
    """(address, length) of the LLR chunks and SINR records that one slice writes."""
    block_prbs = BLOCK_PRBS[desc["BLOCK"]]
    data_symbols = bin(desc["SYMBOL_MASK"]).count("1")
    ranges = []
    for u, (_, layers, mod) in enumerate(jb.ue_layout(desc)):
        chunk = jb.RE_PER_PRB * layers * jb.nm.QM[mod]
        for d in range(data_symbols):
            ranges.append((desc["LLR_BASE"][u] + (d * desc["PRB_COUNT"] + first) * chunk,
                           count * chunk))
    first_block = first // block_prbs
    blocks = -(-(first + count) // block_prbs) - first_block
    ranges.append((desc["SINR_BASE"] + 32 * first_block, 32 * blocks))
    return ranges


def slice_of(spans, prb):
    for index, (first, count) in enumerate(spans):
        if first <= prb < first + count:
            return index
    raise SystemExit(f"PRB {prb} lies in no slice")


def fault_address(desc, kind, spans, prb, ue, symbol):
    """Address of a beat that only the slice holding job PRB prb reads or writes."""
    antennas = desc["ANTENNAS"]
    block_prbs = BLOCK_PRBS[desc["BLOCK"]]
    data_symbols = [s for s in range(14) if desc["SYMBOL_MASK"] >> s & 1]
    d = min(symbol, len(data_symbols) - 1)
    if kind == "data":
        prb_bytes = jb.RE_PER_PRB * antennas * 4
        start = (desc["SAMPLE_BASE"] + data_symbols[d] * desc["SYMBOL_STRIDE"]
                 + jb.RE_PER_PRB * (desc["PRB_START"] + prb) * antennas * 4)
        return (start + prb_bytes // 2) & ~63
    if kind == "chan":
        block = prb // block_prbs
        start = desc["CHANNEL_BASE"] + block * desc["EST_COUNT"] * antennas * 64
        return (start + antennas * 32) & ~63

    # Take a write beat from the middle of the slice's bytes of one stream
    first, count = spans[slice_of(spans, prb)]
    ranges = slice_ranges(desc, first, count)
    if kind == "llr":
        start, length = ranges[ue * len(data_symbols) + d]
        chunk = length // count
        beat = (start + (prb - first) * chunk + chunk // 2) & ~63
    elif kind == "sinr":
        start, length = ranges[-1]
        beat = (start + length // 2) & ~63
    else:
        raise SystemExit(f"unknown fault kind '{kind}'")
    if beat < start or beat + 64 > start + length:
        return -1
    return beat + 8


# Outcome codes beyond the statuses: ABORTED with no byte written, ABORTED with no
# byte written if the descriptor was read and no record otherwise, and the job's own
# status if it had issued every write burst before the abort and ABORTED otherwise
OUTCOME_NO_BYTES = 5
OUTCOME_IF_READ = 6
OUTCOME_IF_CLOSED = 7
OUTCOME_NONE = 8


def abort_outcomes(abort, entries, results, contexts, desc_faults=()):
    """Outcome lines of the jobs of an aborted context whose fetch the abort meets.

    The abort is written while job j of context A at SLICE_PRBS 0 is being fetched,
    with three jobs in flight: job j - 2 has been closed and waits for its write
    responses, job j - 1 computes and job j is fetched. Job j - 2 and the jobs
    before it complete with their own status, job j - 1 with ABORTED, and job j
    with ABORTED and no bytes once its descriptor has been read. Jobs after j
    are not fetched. With the "fetch" event the descriptor read has been issued
    before the abort, so DESC_CONS counts j + 1 jobs. The "outstanding" event
    comes while job j - 1 reads its samples, so job j - 2 may still be writing
    and completes with its own status only if it had issued every write burst,
    and job j's read may not have been issued when the drain starts. The flush
    then cuts the fetch off: job j is counted and completed only if its read
    was issued. A descriptor that fails validation completes with DESC_INVALID.

    When job j's descriptor read returns an error, the case posts job j after
    every earlier job has completed, so no slice of A computes. The jobs before
    j complete with their own status, and job j is not counted and gets no
    record, because the abort and the halt both end the context.
    """
    c = abort["ctx"]
    if abort["event"] == "fetch" and abort["value"] != c:
        return []
    if abort["event"] not in ("fetch", "outstanding") or contexts[c]["slice"] != 0:
        return []
    invalid = status_code("DESC_INVALID")
    aborted = status_code("ABORTED")
    j = abort["job"]
    lines = []
    if (c, j) in desc_faults:
        for g, (context, index, _, _, _) in enumerate(entries):
            if context == c and index <= j:
                lines.append(f"outcome {g} {results[g].status if index < j else OUTCOME_NONE}")
        lines.append(f"abort_cons {c} {j}")
        return lines
    for g, (context, index, _, _, _) in enumerate(entries):
        if context != c or index > j:
            continue
        status = results[g].status
        if index == j and status != invalid:
            status = OUTCOME_NO_BYTES if abort["event"] == "fetch" else OUTCOME_IF_READ
        elif index == j - 1 and status != invalid:
            status = aborted
        elif index == j - 2 and status != invalid and abort["event"] == "outstanding":
            status = OUTCOME_IF_CLOSED
        lines.append(f"outcome {g} {status}")
    lines.append(f"abort_cons {c} {j + 1}")
    return lines


def parse_fields(text, defaults):
    fields = dict(defaults)
    for token in text.split():
        name, _, value = token.partition("=")
        if name not in defaults:
            raise SystemExit(f"unknown key '{name}' in '{text}'")
        fields[name] = int(value, 0) if isinstance(defaults[name], int) else value
    return fields


def generate(case, folder, build_job, allocator, log=print):
    """Write the case folder of a multi-context case; return the job results."""
    rng = np.random.default_rng([case["seed"], 0xC0DE])
    os.makedirs(folder, exist_ok=True)
    memory = Memory()
    alloc = allocator(rng)
    contexts = case["contexts"]
    jobs = case["jobs"]
    for params in jobs:
        if int(params["ctx"]) not in contexts:
            contexts[int(params["ctx"])] = dict(CONTEXT_DEFAULTS)

    # Place every context's rings
    rings = {}
    for c in sorted(contexts):
        setup = contexts[c]
        count = sum(1 for p in jobs if int(p["ctx"]) == c)
        desc_log2 = setup["desc_log2"] or max(1, math.ceil(math.log2(count + 1)))
        if (1 << desc_log2) <= count:
            raise SystemExit(f"context {c}: {count} jobs do not fit a ring of {1 << desc_log2}")
        cpl_log2 = setup["cpl_log2"] or desc_log2
        rings[c] = {"desc_log2": desc_log2, "cpl_log2": cpl_log2,
                    "desc_base": alloc.take(512 << desc_log2),
                    "cpl_base": alloc.take(64 << cpl_log2), "count": 0}

    # Draw every job and put its descriptor in its context's ring
    entries = []
    for g, params in enumerate(jobs):
        c = int(params["ctx"])
        ring = rings[c]
        index = ring["count"]
        ring["count"] += 1
        entry = (contexts[c]["ring_start"] + index) & ((1 << ring["desc_log2"]) - 1)
        tag = int(params["tag"]) if int(params["tag"]) >= 0 else 0x1000 * (c + 1) + index
        log(f"draw {g}: context {c} job {index}: {params['describe']}")
        desc = build_job(rng, params, alloc, memory, tag)
        raw = pack(desc)
        memory.write(ring["desc_base"] + 512 * entry, raw)
        entries.append((c, index, entry, desc, raw))

    # Model every job alone
    final = memory.copy()
    results = []
    lines = []
    regions = []
    for c in sorted(contexts):
        ring = rings[c]
        setup = contexts[c]
        lines.append(f"context {c} desc_base {ring['desc_base']:x} desc_log2 {ring['desc_log2']} "
                     f"cpl_base {ring['cpl_base']:x} cpl_log2 {ring['cpl_log2']} "
                     f"ring_start {setup['ring_start']} jobs {ring['count']} "
                     f"slice {setup['slice']} weight {setup['weight']} "
                     f"doorbell {setup['doorbell']} hold {setup['hold']} "
                     f"late_slice {setup['late_slice']} step {setup['step']}")
        regions.append(("cpl", ring["cpl_base"], 64 << ring["cpl_log2"], -1))
    faults = {}
    for fault in case["faults"]:
        faults.setdefault((fault["ctx"], fault["job"]), []).append(fault)
    for g, (c, index, entry, desc, raw) in enumerate(entries):
        params = jobs[g]
        cpl_entry = (contexts[c]["ring_start"] + index) & ((1 << rings[c]["cpl_log2"]) - 1)
        result = jb.run_job(memory, raw, entry, case["unsupported"])
        results.append(result)
        for address, data in result.writes:
            final.write(address, data)
        final.write(rings[c]["cpl_base"] + 64 * cpl_entry, result.record)
        slice_prbs = (contexts[c]["late_slice"] if int(params["phase"]) and contexts[c]["late_slice"] >= 0
                      else contexts[c]["slice"])
        spans = slices(desc["PRB_COUNT"], BLOCK_PRBS.get(desc["BLOCK"], 1), slice_prbs)
        if result.status == status_code("DESC_INVALID"):
            spans = []
        lines.append(f"job {g} ctx {c} index {index} entry {entry} cpl_entry {cpl_entry} "
                     f"tag {desc['TAG']:x} status {result.status} detail {result.detail} "
                     f"phase {params['phase']} slot {params['slot']} slices {len(spans)}")
        lines.append(f"record {g} {int.from_bytes(result.record, 'little'):0128x}")
        for k, (first, count) in enumerate(spans):
            lines.append(f"slice {g} {k} {first} {count}")
            for address, length in slice_ranges(desc, first, count):
                lines.append(f"range {g} {k} {address:x} {length}")
        if spans:
            lines.append(f"input {g} {desc['SAMPLE_BASE']:x} {14 * desc['SYMBOL_STRIDE']} "
                         f"{desc['CHANNEL_BASE']:x} "
                         f"{-(-desc['PRB_COUNT'] // BLOCK_PRBS[desc['BLOCK']]) * desc['EST_COUNT'] * desc['ANTENNAS'] * 64}")
        for kind, address, length in result.regions:
            if length:
                regions.append((kind, address, length, g))
        log(f"job {g}: context {c} entry {entry} tag {desc['TAG']:#x} status {result.status} "
            f"detail {result.detail} slices {len(spans)} llr bytes {result.llr_bytes}")

        # Place the faults of this job and name the slice that takes them
        for fault in faults.pop((c, index), []):
            kind = fault["kind"]
            if kind == "desc":
                address = rings[c]["desc_base"] + 512 * entry + fault["offset"]
                lines.append(f"fault {g} desc {address:x} {fault['resp']} -1")
            elif kind == "cpl":
                address = rings[c]["cpl_base"] + 64 * cpl_entry
                lines.append(f"fault {g} cpl {address:x} {fault['resp']} -1")
            else:
                if not spans:
                    raise SystemExit(f"fault on job {index} of context {c}, which reads nothing")
                address = fault_address(desc, kind, spans, fault["prb"], fault["ue"], fault["symbol"])
                if address < 0 and case.get("drop_faults"):
                    log(f"fault on job {index} of context {c} dropped: no write beat of its slice")
                    continue
                if address < 0:
                    raise SystemExit(f"no write beat of job {index} of context {c} lies inside "
                                     f"the slice of PRB {fault['prb']} alone")
                lines.append(f"fault {g} {kind} {address:x} {fault['resp']} "
                             f"{slice_of(spans, fault['prb'])}")
    if faults:
        raise SystemExit(f"faults on jobs that do not exist: {sorted(faults)}")
    for abort in case["aborts"]:
        owner = -1
        if abort["event"] in ("write_back", "fetch"):
            owner = [g for g, entry in enumerate(entries)
                     if entry[:2] == (abort["value"], abort["job"])][0]
        if abort["event"] == "outstanding":
            owner = [g for g, entry in enumerate(entries)
                     if entry[:2] == (abort["ctx"], abort["job"])][0]
        lines.append(f"abort {abort['ctx']} {abort['event']} {abort['value']} {owner} "
                     f"{abort['slice']} {abort.get('delay', 0)} {abort.get('after', 0)}")
        desc_faults = {(f["ctx"], f["job"]) for f in case["faults"] if f["kind"] == "desc"}
        lines += abort_outcomes(abort, entries, results, contexts, desc_faults)
    lines += case["setup"]

    touched = set()
    for _, address, length, _ in regions:
        touched.update(range(address & ~63, address + length, 64))
    memory.save_hex(os.path.join(folder, "memory.hex"), "initial memory, written by the case generator")
    final.save_hex(os.path.join(folder, "expect.hex"), "expected output regions, written by the case generator",
                   touched)
    with open(os.path.join(folder, "ctx_setup.txt"), "w") as handle:
        handle.write("# Contexts, jobs, slices and faults, written by the case generator\n")
        for kind, address, length, owner in regions:
            handle.write(f"region {kind} {address:x} {length} {owner}\n")
        handle.writelines(line + "\n" for line in lines)
    return results
