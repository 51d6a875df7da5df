#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
"""Runs the rows of mutants.tsv.

Each row is applied to its own copy of rtl/, dv/ and doc/ and its test runs
there under Verilator.  A mutant is killed when the test fails by a check, an
assertion or the cycle watchdog.  A build error or a wall-clock time-out is no
kill: such a row is reported as not run.  Rows of units named in
mutants_waived.tsv are reported with their reason.
"""

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]


def read_rows():
    rows = []
    for line in (HERE / "mutants.tsv").read_text().splitlines():
        if line.startswith("#") or line.startswith("id\t") or not line.strip():
            continue
        rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def read_waivers():
    waivers = {}
    path = HERE / "mutants_waived.tsv"
    if path.is_file():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                mutant, reason = line.split("\t", 1)
                waivers[mutant] = reason
    return waivers


def apply(row, copy):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if not (0 <= number < len(lines) and lines[number].strip() == row["old"]):
        matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        number = matches[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_row(row, build, timeout):
    copy = build / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    for folder in ("rtl", "dv", "doc"):
        shutil.copytree(ROOT / folder, copy / folder)
    if not apply(row, copy):
        return "line gone", ""
    command = [sys.executable, str(copy / "dv" / "run_tests.py"), "--sim", "verilator", "--no-coverage",
               "--filter", f"^{row['test']}$", "--jobs", "2", "--build", "build/test",
               "--timeout", str(timeout)]
    # The copies share the compiler cache of this tree
    environment = dict(os.environ)
    environment.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True, env=environment)
    output = result.stdout + result.stderr
    if "BUILD FAILED" in output:
        return "does not build", output
    if "wall-clock time-out" in "".join(path.read_text() for path in (copy / "build/test/logs").glob("*.log")):
        return "time-out (no kill)", output
    if "no tests found" in output:
        return "test missing", output
    return ("killed" if result.returncode != 0 else "survived"), output


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="comma-separated units whose rows run; empty: all")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--build", default="build/mutants")
    args = parser.parse_args()

    rows = read_rows()
    units = {unit for unit in args.units.split(",") if unit}
    selected = [row for row in rows if not units or row["unit"] in units]
    waivers = read_waivers()
    build = ROOT / args.build
    build.mkdir(parents=True, exist_ok=True)

    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_row, row, build, args.timeout): row for row in selected}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome, _ = future.result()
            outcomes[row["id"]] = outcome
            print(f"{row['id']} {row['unit']:13s} {row['test']:24s} {outcome}", flush=True)

    failed = 0
    for row in selected:
        outcome = outcomes[row["id"]]
        if outcome == "killed":
            continue
        if outcome == "survived" and row["id"] in waivers:
            print(f"{row['id']} waived: {waivers[row['id']]}")
            continue
        failed += 1
    killed = sum(1 for outcome in outcomes.values() if outcome == "killed")
    print(f"mutants: {killed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
