#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : area, slack, routing and DRC of the layout
# =============================================================================

import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
NUMBER = r"-?\d+(?:\.\d+)?(?:e[-+]?\d+)?"
WORST_PATHS = 5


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
    unrouted = None
    for number, line in enumerate(read_text(path).splitlines(), 1):
        text = line.strip()
        if not text:
            continue
        slack = re.fullmatch(rf"slack (\w+) (setup|hold) worst ({NUMBER}) total ({NUMBER})", text)
        worst = re.fullmatch(rf"path (\w+) (setup|hold) ({NUMBER}) (\S+) (\S+)", text)
        nets = re.fullmatch(r"unrouted_nets (\d+)", text)
        if slack:
            slacks[(slack.group(1), slack.group(2))] = (float(slack.group(3)), float(slack.group(4)))
        elif worst:
            paths.append((worst.group(1), worst.group(2), float(worst.group(3)),
                          worst.group(4), worst.group(5)))
        elif nets:
            unrouted = int(nets.group(1))
        else:
            raise ReportError(f"{path}:{number}: cannot parse: {line}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise ReportError(f"{path}: no {check} slack at {corner}")
    if unrouted is None:
        raise ReportError(f"{path}: no unrouted net count")
    return slacks, paths, unrouted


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
        slacks, paths, unrouted = read_corners(reports)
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
    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
