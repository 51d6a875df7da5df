#!/usr/bin/env python3
# =============================================================================
# coverage.py : merge test coverage, apply waivers, report
# =============================================================================
"""Merges the Verilator coverage data that the test runner left and reports it.

Every test of dv/**/tests.list must have left a manifest whose source digest
matches the current sources; a missing or stale manifest fails.  The data is
merged by verilator_coverage.  Line and branch points of rtl/ are counted per
unit, without the bound checkers (*_chk.sv) and the macro models
(rtl/lib/macros).  Waived points are listed in waivers.txt with a reason each.
Every covergroup bin of dv/cover must be hit or waived.
"""

import argparse
import collections
import json
import pathlib
import re
import shutil
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

LIMIT = 90.0
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


# =============================================================================
# Inputs
# =============================================================================

def find_line(path, texts, number):
    """Line holding the last of texts, each searched from the line of the one before."""
    lines = (ROOT / path).read_text().splitlines()
    line = 0
    for position, text in enumerate(texts):
        found = [index + 1 for index, source in enumerate(lines) if text in source and index + 1 > line]
        if not found or (position == 0 and len(found) > 1):
            sys.exit(f"waivers.txt:{number}: '{text}' is not found once in {path}")
        line = found[0]
    return line


def read_waivers():
    """Waivers: 'file "text" [> "text" ...] [.. "text"] reason' or 'cover bin reason'.

    An RTL waiver names its lines by their text, so it follows them when other
    lines move.  The first text must occur once in the file, each text after
    '>' is the first line holding it below the one before, and a text after
    '..' ends a range.  Every line and branch point that starts in the lines is
    waived.
    """
    waivers = []
    path = HERE / "waivers.txt"
    if not path.is_file():
        sys.exit("dv/cover/waivers.txt is missing")
    quoted = r'"[^"]+"'
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 2)
        if words[0] == "cover" and len(words) == 3:
            waivers.append({"kind": "cover", "name": words[1], "reason": words[2],
                            "where": number, "used": False})
            continue
        match = re.fullmatch(rf"(rtl/\S+)\s+({quoted}(?:\s*>\s*{quoted})*)"
                             rf"(?:\s*\.\.\s*({quoted}))?\s+(\S.*)", text)
        if not match:
            sys.exit(f"waivers.txt:{number}: cannot read '{text}'")
        file, chain, last_text, reason = match.groups()
        texts = re.findall(r'"([^"]+)"', chain)
        first = find_line(file, texts, number)
        last = find_line(file, texts + [last_text.strip('"')], number) if last_text else first
        waivers.append({"kind": "rtl", "file": file, "lines": range(first, last + 1),
                        "reason": reason, "where": number, "used": False})
    return waivers


def read_units():
    """Unit of each RTL file, from the unit file lists."""
    units = {}
    for file_list in sorted(ROOT.glob("rtl/*/*.f")) + [ROOT / "rtl" / "bft_top.f"]:
        unit = file_list.stem.removeprefix("bft_")
        if unit.endswith("_chk"):
            continue
        for line in file_list.read_text().splitlines():
            word = line.strip()
            if word.endswith(".sv"):
                units.setdefault(word, unit)
    return units


def check_manifests(coverage_dir, known, pattern=None):
    """Data files of every test, failing on a missing or stale one."""
    problems = []
    data = []
    for test in run_tests.read_tests(pattern):
        name = test["name"]
        if test["only"] == "simulator":
            print(f"note: {name} runs under the simulator only and leaves no coverage data")
            continue
        manifest_path = coverage_dir / f"{name}.json"
        if not manifest_path.is_file():
            problems.append(f"{name}: no coverage data, run make test first")
            continue
        manifest = json.loads(manifest_path.read_text())
        if manifest["digest"] != run_tests.source_digest(test, run_tests.build_command(True, test["file_list"])):
            problems.append(f"{name}: coverage data is stale, sources changed since make test")
            continue
        dat = coverage_dir / f"{name}.dat"
        if dat.is_file():
            data.append(dat)
        elif manifest["passed"] or not ({name, f"{name}@verilator"} & known):
            problems.append(f"{name}: run left no coverage data")
        else:
            print(f"note: {name} is a known failure and left no coverage data")
    return data, problems


# =============================================================================
# Coverage data
# =============================================================================

def parse_points(path):
    """Points of a Verilator coverage file as (fields, count)."""
    points = []
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, _, count = line[3:].rpartition("' ")
        fields = {}
        for item in key.split("\x01")[1:]:
            name, _, value = item.partition("\x02")
            fields[name] = value
        points.append((fields, int(count)))
    return points


def source_lines(fields):
    lines = set()
    for part in fields.get("S", fields.get("l", "")).split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def counted(path):
    return (path.startswith("rtl/") and not path.endswith("_chk.sv")
            and not path.startswith("rtl/lib/macros/"))


