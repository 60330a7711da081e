#!/usr/bin/env python3
"""Tabulate the post-synthesis results of every unit of `make synth`."""

import re
import sys
from pathlib import Path

CLOCK_PERIOD_PS = 2034


def read_unit(work, unit, design, variant):
    """Return the row of one unit, or the reason it has none."""
    reports = work / "reports" / "asap7" / design / variant
    timing = reports / "synth_timing.rpt"
    stat = reports / "synth_stat.txt"
    if not timing.exists() or not stat.exists():
        return None, f"no timing or cell report in {reports.name}"

    text = timing.read_text()
    head = re.search(r"cells (\d+) flops (\d+) macros (\d+) latches (\d+)", text)
    setup = re.search(r"setup WC worst (-?[\d.]+) ps total (-?[\d.]+) ps", text)
    hold = re.search(r"hold  BC worst (-?[\d.]+) ps", text)
    io = re.search(r"input to output paths (\d+)", text)
    stat_text = stat.read_text()
    area = (re.search(r"Chip area for top module '[^']*': ([\d.]+)", stat_text) or
            re.search(r"Chip area for module '[^']*': ([\d.]+)", stat_text))
    if not (head and setup and hold and io and area):
        return None, "a report section is missing"

    io_paths = re.findall(r"io path (\S+) -> (\S+) (slack -?[\d.]+ ps levels \d+|unconstrained)",
                          text)
    crossing = re.findall(r"crossing (?:path (\S+) -> (\S+) slack (-?[\d.]+) ps levels (\d+)|"
                          r"port (\S+) (missing|unconstrained))", text)
    return {
        "cells": int(head.group(1)),
        "flops": int(head.group(2)),
        "macros": int(head.group(3)),
        "latches": int(head.group(4)),
        "area": float(area.group(1)),
        "setup": float(setup.group(1)),
        "tns": float(setup.group(2)),
        "hold": float(hold.group(1)),
        "io": io_paths,
        "crossing": crossing,
    }, None


def main():
    work = Path(sys.argv[1])
    status = {}
    status_file = work / "units.txt"
    if status_file.exists():
        for line in status_file.read_text().splitlines():
            name, code = line.split()
            status[name] = int(code)

    rows = []
    paths = []
    failures = []
    for spec in sys.argv[2:]:
        unit, design, variant = spec.split(":")
        print(f"Reading {unit}")
        row, reason = read_unit(work, unit, design, variant)
        if row is None:
            log = work / f"{unit}.log"
            stopped = re.search(r"FAIL: synthesis of \S+ exited with (\d+)",
                                log.read_text(errors="replace") if log.exists() else "")
            if stopped and stopped.group(1) == "124":
                reason = "stopped at the time limit"
            elif stopped:
                reason = f"synthesis exited with {stopped.group(1)}"
            failures.append(f"{unit}: did not finish ({reason})")
            rows.append(f"| {unit} | did not finish ({reason}) | | | | | | |")
            continue
        if row["setup"] < 0:
            failures.append(f"{unit}: setup slack {row['setup']:.1f} ps at WC")
        if row["latches"]:
            failures.append(f"{unit}: {row['latches']} latches")
        if row["io"]:
            failures.append(f"{unit}: {len(row['io'])} input to output paths")
        for start, end, result in row["io"]:
            paths.append(f"| {unit} | {start} | {end} | {result} |")
        for start, end, slack, levels, port, problem in row["crossing"]:
            if port:
                failures.append(f"{unit}: crossing port {port} {problem}")
                paths.append(f"| {unit} | {port} | | {problem} |")
            else:
                paths.append(f"| {unit} | {start} | {end} | slack {slack} ps levels {levels} |")
        rows.append(
            f"| {unit} | {row['setup']:.1f} | {row['tns']:.1f} | {row['cells']:,} | "
            f"{row['flops']:,} | {row['macros']} | {row['area']:,.1f} | {len(row['io'])} |"
        )

    table = [
        f"Setup slack at WC against {CLOCK_PERIOD_PS} ps after synthesis (make synth)",
        "",
        "| Unit | Worst slack ps | Total negative ps | Cells | Flops | Macros | Area um2 "
        "| In-out paths |",
        "|---|---|---|---|---|---|---|---|",
    ] + rows + [
        "",
        "Input-to-output and unit-crossing paths",
        "",
        "| Unit | From | To | Result |",
        "|---|---|---|---|",
    ] + paths
    (work / "summary.md").write_text("\n".join(table) + "\n")
    print("\n".join(table))

    for unit, code in status.items():
        if code and not any(failure.startswith(unit + ":") for failure in failures):
            failures.append(f"{unit}: flow exited with {code}")
    for failure in failures:
        print(f"FAIL: {failure}")
    if failures:
        sys.exit(1)
    print(f"PASS: {len(rows)} units synthesized with no negative setup slack")


if __name__ == "__main__":
    main()
