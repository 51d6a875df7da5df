#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run every listed test on both simulators
# =============================================================================
"""Runs the tests named in dv/**/tests.list.

A line of tests.list reads:
name file-list top [random_init[=module]] [sim_seed=N] [only=SIM] [+plusarg ...].
random_init starts the registers of the named module (bft_top by default)
from random values. sim_seed=N runs the test with the simulator's own seed N
in place of --seed, under both simulators.
Each test runs under Verilator and under the simulator whose command the make
include in tools/ supplies through BFT_SIM_RUN, or under the one named by
only=verilator or only=simulator.  A run passes only if it exits
with 0 and prints TEST PASSED.  A failure of a test named in
doc/known_issues.rst is reported but does not fail the run.

Verilator models are built with line, branch and user coverage, and each run
leaves <build>/coverage/<test>.dat with a manifest holding the digest of its
sources, which make coverage checks before it merges the data. Where ccache is
installed, the unit and directed models are compiled through it.
"""

import argparse
import concurrent.futures
import hashlib
import heapq
import itertools
import json
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import tempfile
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
PASS_MARK = "TEST PASSED"
VERILATOR_BUILD = [
    "verilator", "--binary", "--timing", "--assert",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-O2", "--output-groups", "32",
]
# The 16-subsystem testbench runs long: its run-time code is optimized and the
# constructors, which hold most of the coverage tables, are not. Its C++ holds
# a copy of the logic for each subsystem, because Verilator orders the whole
# model at once and writes the logic of each instance into functions of its
# own. Its loops of more than four passes are therefore kept as loops (235 MB
# of C++ with coverage unrolled, 125 MB kept). The other testbenches run short,
# and gcc takes half an hour over the task code of the directed testbench at
# -O1, so they are compiled unoptimized. The unit testbenches are compiled as
# one file, because building and loading the precompiled headers into each of
# their small files took half the CPU time.
OPTIMIZED_LISTS = ("dv/top/",)
OPTIMIZED_MAKE = ["--unroll-count", "4",
                  "-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"]
