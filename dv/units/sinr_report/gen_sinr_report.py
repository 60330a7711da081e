#!/usr/bin/env python3
"""Write SINR report stimulus and the model's expected records for one seed.

stimulus.txt holds one command per line, applied in order by the testbench:

  job <index> <slot> <block> <layers> <mask>      load a descriptor
  grp <gap> <slot> <prb> <symbol> <first> <drop> <end> <pivot>
  item <gap> <sinr 0> ... <sinr 15>               UQ20.12, hexadecimal
  flush <index>                                   abort the job mid-stream

A gap is the number of idle cycles before the command, and a gap of zero
on an item fires it in the same cycle as the group before it.
expected.txt holds one record per line (job index, slot, block index and
the 16 report values in hexadecimal), then the number of jobs that end.
An aborted job has no job-end marker, and its records that have not left
when the flush comes are never sent. An item whose groups carry the pivot
flag counts as zero SINR, whatever its item values are.
"""

import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
from vmd_model import numerics as nm  # noqa: E402

MAX_LAYERS = 16
SYMBOLS = 14
SLOTS = 3
FULL = (1 << 32) - 1


def draw_sinr(rng, style):
    """Draw one UQ20.12 SINR across the whole range."""
    pick = rng.random()
    if style == "max":
        return FULL if pick < 0.8 else rng.randrange(FULL - 4096, FULL + 1)
    if style == "low":
        return rng.randrange(0, 16)
    if pick < 0.06:
        return 0
    if pick < 0.12:
        return FULL
    if pick < 0.18:
        return rng.randrange(1, 64)
    return min(FULL, int(2 ** rng.uniform(0, 32)))


def draw_job(rng, args):
    """Draw the fields of one job."""
    layers = rng.choice([1, 2, 8, 9, 16, rng.randint(1, 16)])
    block = rng.randrange(3)
    size = 1 << block
    prb_count = rng.randint(1, args.max_prbs)
    if rng.random() < 0.3:
        prb_count = size * rng.randint(1, 4) + rng.randint(0, size - 1)
    shape = rng.random()
    if shape < 0.15:
        mask = 1 << rng.randrange(SYMBOLS)
    elif shape < 0.3:
        mask = (1 << SYMBOLS) - 1
    else:
        mask = rng.randrange(1, 1 << SYMBOLS)
    interp = rng.random() < 0.3
    return dict(layers=layers, block=block, size=size, prb_count=prb_count, mask=mask,
                interp=interp)


