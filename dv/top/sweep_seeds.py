#!/usr/bin/env python3
# =============================================================================
# sweep_seeds.py : top-level tests over many testbench seeds
# =============================================================================
"""Runs named tests of dv/top/tests.list with +seed=1..N on one or both simulators.

Not part of make test. Each run is listed as PASS or FAIL with its log, and the
failing (test, seed, simulator) triples are printed at the end, so that each can be
kept as a fixed-seed line of dv/top/tests.list.
"""

import argparse
import concurrent.futures
import hashlib
import os
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", default="random_seed1,bank_transfer,hot_counter,zipf_mix",
                        help="comma-separated names from dv/top/tests.list")
    parser.add_argument("--seeds", type=int, default=20)
    parser.add_argument("--first-seed", type=int, default=1)
    parser.add_argument("--sim", choices=["verilator", "simulator", "both"], default="both")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--build", default="build/sweep")
    args = parser.parse_args()

    names = args.tests.split(",")
    listed = {test["name"]: test for test in run_tests.read_tests(r"^(" + "|".join(names) + r")$")}
    missing = [name for name in names if name not in listed]
    if missing:
        sys.exit(f"not in a tests.list: {', '.join(missing)}")
    build_root = run_tests.ROOT / args.build
    simulators = ["verilator", "simulator"] if args.sim == "both" else [args.sim]
    if "simulator" in simulators and not os.environ.get("BFT_SIM_RUN"):
        sys.exit("BFT_SIM_RUN is not set")

    binary = None
    if "verilator" in simulators:
        first = listed[names[0]]
        key = hashlib.sha1(f"{first['file_list']}:{first['top']}".encode()).hexdigest()[:12]
        ok, binary, log, _ = run_tests.verilator_build(key, first, build_root, args.jobs)
        if not ok:
            sys.exit(f"Verilator build failed ({log})")

    runs = []
    for name in names:
        for seed in range(args.first_seed, args.first_seed + args.seeds):
            test = dict(listed[name])
            test["name"] = f"{name}.seed{seed}"
            test["plusargs"] = [word for word in test["plusargs"] if not word.startswith("+seed=")]
            test["plusargs"].append(f"+seed={seed}")
            for simulator in simulators:
                runs.append((name, seed, test, simulator))

    failures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_tests.run_test, test, simulator, binary, build_root, 1,
                               args.timeout): (name, seed, simulator)
                   for name, seed, test, simulator in runs}
        for future in concurrent.futures.as_completed(futures):
            name, seed, simulator = futures[future]
            passed, log, seconds, reason = future.result()
            word = "PASS " if passed else "FAIL "
            detail = f"{seconds:6.1f} s" if passed else f"{reason} ({log.relative_to(run_tests.ROOT)})"
            print(f"{word} {name} seed {seed} [{simulator}] {detail}", flush=True)
            if not passed:
                failures.append((name, seed, simulator))

    for name, seed, simulator in sorted(failures):
        print(f"failing: {name} +seed={seed} [{simulator}]")
    print(f"sweep: {len(runs) - len(failures)} passed, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