PLAIN_MAKE = ["-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]
ONE_FILE_LISTS = ("dv/unit/",)
ONE_FILE_MAKE = ["-MAKEFLAGS", "VM_PARALLEL_BUILDS=0"]
# Verilator's gate pass took 520 of the 548 s of converting the directed
# testbench, on the 40 MB process that holds its tests, and left the C++ the
# same size. Without it the runs print the same and leave the same coverage.
NO_GATE_LISTS = ("dv/directed/",)
NO_GATE_BUILD = ["-fno-gate"]
# Where ccache is installed, the unoptimized builds compile through it, so the
# Verilator run-time library is compiled once for each set of flags, not once
# for each model and mutant. The top-level builds are left out, as nothing of
# theirs is reused within a run. The cache is CCACHE_DIR, or else build/ccache.
CCACHE_MAKE = ["-MAKEFLAGS", "OBJCACHE=ccache"]
CCACHE_DIR = ROOT / "build" / "ccache"
# Line and branch points of testbenches, checkers and macro models are left
# out of the build, as make coverage does not count them
COVERAGE_SCOPE = "dv/coverage_scope.vlt"
COVERAGE_BUILD = ["--coverage-line", "--coverage-user", COVERAGE_SCOPE]
CASES = ROOT / "dv" / "tests" / "cases"

# Seconds assumed for a build or run that has no time recorded in the build
# folder: for the top-level testbench, and for any other (a build by the size
# of its sources, as the directed testbench takes several times a unit's)
HISTORY = "times.json"
LONG_BUILD = 900.0
BUILD_PER_KB = 1.2
LONG_RUN = 600.0
SHORT_RUN = 30.0


def expand_file_list(file_list, seen=None):
    """Every source a file list names, with the contents of its include folders."""
    seen = set() if seen is None else seen
    files = []
    for line in (ROOT / file_list).read_text().splitlines():
        word = line.split("//", 1)[0].strip()
        if not word:
            continue
        if word.startswith("-f "):
            nested = word[3:].strip()
            if nested not in seen:
                seen.add(nested)
                files.append(ROOT / nested)
                files += expand_file_list(nested, seen)
        elif word.startswith("+incdir+"):
            files += sorted(path for path in (ROOT / word[len("+incdir+"):]).glob("*")
                            if path.is_file())
        elif not word.startswith(("+", "-")):
            files.append(ROOT / word)
    return files


def source_digest(test, build_command):
    """Digest of what a test's coverage data depends on."""
    digest = hashlib.sha1()
    digest.update(" ".join(build_command).encode())
    digest.update(" ".join([test["name"], test["top"], test["random_init"] or ""]
                           + test["plusargs"]).encode())
    if test.get("sim_seed") is not None:
        digest.update(f"sim_seed={test['sim_seed']}".encode())
    sources = [ROOT / test["file_list"]] + expand_file_list(test["file_list"])
    sources += [ROOT / word for word in build_command if word.endswith(".vlt")]
    sources += sorted(CASES.glob("*")) if CASES.is_dir() else []
    for path in sources:
        digest.update(str(path.relative_to(ROOT)).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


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
                "sim_seed": next((int(word.partition("=")[2]) for word in options
                                  if word.partition("=")[0] == "sim_seed"
                                  and word.partition("=")[2].isdigit()), None),
                "plusargs": [word for word in options if word.startswith("+")],
                "only": next((word.partition("=")[2] for word in options
                              if word.partition("=")[0] == "only"), None),
            }
            unknown = [word for word in options
                       if not word.startswith("+") and word.partition("=")[0] != "random_init"
                       and not re.fullmatch(r"sim_seed=\d+", word)
                       and not re.fullmatch(r"only=(verilator|simulator)", word)]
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


def run(command, log, timeout, cwd=ROOT, environment=None):
    """Runs a command into its log; returns exit code, output, wall and CPU seconds."""
    log.parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    cpu = 0.0
    with tempfile.TemporaryFile() as capture:
        process = subprocess.Popen(command, cwd=cwd, stdout=capture, stderr=subprocess.STDOUT,
                                   env=environment)
        note = ""
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                process.returncode = code
                cpu = usage.ru_utime + usage.ru_stime
                break
            if time.monotonic() - start > timeout:
                process.kill()
                _, _, usage = os.wait4(process.pid, 0)
                process.returncode = code = -1
                cpu = usage.ru_utime + usage.ru_stime
                note = f"\nwall-clock time-out after {timeout} s\n"
                break
            time.sleep(0.2)
        capture.seek(0)
        output = capture.read().decode(errors="replace") + note
    log.write_text(" ".join(shlex.quote(str(word)) for word in command) + "\n" + output)
    return code, output, time.monotonic() - start, cpu


def build_command(coverage, file_list):
    optimized = file_list.startswith(OPTIMIZED_LISTS)
    return (VERILATOR_BUILD + (OPTIMIZED_MAKE if optimized else PLAIN_MAKE)
            + (ONE_FILE_MAKE if file_list.startswith(ONE_FILE_LISTS) else [])
            + (NO_GATE_BUILD if file_list.startswith(NO_GATE_LISTS) else [])
            + (COVERAGE_BUILD if coverage else []))


def build_environment():
    """Environment of a model build: ccache's folder where ccache is used."""
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment.setdefault("CCACHE_DIR", str(CCACHE_DIR))
    return environment


def verilator_build(key, test, build_root, jobs, coverage, timeout=3600):
    build = build_root / "verilator" / key
    build.mkdir(parents=True, exist_ok=True)
    log = build_root / "logs" / f"build_{key}.log"
    cached = shutil.which("ccache") and not test["file_list"].startswith(OPTIMIZED_LISTS)
    command = (build_command(coverage, test["file_list"])
               + (CCACHE_MAKE if cached else [])
               + ["-j", str(jobs), "-Mdir", str(build), "--top-module", test["top"],
                  "-f", test["file_list"], "-o", "Vtb"])
    code, _, seconds, cpu = run(command, log, timeout, environment=build_environment())
    if code == 0:
        print(f"BUILT {test['file_list']} {seconds:6.1f} s, {cpu:6.1f} s CPU", flush=True)
    return code == 0, build / "Vtb", log, seconds, cpu


def run_test(test, simulator, binary, build_root, seed, timeout, coverage):
    log = build_root / "logs" / f"{test['name']}.{simulator}.log"
    if test.get("sim_seed") is not None:
        seed = test["sim_seed"]
    if simulator == "verilator":
        command = [str(binary), f"+verilator+seed+{seed}"]
        if coverage:
            data = build_root / "coverage" / f"{test['name']}.dat"
            data.parent.mkdir(parents=True, exist_ok=True)
            data.unlink(missing_ok=True)
            command.append(f"+verilator+coverage+file+{data}")
        if test["random_init"]:
            command.append("+verilator+rand+reset+2")
        command += test["plusargs"]
    else:
        template = os.environ.get("BFT_SIM_RUN")
        if not template:
            return False, log, 0.0, 0.0, "BFT_SIM_RUN is not set: the simulator cannot run"
        words = shlex.split(template.format(file_list=test["file_list"], top=test["top"], seed=seed))
        if test["random_init"]:
            template = os.environ.get("BFT_SIM_RANDOM_INIT")
            if not template:
                return False, log, 0.0, 0.0, "BFT_SIM_RANDOM_INIT is not set"
            words += shlex.split(template.format(seed=seed, module=test["random_init"]))
        command = words + test["plusargs"]
    code, output, seconds, cpu = run(command, log, timeout)
    passed = code == 0 and PASS_MARK in output
    reason = "" if passed else (f"exit {code}" if code != 0 else f"no {PASS_MARK}")
    if simulator == "verilator" and coverage:
        manifest = {"digest": test["digest"], "seed": seed,
                    "passed": passed, "seconds": round(seconds, 1), "cpu": round(cpu, 1)}
        (build_root / "coverage" / f"{test['name']}.json").write_text(json.dumps(manifest) + "\n")
    return passed, log, seconds, cpu, reason


def read_history(build_root):
    """Seconds of each build and run of the last run in this build folder."""
    path = build_root / HISTORY
    try:
        return {key: float(value) for key, value in json.loads(path.read_text()).items()}
    except (OSError, ValueError, AttributeError):
        return {}


def write_history(build_root, times):
    build_root.mkdir(parents=True, exist_ok=True)
    (build_root / HISTORY).write_text(json.dumps(times, indent=1, sort_keys=True) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", choices=["verilator", "simulator", "both"], default="both")
    parser.add_argument("--filter", default=None, help="regular expression on test names")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="parallel builds and runs, by default the cores this process may use")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--no-coverage", dest="coverage", action="store_false",
                        help="build the Verilator models without coverage")
    args = parser.parse_args()

    build_root = ROOT / args.build
    tests = read_tests(args.filter)
    known = read_known_issues()
    if not tests:
        print("no tests found")
        return 1

    # Digests are taken before the build, so an edit during the run leaves stale data
    if args.coverage:
        for test in tests:
            test["digest"] = source_digest(test, build_command(True, test["file_list"]))

    simulators = ["verilator", "simulator"] if args.sim == "both" else [args.sim]
    if "simulator" in simulators and not os.environ.get("BFT_SIM_RUN"):
        print("BFT_SIM_RUN is not set: run through make, which takes the simulator command from tools/")
        return 1
    results = []
    cpu_spent = {"build": 0.0, "verilator": 0.0, "simulator": 0.0}

    def report(test, simulator, passed, log, seconds, cpu, reason):
        results.append((test, simulator, passed, reason))
        cpu_spent[simulator] += cpu
        word = "PASS " if passed else "FAIL "
        detail = (f"{seconds:6.1f} s, {cpu:6.1f} s CPU" if passed
                  else f"{reason} ({os.path.relpath(log, ROOT)})")
        print(f"{word} {test['name']} [{simulator}] {detail}", flush=True)

    # One Verilator build per file list and top
    builds = {}
    if "verilator" in simulators:
        for test in tests:
            if test["only"] == "simulator":
                continue
            key = hashlib.sha1(f"{test['file_list']}:{test['top']}".encode()).hexdigest()[:12]
            test["key"] = key
            builds.setdefault(key, []).append(test)
    size = {key: sum(path.stat().st_size for path in expand_file_list(group[0]["file_list"]))
            for key, group in builds.items()}
    per_build = max(2, args.jobs // 2)
    print(f"jobs: {args.jobs}, {per_build} for each model build", flush=True)
    if "simulator" in simulators:
        print(f"simulator command: {os.environ['BFT_SIM_RUN']}", flush=True)

    # Work order: longest path first. A build ranks by its own time and the
    # longest run that waits for it, a run by its own time, and ties go to the
    # larger sum of work. Times are those of the last run in this build folder,
    # or else the assumed ones above.
    history = read_history(build_root)
    times = dict(history)

    def top_level(test):
        return test["file_list"].startswith(OPTIMIZED_LISTS)

    def expected(test, simulator):
        recorded = history.get(f"{test['name']}@{simulator}")
        if recorded is not None:
            return recorded
        return LONG_RUN if top_level(test) else SHORT_RUN

    def build_rank(key):
        group = builds[key]
        seconds = history.get(f"build:{group[0]['file_list']}:{group[0]['top']}")
        if seconds is None:
            seconds = LONG_BUILD if top_level(group[0]) else BUILD_PER_KB * size[key] / 1000
        runs = [expected(test, "verilator") for test in group]
        return (-(seconds + max(runs)), -(seconds + sum(runs)), -size[key])

    def run_rank(test, simulator):
        return (-expected(test, simulator), 0, 0)

    queue = []
    order = itertools.count()
    for key in builds:
        heapq.heappush(queue, (build_rank(key), next(order), "build", key))
    if "simulator" in simulators:
        for test in tests:
            if test["only"] == "verilator":
                continue
            heapq.heappush(queue, (run_rank(test, "simulator"), next(order), "run",
                                   (test, "simulator", None)))

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pending = {}
        while queue or pending:
            while queue and len(pending) < args.jobs:
                _, _, kind, what = heapq.heappop(queue)
                if kind == "build":
                    future = pool.submit(verilator_build, what, builds[what][0], build_root,
                                         per_build, args.coverage)
                else:
                    test, simulator, binary = what
                    future = pool.submit(run_test, test, simulator, binary, build_root, args.seed,
                                         args.timeout, args.coverage)
                pending[future] = (kind, what)
            done, _ = concurrent.futures.wait(pending,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, what = pending.pop(future)
                if kind == "run":
                    test, simulator, _ = what
                    outcome = future.result()
                    times[f"{test['name']}@{simulator}"] = round(outcome[2], 1)
                    report(test, simulator, *outcome)
                    continue
                ok, binary, log, seconds, cpu = future.result()
                cpu_spent["build"] += cpu
                first = builds[what][0]
                times[f"build:{first['file_list']}:{first['top']}"] = round(seconds, 1)
                for test in builds[what]:
                    if not ok:
                        report(test, "verilator", False, log, 0.0, 0.0, "build failed")
                        continue
                    heapq.heappush(queue, (run_rank(test, "verilator"), next(order), "run",
                                           (test, "verilator", binary)))
                if not ok:
                    print(f"BUILD FAILED {first['file_list']} ({log})", flush=True)
    write_history(build_root, times)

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
    print(f"CPU time: {cpu_spent['build']:.0f} s in model builds, "
          f"{cpu_spent['verilator']:.0f} s in Verilator runs, "
          f"{cpu_spent['simulator']:.0f} s in simulator runs")
    print(f"test: {passed} passed, {len(failed)} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