def summarize(points, units, waivers):
    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    for fields, count in points:
        kind = fields.get("t")
        if kind == "covergroup":
            bins[fields["h"]] += count
            continue
        path = fields.get("f", "")
        if kind not in ("line", "branch") or not counted(path):
            continue

        # A waived point counts for neither its lines nor its branch
        waived = [waiver for waiver in waivers if waiver["kind"] == "rtl"
                  and waiver["file"] == path and int(fields["l"]) in waiver["lines"]]
        for waiver in waived:
            waiver["used"] = True
        if waived:
            continue
        for line in source_lines(fields):
            line_hits[(path, line)] += count
        if kind == "branch" or fields.get("o") in BRANCH_KINDS:
            branch_hits[(path, int(fields["l"]), fields["n"], fields.get("o"))] += count

    for waiver in waivers:
        if waiver["kind"] == "cover" and waiver["name"] in bins:
            waiver["used"] = True
            bins.pop(waiver["name"])

    per_unit = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for (path, line), count in sorted(line_hits.items()):
        unit = units.get(path, "other")
        per_unit[unit][0] += count > 0
        per_unit[unit][1] += 1
        if count == 0:
            missed.append(f"{path}:{line} line")
    for (path, line, _, kind), count in sorted(branch_hits.items()):
        unit = units.get(path, "other")
        per_unit[unit][2] += count > 0
        per_unit[unit][3] += 1
        if count == 0:
            missed.append(f"{path}:{line} branch {kind}")
    return per_unit, missed, bins


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--filter", default=None,
                        help="report on the tests matching this regular expression only: "
                             "every cover bin is listed with its count, and nothing fails")
    parser.add_argument("--test-build", default=None,
                        help="folder of the test runs, <build>/test by default")
    args = parser.parse_args()

    build = ROOT / args.build
    coverage_dir = (ROOT / args.test_build if args.test_build else build / "test") / "coverage"
    report_dir = build / "coverage"
    if shutil.which("verilator_coverage") is None:
        print("missing tool: verilator_coverage")
        return 1

    data, problems = check_manifests(coverage_dir, run_tests.read_known_issues(), args.filter)
    for problem in problems:
        print(f"coverage: {problem}")
    if problems or not data:
        print("coverage: FAILED, data missing or stale")
        return 1

    # Merge
    report_dir.mkdir(parents=True, exist_ok=True)
    merged = report_dir / "merged.dat"
    result = subprocess.run(["verilator_coverage", "--write", str(merged)]
                            + [str(path) for path in data],
                            cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not merged.is_file():
        print(result.stdout + result.stderr)
        print("coverage: FAILED, verilator_coverage could not merge the data")
        return 1
    subprocess.run(["verilator_coverage", "--write-info", str(report_dir / "merged.info"),
                    str(merged)], cwd=ROOT, capture_output=True, text=True)

    waivers = read_waivers()
    per_unit, missed, bins = summarize(parse_points(merged), read_units(), waivers)
    failed = False

    # A subset is a report of the bins only
    if args.filter is not None:
        for name, count in sorted(bins.items()):
            print(f"{count:>10} {name}")
        return 0

    # Line and branch figures per unit
    rows = [f"{'Unit':<14} {'Lines':>15} {'%':>6} {'Branches':>15} {'%':>6}"]
    totals = [0, 0, 0, 0]
    for unit in sorted(per_unit):
        figures = per_unit[unit]
        totals = [a + b for a, b in zip(totals, figures)]
        rows.append(f"{unit:<14} {figures[0]:>7}/{figures[1]:<7} {percent(*figures[:2]):6.1f}"
                    f" {figures[2]:>7}/{figures[3]:<7} {percent(*figures[2:]):6.1f}")
    line_total = percent(*totals[:2])
    branch_total = percent(*totals[2:])
    rows.append(f"{'total':<14} {totals[0]:>7}/{totals[1]:<7} {line_total:6.1f}"
                f" {totals[2]:>7}/{totals[3]:<7} {branch_total:6.1f}")
    if totals[1] == 0 or totals[3] == 0:
        rows.append("no RTL line or branch points found")
        failed = True
    if line_total < LIMIT or branch_total < LIMIT:
        rows.append(f"line or branch coverage below {LIMIT:.0f} %")
        failed = True

    # Cover points
    hit = sum(1 for count in bins.values() if count > 0)
    rows.append(f"cover bins: {hit} of {len(bins)} hit")
    if not bins:
        rows.append("no cover bins found")
        failed = True
    for name, count in sorted(bins.items()):
        if count == 0:
            rows.append(f"cover bin not hit: {name}")
            failed = True

    for waiver in waivers:
        if not waiver["used"]:
            rows.append(f"waiver on line {waiver['where']} matches no point")
            failed = True

    (report_dir / "missed.txt").write_text("\n".join(missed) + "\n")
    rows.append(f"missed points: {args.build}/coverage/missed.txt")
    report = "\n".join(rows) + "\n"
    (report_dir / "summary.txt").write_text(report)
    print(report, end="")
    print("coverage: FAILED" if failed else "coverage: passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
