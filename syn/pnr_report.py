#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : area, slack, routing and design rules of the layout
# =============================================================================

import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
NUMBER = r"-?\d+(?:\.\d+)?(?:e[-+]?\d+)?"
WORST_PATHS = 5
WORST_PINS = 5
UNITS = {"time": "ps", "capacitance": "fF"}
RULES = {"max slew": "max_slew", "max capacitance": "max_capacitance", "max fanout": "max_fanout"}
LIMIT_ROW = rf"(.+?)\s+({NUMBER})\s+({NUMBER})\s+({NUMBER}) \((MET|VIOLATED)\)"


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing report")
    return path.read_text()


# -----------------------------------------------------------------------------
# Area and utilization from the final metrics
# -----------------------------------------------------------------------------

def read_area(logs):
    path = logs / "6_report.json"
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: cannot parse: {error}") from error
    values = {}
    for key in ("finish__design__instance__area",
                "finish__design__instance__utilization",
                "finish__design__core__area"):
        if not isinstance(metrics.get(key), (int, float)):
            raise ReportError(f"{path}: no {key}")
        values[key.split("__", 1)[1]] = float(metrics[key])
    return values


# -----------------------------------------------------------------------------
# Slack per corner, worst paths and unrouted nets
# -----------------------------------------------------------------------------