def split_intervals(rng, count, interp):
    """Split the data symbols into consecutive hold intervals."""
    if interp:
        return [[d] for d in range(count)]
    runs, start = [], 0
    while start < count:
        length = rng.randint(1, count - start)
        runs.append(list(range(start, start + length)))
        start += length
    return runs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=40)
    parser.add_argument("--max-prbs", type=int, default=24)
    parser.add_argument("--abort", type=float, default=0.08)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    # Draw pivot flags apart, so the rest of the stimulus does not depend on them
    pivot_rng = random.Random(args.seed + 1000)
    os.makedirs(args.out, exist_ok=True)

    groups = []
    items = []
    job_lines = []
    first_item_of_job = []
    drain = []
    aborted = set()
    records = []
    for index in range(args.jobs):
        job = draw_job(rng, args)
        slot = index % SLOTS
        layers, size = job["layers"], job["size"]
        count = bin(job["mask"]).count("1")
        blocks = -(-job["prb_count"] // size)
        fail_at = None
        if rng.random() < 0.15:
            fail_at = rng.randrange(blocks * count * size + 1)
        style = rng.choice(["wide"] * 6 + ["max", "low"])
        job_lines.append((len(groups), f"job {index} {slot} {job['block']} {layers} {job['mask']:x}"))
        first_item_of_job.append(len(items))
        fast = 12 * -(-layers // 8)
        drain_start = len(items)
        group_start = len(groups)
        position = 0
        for block in range(blocks):
            prbs = min(size, job["prb_count"] - block * size)
            per_symbol = [None] * count
            dropped = False
            for run in split_intervals(rng, count, job["interp"]):
                pivot = 0
                if rng.random() < 0.08:
                    sinr = [0] * MAX_LAYERS
                else:
                    sinr = [draw_sinr(rng, style) for _ in range(layers)]
                    sinr += [rng.randrange(1 << 32) for _ in range(MAX_LAYERS - layers)]
                    pivot = int(pivot_rng.random() < 0.06)
                items.append((len(items), len(job_lines) - 1, sinr))
                for symbol in run:
                    per_symbol[symbol] = [0] * MAX_LAYERS if pivot else sinr
                    for prb in range(prbs):
                        drop = fail_at is not None and position >= fail_at
                        dropped |= drop
                        gap = rng.randint(0, 2) if drop else fast + rng.randint(0, 6)
                        if rng.random() < 0.02:
                            gap += rng.randint(30, 200)
                        first = int(symbol == run[0] and prb == 0)
                        groups.append([gap, slot, block * size + prb, symbol, first, int(drop), 0,
                                       len(items) - 1, pivot])
                        position += 1
            if dropped:
                continue
            values = []
            for layer in range(MAX_LAYERS):
                if layer < layers:
                    report = nm.sinr_report([per_symbol[d][layer] for d in range(count)])
                    values.append(report & 0xFFFF)
                else:
                    values.append(0)
            records.append(f"{index} {slot} {block} " + " ".join(f"{v:04x}" for v in values))
        if index > 0 and rng.random() < args.abort:
            aborted.add(index)
            cut = group_start + rng.randint(1, len(groups) - group_start)
            starts = [position + 1 for position in range(group_start + 1, len(groups))
                      if groups[position][4] and groups[position][3] == 0]
            # Often flush just after a block closes, while its record is converted
            if starts and rng.random() < 0.5:
                cut = rng.choice(starts)
            del groups[cut:]
            del items[groups[-1][7] + 1:]
            groups.append([rng.randint(0, 24), slot, index, 0, 0, 0, 2, None, 0])
        else:
            groups.append([rng.randint(1, 8), slot, 0, 0, 0, int(fail_at is not None), 1, None, 0])
        drain += [fast] * (len(items) - drain_start)
    first_item_of_job.append(len(items))

    # Deliver each item once per group, from one group before its first group to three after
    first_group = {}
    for position, group in enumerate(groups):
        if group[4]:
            first_group[group[7]] = position
    job_start = [position for position, _ in job_lines] + [len(groups)]
    after_group = {}
    previous = -2
    for number, job, _ in items:
        due = max(previous + 1, first_group[number] + rng.randint(-1, 3))
        due = min(due, job_start[min(job + 2, len(job_start) - 1)] - 1)
        # Items of an aborted job arrive before the flush, later ones after it
        for later in (job, job + 1):
            if later in aborted:
                due = min(due, job_start[later + 1] - 2)
        if job - 1 in aborted:
            due = max(due, job_start[job])
        previous = due
        after_group.setdefault(due, []).append(number)

    def item_line(gap, number):
        return f"item {gap} " + " ".join(f"{v:x}" for v in items[number][2])

    lines = []
    job_at = dict(job_lines)
    for number in after_group.pop(-1, []):
        lines.append(item_line(1, number))
    for position, group in enumerate(groups):
        if position in job_at:
            lines.append(job_at[position])
        if group[6] == 2:
            lines.append(f"flush {group[2]} {group[0]}")
        else:
            lines.append("grp " + " ".join(str(v) for v in group[:7] + group[8:]))
        for offset, number in enumerate(after_group.pop(position, [])):
            gap = rng.randint(0, 2) if offset == 0 else 1
            # A kept item behind dropped groups still waits for its group to drain
            if group[5] and not groups[first_group[number]][5]:
                gap = max(gap, drain[number])
            lines.append(item_line(gap, number))
    for position in sorted(after_group):
        for number in after_group[position]:
            lines.append(item_line(2, number))

    with open(os.path.join(args.out, "stimulus.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(args.out, "expected.txt"), "w") as handle:
        handle.write("\n".join(records + [f"jobs {args.jobs - len(aborted)}"]) + "\n")
    pivots = len({group[7] for group in groups if group[8]})
    print(f"seed {args.seed}: {args.jobs} jobs ({len(aborted)} aborted), {len(groups)} group "
          f"commands, {len(items)} items ({pivots} pivot-flagged), {len(records)} records")
    return 0


if __name__ == "__main__":
    sys.exit(main())
