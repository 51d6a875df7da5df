#!/usr/bin/env python3
# =============================================================================
# report.py : timing, area and macro summary of the synthesis reports
# =============================================================================
"""Reads the reports that make synth leaves in each build folder.

summary.rpt  worst_slack, total_negative_slack, clock_period (ps)
ends.rpt     one line per endpoint, worst first: "Endpoint E, slack S, from B"
cells.rpt    cell count and area per module
Fails on negative slack, on a missing report or section, and on any line it
cannot parse.
"""

import pathlib
import re
import sys

UNITS = {
    "bft_core_port": "core port",
    "bft_cru": "conflict resolution",
    "bft_abort_commit": "abort and commit",
    "bft_backoff": "backoff",
    "bft_store_buffer": "store buffer",
    "bft_l1_pipe": "L1 pipeline",
    "bft_l1_mshr": "L1 MSHRs",
    "bft_l2_pipe": "L2 pipeline",
    "bft_l2_mshr": "L2 MSHRs",
    "bft_snoop": "snoop handler",
    "bft_apb_regs": "APB registers",
    "bft_top": "top glue",
}
MACRO = re.compile(r"^fake(ram|regfile)\w*$")
NUMBER = r"-?\d+(?:\.\d+)?(?:e[-+]?\d+)?"


class ReportError(Exception):
    pass


def report_lines(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{path}: missing report")
    lines = [line for line in path.read_text().splitlines() if not line.startswith("#")]
    if not any(line.strip() for line in lines):
        raise ReportError(f"{path}: empty report")
    return path, lines


def read_summary(folder):
    path, lines = report_lines(folder, "summary.rpt")
    values = {}
    for number, line in enumerate(lines, 1):
        match = re.fullmatch(rf"(\w+) ({NUMBER})", line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse: {line}")
        values[match.group(1)] = float(match.group(2))
    for key in ("worst_slack", "total_negative_slack", "clock_period"):
        if key not in values:
            raise ReportError(f"{path}: no {key}")
    return values


def read_ends(folder):
    path, lines = report_lines(folder, "ends.rpt")
    ends = []
    for number, line in enumerate(lines, 1):
        if not line.strip():
            continue
        match = re.fullmatch(rf"Endpoint (\S+), slack ({NUMBER}), from (\S+)", line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse: {line}")
        ends.append((float(match.group(2)), match.group(3), match.group(1)))
    return ends


def read_cells(folder):
    path, lines = report_lines(folder, "cells.rpt")
    modules = {}
    module = None
    section = None
    for number, line in enumerate(lines, 1):
        text = line.strip()
        if not text:
            continue
        header = re.fullmatch(r"=== (.+) ===", text)
        if header:
            section = header.group(1)
            module = None if section == "design hierarchy" else section
            if module is not None:
                modules[module] = {"cells": None, "area": None, "macros": 0}
            continue
        if section is None:
            raise ReportError(f"{path}:{number}: line before any module: {line}")
        count = re.fullmatch(rf"(\d+)\s+(-|{NUMBER})\s+(.+)", text)
        total = re.fullmatch(rf"Chip area for (?:top )?module '\\?(\S+)': ({NUMBER})", text)
        share = re.fullmatch(rf"of which used for sequential elements: ({NUMBER}) \(({NUMBER})%\)", text)
        if count:
            what = count.group(3)
            if module is None:
                continue
            if what == "cells":
                modules[module]["cells"] = int(count.group(1))
            elif MACRO.match(what):
                modules[module]["macros"] += int(count.group(1))
            elif not re.fullmatch(r"[-\w$\\ ]+", what):
                raise ReportError(f"{path}:{number}: cannot parse: {line}")
        elif total:
            if module is not None:
                modules[module]["area"] = float(total.group(2))
        elif not share:
            raise ReportError(f"{path}:{number}: cannot parse: {line}")
    for unit in UNITS:
        if unit not in modules or None in (modules[unit]["cells"], modules[unit]["area"]):
            raise ReportError(f"{path}: no cell count or area for {unit}")
    return modules


def bare_register(name):
    """Endpoint register without its bit index and cell tag."""
    name = re.sub(r"\$\w+/\w+$", "", name)
    return re.sub(r"\[\d+\]", "[*]", name)


def summarize(folder):
    summary = read_summary(folder)
    ends = read_ends(folder)
    modules = read_cells(folder)
    slack = summary["worst_slack"]
    if ends and abs(ends[0][0] - slack) > 0.5:
        raise ReportError(f"{folder}: worst endpoint {ends[0][0]} disagrees with worst slack {slack}")

    print(f"== {folder.name}: clock {summary['clock_period']:.0f} ps")
    print(f"worst setup slack      {slack:9.1f} ps")
    print(f"total negative slack   {summary['total_negative_slack']:9.1f} ps")
    print(f"failing endpoints      {sum(1 for end in ends if end[0] < 0):9d}")

    print("ten worst paths (one per endpoint register)")
    seen = set()
    for end_slack, start, end in ends:
        key = bare_register(end)
        if key in seen:
            continue
        seen.add(key)
        print(f"  {end_slack:8.1f}  {start}  ->  {end}")
        if len(seen) == 10:
            break

    print("unit                    cells      area um2   macros")
    total_area = total_macros = 0
    for unit, label in UNITS.items():
        row = modules[unit]
        total_area += row["area"]
        total_macros += row["macros"]
        print(f"  {label:20s} {row['cells']:8d} {row['area']:13.1f} {row['macros']:8d}")
    print(f"  {'total':20s} {'':8s} {total_area:13.1f} {total_macros:8d}")
    return slack


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: report.py BUILD_FOLDER...")
    failed = False
    for name in sys.argv[1:]:
        folder = pathlib.Path(name)
        try:
            slack = summarize(folder)
        except ReportError as error:
            print(f"FAIL {error}")
            failed = True
            continue
        if slack < 0:
            print(f"FAIL {folder.name}: negative setup slack {slack:.1f} ps")
            failed = True
        print()
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