def read_corners(reports):
    path = reports / "6_corners.rpt"
    slacks = {}
    paths = []
    totals = {}
    units = {}
    unrouted = None
    clock_nets = None
    for number, line in enumerate(read_text(path).splitlines(), 1):
        text = line.strip()
        if not text:
            continue
        slack = re.fullmatch(rf"slack (\w+) (setup|hold) worst ({NUMBER}) total ({NUMBER})", text)
        worst = re.fullmatch(rf"path (\w+) (setup|hold) ({NUMBER}) (\S+) (\S+)", text)
        nets = re.fullmatch(r"unrouted_nets (\d+)", text)
        total = re.fullmatch(r"drv_total (max_slew|max_capacitance|max_fanout) (\d+)", text)
        clocks = re.fullmatch(r"clock_nets (\d+)", text)
        unit = re.fullmatch(r"units time (\S+) capacitance (\S+)", text)
        if slack:
            slacks[(slack.group(1), slack.group(2))] = (float(slack.group(3)), float(slack.group(4)))
        elif worst:
            paths.append((worst.group(1), worst.group(2), float(worst.group(3)),
                          worst.group(4), worst.group(5)))
        elif nets:
            unrouted = int(nets.group(1))
        elif total:
            totals[total.group(1)] = int(total.group(2))
        elif clocks:
            clock_nets = int(clocks.group(1))
        elif unit:
            units = {"time": unit.group(1), "capacitance": unit.group(2)}
        else:
            raise ReportError(f"{path}:{number}: cannot parse: {line}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise ReportError(f"{path}: no {check} slack at {corner}")
    if unrouted is None:
        raise ReportError(f"{path}: no unrouted net count")
    for rule in RULES.values():
        if rule not in totals:
            raise ReportError(f"{path}: no {rule} violation count")
    if not clock_nets:
        raise ReportError(f"{path}: no clock net")
    if units != UNITS:
        raise ReportError(f"{path}: units {units or 'missing'}, expected {UNITS}")
    return slacks, paths, unrouted, totals, clock_nets


# -----------------------------------------------------------------------------
# Max slew, capacitance and fanout violators of each corner
# -----------------------------------------------------------------------------

def read_limit_rows(path, lines, first):
    """Rows of one limit listing from lines[first:], up to the next heading."""
    rows = []
    number = first
    while number < len(lines):
        text = lines[number].strip()
        if text in RULES or text.startswith("net "):
            break
        row = re.fullmatch(LIMIT_ROW, text)
        if row:
            rows.append((row.group(1), float(row.group(2)), float(row.group(3)),
                         float(row.group(4)), row.group(5)))
        elif text and not re.fullmatch(r"Pin\s+Limit\s+(Slew|Cap|Fanout)\s+Slack|-+", text):
            raise ReportError(f"{path}:{number + 1}: cannot parse: {lines[number]}")
        number += 1
    return rows, number


def read_rules(reports, totals):
    violators = {}
    for corner in CORNERS:
        path = reports / f"6_drv_{corner}.rpt"
        lines = read_text(path).splitlines()
        found = {rule: [] for rule in RULES.values()}
        number = 0
        while number < len(lines):
            text = lines[number].strip()
            if not text:
                number += 1
            elif text in RULES:
                rows, number = read_limit_rows(path, lines, number + 1)
                found[RULES[text]] += [row for row in rows if row[4] == "VIOLATED"]
            else:
                raise ReportError(f"{path}:{number + 1}: cannot parse: {lines[number]}")
        violators[corner] = found
    for rule, total in totals.items():
        listed = [len(violators[corner][rule]) for corner in CORNERS]
        if not max(listed) <= total <= sum(listed):
            raise ReportError(f"{rule}: {total} violations in all, but "
                              f"{' and '.join(map(str, listed))} listed at {' and '.join(CORNERS)}")
    return violators


# -----------------------------------------------------------------------------
# Worst slew on the clock nets of each corner
# -----------------------------------------------------------------------------

def read_clock_slew(reports, clock_nets):
    worst = {}
    for corner in CORNERS:
        path = reports / f"6_clock_slew_{corner}.rpt"
        lines = read_text(path).splitlines()
        nets = {}
        net = None
        number = 0
        while number < len(lines):
            text = lines[number].strip()
            heading = re.fullmatch(r"net (.+)", text)
            if not text:
                number += 1
            elif heading:
                net = heading.group(1)
                nets[net] = []
                number += 1
            elif text == "max slew" and net is not None:
                rows, number = read_limit_rows(path, lines, number + 1)
                nets[net] += rows
            else:
                raise ReportError(f"{path}:{number + 1}: cannot parse: {lines[number]}")
        if len(nets) != clock_nets:
            raise ReportError(f"{path}: {len(nets)} clock nets listed, {clock_nets} in the design")
        for name, rows in nets.items():
            if len(rows) != 1:
                raise ReportError(f"{path}: clock net {name} has {len(rows)} slew rows, expected 1")
        worst[corner] = min((rows[0] for rows in nets.values()), key=lambda row: row[3])
    return worst


# -----------------------------------------------------------------------------
# Clock insertion delay at the rising edge of the registers
# -----------------------------------------------------------------------------

def read_latency(reports):
    latency = {}
    for corner in CORNERS:
        path = reports / f"6_clock_latency_{corner}.rpt"
        clocks = {}
        clock = edge = None
        for number, line in enumerate(read_text(path).splitlines(), 1):
            text = line.strip()
            name = re.fullmatch(r"Clock (\S+)", text)
            edges = re.fullmatch(r"(rise|fall) -> (rise|fall)", text)
            total = re.fullmatch(rf"({NUMBER})\s+({NUMBER}) latency", text)
            if name:
                clock, edge = name.group(1), None
            elif edges and clock is not None:
                edge = edges.group(2)
            elif total and edge is not None:
                if edge == "rise":
                    low, high = float(total.group(1)), float(total.group(2))
                    old_low, old_high = clocks.get(clock, (low, high))
                    clocks[clock] = (min(low, old_low), max(high, old_high))
            elif not (not text or re.fullmatch(
                    rf"min\s+max|-+|({NUMBER}\s+)?{NUMBER}\s+(source|network) latency( .+)?"
                    rf"|{NUMBER}\s+skew", text)):
                raise ReportError(f"{path}:{number}: cannot parse: {line}")
        if not clocks:
            raise ReportError(f"{path}: no clock latency at a rising register clock pin")
        latency[corner] = clocks
    return latency


# -----------------------------------------------------------------------------
# Violations left by the detailed router
# -----------------------------------------------------------------------------

def read_drc(reports):
    path = reports / "5_route_drc.rpt"
    count = 0
    for number, line in enumerate(read_text(path).splitlines(), 1):
        text = line.strip()
        if not text:
            continue
        if text.startswith("violation type:"):
            count += 1
        elif not re.match(r"(srcs:|bbox = |comment:)", text):
            raise ReportError(f"{path}:{number}: cannot parse: {line}")
    return count


# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_report.py REPORTS_DIR LOGS_DIR")
    reports = pathlib.Path(sys.argv[1])
    logs = pathlib.Path(sys.argv[2])
    try:
        area = read_area(logs)
        slacks, paths, unrouted, totals, clock_nets = read_corners(reports)
        violators = read_rules(reports, totals)
        clock_slew = read_clock_slew(reports, clock_nets)
        latency = read_latency(reports)
        violations = read_drc(reports)
    except ReportError as error:
        print(f"FAIL {error}")
        return 1

    print(f"cell and macro area    {area['design__instance__area']:12.1f} um2")
    print(f"core area              {area['design__core__area']:12.1f} um2")
    print(f"utilization            {100 * area['design__instance__utilization']:12.1f} %")
    print(f"unrouted nets          {unrouted:12d}")
    print(f"router DRC violations  {violations:12d}")
    print("corner  check   worst ps     total ps")
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = slacks[(corner, check)]
            print(f"  {corner:5s} {check:6s} {worst:9.1f} {total:12.1f}")

    print("design rule violations " + "".join(f"{corner:>8s}" for corner in CORNERS))
    for heading, rule in RULES.items():
        counts = "".join(f"{len(violators[corner][rule]):8d}" for corner in CORNERS)
        print(f"  {heading:20s} {counts}")

    print(f"clock nets             {clock_nets:12d}")
    print("corner  worst clock slew ps  limit ps  pin")
    for corner in CORNERS:
        pin, limit, slew, _, _ = clock_slew[corner]
        print(f"  {corner:5s} {slew:19.1f} {limit:9.1f}  {pin}")

    print("corner  clock            insertion delay min ps   max ps")
    for corner in CORNERS:
        for clock, (low, high) in sorted(latency[corner].items()):
            print(f"  {corner:5s} {clock:16s} {low:22.1f} {high:8.1f}")

    failures = []
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    if violations:
        failures.append(f"{violations} router DRC violations")
    for (corner, check), (worst, _) in slacks.items():
        if worst < 0:
            failures.append(f"negative {check} slack {worst:.1f} ps at {corner}")
            print(f"worst {check} paths at {corner}")
            ranked = sorted((p for p in paths if p[:2] == (corner, check)), key=lambda p: p[2])
            for _, _, slack, start, end in ranked[:WORST_PATHS]:
                print(f"  {slack:9.1f}  {start}  ->  {end}")
    for corner in CORNERS:
        for heading, rule in RULES.items():
            rows = violators[corner][rule]
            if rows:
                failures.append(f"{len(rows)} {heading} violations at {corner}")
                print(f"worst {heading} pins at {corner}: slack, value, limit")
                for pin, limit, value, slack, _ in sorted(rows, key=lambda row: row[3])[:WORST_PINS]:
                    print(f"  {slack:9.2f} {value:9.2f} {limit:9.2f}  {pin}")
        pin, limit, slew, slack, _ = clock_slew[corner]
        if slack < 0:
            failures.append(f"clock slew {slew:.1f} ps over the limit of {limit:.1f} ps at {pin}, {corner}")
    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
