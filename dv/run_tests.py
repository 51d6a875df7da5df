#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run every listed test on both simulators
# =============================================================================
"""Runs the tests named in dv/**/tests.list.

A line of tests.list reads: name file-list top [random_init[=module]] [+plusarg ...].
random_init starts the registers of the named module (bft_top by default)
from random values.
Each test runs under Verilator and under the simulator whose command the make
include in tools/ supplies through BFT_SIM_RUN.  A run passes only if it exits
with 0 and prints TEST PASSED.  A failure of a test named in
doc/known_issues.rst is reported but does not fail the run.
"""

import argparse
import concurrent.futures
import hashlib
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
PASS_MARK = "TEST PASSED"
VERILATOR_BUILD = [
    "verilator", "--binary", "--timing", "--assert",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-O2", "--output-groups", "32",
    # The 16-subsystem testbench makes over 100 MB of C++: compile it unoptimized
    "-CFLAGS", "-O0",
]


def read_tests(pattern):
    tests = []
    for listing in sorted(ROOT.glob("dv/**/tests.list")):
        for number, line in enumerate(listing.read_text().splitlines(), 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) < 3:
                sys.exit(f"{listing}:{number}: expected name, file list and top")
            name, file_list, top = words[:3]
            options = words[3:]
            test = {
                "name": name,
                "file_list": file_list,
                "top": top,
                "random_init": next((word.partition("=")[2] or "bft_top" for word in options
                                     if word.partition("=")[0] == "random_init"), None),
                "plusargs": [word for word in options if word.startswith("+")],
            }
            unknown = [word for word in options
                       if word.partition("=")[0] != "random_init" and not word.startswith("+")]
            if unknown:
                sys.exit(f"{listing}:{number}: unknown option {unknown[0]}")
            if not (ROOT / file_list).is_file():
                sys.exit(f"{listing}:{number}: missing file list {file_list}")
            if pattern is None or re.search(pattern, name):
                tests.append(test)
    return tests


def read_known_issues():
    page = ROOT / "doc" / "known_issues.rst"
    if not page.is_file():
        sys.exit("doc/known_issues.rst is missing")
    return set(re.findall(r"^- ``([^`]+)``", page.read_text(), re.MULTILINE))


def run(command, log, timeout, cwd=ROOT):
    start = time.monotonic()
    try:
        result = subprocess.run(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors="replace", timeout=timeout)
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") if isinstance(expired.stdout, bytes) \
            else (expired.stdout or "")
        output += f"\nwall-clock time-out after {timeout} s\n"
        code = -1
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(" ".join(shlex.quote(str(word)) for word in command) + "\n" + output)
    return code, output, time.monotonic() - start


def verilator_build(key, test, build_root, jobs):
    build = build_root / "verilator" / key
    build.mkdir(parents=True, exist_ok=True)
    log = build_root / "logs" / f"build_{key}.log"
    command = VERILATOR_BUILD + ["-j", str(jobs), "-Mdir", str(build), "--top-module", test["top"],
                                "-f", test["file_list"], "-o", "Vtb"]
    code, _, seconds = run(command, log, 1800)
    return code == 0, build / "Vtb", log, seconds


def run_test(test, simulator, binary, build_root, seed, timeout):
    log = build_root / "logs" / f"{test['name']}.{simulator}.log"
    if simulator == "verilator":
        command = [str(binary), f"+verilator+seed+{seed}"]
        if test["random_init"]:
            command.append("+verilator+rand+reset+2")
        command += test["plusargs"]
    else:
        template = os.environ.get("BFT_SIM_RUN")
        if not template:
            return False, log, 0.0, "BFT_SIM_RUN is not set: the simulator cannot run"
        words = shlex.split(template.format(file_list=test["file_list"], top=test["top"], seed=seed))
        if test["random_init"]:
            template = os.environ.get("BFT_SIM_RANDOM_INIT")
            if not template:
                return False, log, 0.0, "BFT_SIM_RANDOM_INIT is not set"
            words += shlex.split(template.format(seed=seed, module=test["random_init"]))
        command = words + test["plusargs"]
    code, output, seconds = run(command, log, timeout)
    passed = code == 0 and PASS_MARK in output
    reason = "" if passed else (f"exit {code}" if code != 0 else f"no {PASS_MARK}")
    return passed, log, seconds, reason


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", choices=["verilator", "simulator", "both"], default="both")
    parser.add_argument("--filter", default=None, help="regular expression on test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--build", default="build/test")
    args = parser.parse_args()

    build_root = ROOT / args.build
    tests = read_tests(args.filter)
    known = read_known_issues()
    if not tests:
        print("no tests found")
        return 1

    simulators = ["verilator", "simulator"] if args.sim == "both" else [args.sim]
    if "simulator" in simulators and not os.environ.get("BFT_SIM_RUN"):
        print("BFT_SIM_RUN is not set: run through make, which takes the simulator command from tools/")
        return 1
    results = []
    binaries = {}

    # Verilator builds, one per file list and top
    if "verilator" in simulators:
        builds = {}
        for test in tests:
            key = hashlib.sha1(f"{test['file_list']}:{test['top']}".encode()).hexdigest()[:12]
            test["key"] = key
            builds.setdefault(key, test)
        per_build = max(2, args.jobs // 2)
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = {pool.submit(verilator_build, key, test, build_root, per_build): key
                       for key, test in builds.items()}
            for future in concurrent.futures.as_completed(futures):
                ok, binary, log, seconds = future.result()
                binaries[futures[future]] = binary if ok else None
                if not ok:
                    print(f"BUILD FAILED {builds[futures[future]]['file_list']} ({log})", flush=True)

    # Runs
    jobs = []
    for test in tests:
        for simulator in simulators:
            jobs.append((test, simulator))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for test, simulator in jobs:
            if simulator == "verilator" and binaries.get(test["key"]) is None:
                results.append((test, simulator, False, "build failed"))
                print(f"FAIL  {test['name']} [{simulator}] build failed", flush=True)
                continue
            future = pool.submit(run_test, test, simulator, binaries.get(test.get("key")),
                                 build_root, args.seed, args.timeout)
            futures[future] = (test, simulator)
        for future in concurrent.futures.as_completed(futures):
            test, simulator = futures[future]
            passed, log, seconds, reason = future.result()
            results.append((test, simulator, passed, reason))
            word = "PASS " if passed else "FAIL "
            detail = f"{seconds:6.1f} s" if passed else f"{reason} ({log.relative_to(ROOT)})"
            print(f"{word} {test['name']} [{simulator}] {detail}", flush=True)

    # Summary
    passed = sum(1 for result in results if result[2])
    failed = [result for result in results if not result[2]]
    listed = [result for result in failed
              if result[0]["name"] in known or f"{result[0]['name']}@{result[1]}" in known]
    unexpected = [result for result in failed if result not in listed]
    for test, simulator, _, reason in listed:
        print(f"known issue: {test['name']} [{simulator}] {reason}")
    for test, simulator, _, reason in unexpected:
        print(f"unexpected failure: {test['name']} [{simulator}] {reason}")
    print(f"test: {passed} passed, {len(failed)} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
