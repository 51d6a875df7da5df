#!/usr/bin/env python3
# =============================================================================
# sweep_seeds.py : top-level tests over many testbench seeds
# =============================================================================
"""Runs named tests of dv/top/tests.list over seeds 1..N on one or both simulators.

Not part of make test. A seed is given both as +seed, which sets the stimulus of the
random tests, and as the simulator's seed, which sets the delays of the network and
the core models. Runs go seed by seed, every test and simulator of a seed before the
next seed, so a sweep stopped early has run every test on its first seeds. Verilator
models are built without coverage, one per file list and one at a time, and the runs
of a model start once it is built. Each run is listed as PASS or FAIL with its log, and the failing
(test, seed, simulator) triples are printed at the end. A failing triple is kept as a
line of dv/top/tests.list carrying both +seed=N and sim_seed=N.
"""

import argparse
import concurrent.futures
import hashlib
import os
import pathlib
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

DEFAULT_TESTS = ("random_seed1,reset_seed1,randinit,bank_transfer,hot_counter,zipf_mix,"
                 "contention,throughput,hot_counter_rw,layout_random")

# Directed and measuring tests whose delays follow the simulator's seed.
# registers and unused_op are left out, because the core models send APB and
# command transfers without a random draw. snoop_latency is left out too,
# because it turns every network and core stall off and none of its
# transactions is retried, so no draw changes its trace.
NEWER_TESTS = ("smoke,layout_smoke,restart_window,store_forwarding,commit_latency,"
               "abort_latency,capacity_l1,capacity_l2,status_fields,"
               "level_saturate,level_underflow,ownership_nack,random_levels,case_levels,"
               "case_ties,case_low_ties,policy_rules,counter_clear,put_fwdgets_m,"
               "put_fwdgetx_m,put_fwdgets_e,put_fwdgetx_e,put_offer_gets_m,"
               "put_offer_getx_e,backoff_narrow,backoff_reversed,backoff_wide,"
               "backoff_random,apb_edges")
# Every test whose stimulus draws from +seed: the default ten and the two
# random tests of levels and backoff bounds
RANDOM_TESTS = DEFAULT_TESTS + ",random_levels,backoff_random"
GROUPS = {"default": DEFAULT_TESTS, "newer": NEWER_TESTS, "random": RANDOM_TESTS}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", default="default",
                        help="comma-separated names from dv/top/tests.list, or a group: "
                             + ", ".join(GROUPS))
    parser.add_argument("--seeds", type=int, default=20)
    parser.add_argument("--first-seed", type=int, default=1)
    parser.add_argument("--sim", choices=["verilator", "simulator", "both"], default="both")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build-jobs", type=int, default=1,
                        help="make jobs of each Verilator build, which holds one run slot")
    parser.add_argument("--reuse", action="store_true",
                        help="run the Verilator models already in the build folder, unbuilt")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--build-timeout", type=int, default=4 * 3600,
                        help="seconds of each Verilator build, which a loaded machine stretches")
    parser.add_argument("--build", default="build/sweep")
    parser.add_argument("--summary", default=None,
                        help="file that receives one line per run: test, seed, simulator, "
                             "result, seconds")
    args = parser.parse_args()

    names = GROUPS.get(args.tests, args.tests).split(",")
    listed = {test["name"]: test for test in run_tests.read_tests(r"^(" + "|".join(names) + r")$")}
    missing = [name for name in names if name not in listed]
    if missing:
        sys.exit(f"not in a tests.list: {', '.join(missing)}")
    build_root = run_tests.ROOT / args.build
    simulators = ["verilator", "simulator"] if args.sim == "both" else [args.sim]
    if "simulator" in simulators and not os.environ.get("BFT_SIM_RUN"):
        sys.exit("BFT_SIM_RUN is not set")

    def build_key(test):
        return hashlib.sha1(f"{test['file_list']}:{test['top']}".encode()).hexdigest()[:12]

    # Seed by seed, so an early stop leaves every test with its first seeds run
    runs = []
    for seed in range(args.first_seed, args.first_seed + args.seeds):
        for name in names:
            test = dict(listed[name])
            test["name"] = f"{name}.seed{seed}"
            test["sim_seed"] = seed
            test["plusargs"] = [word for word in test["plusargs"] if not word.startswith("+seed=")]
            test["plusargs"].append(f"+seed={seed}")
            for simulator in simulators:
                runs.append((name, seed, test, simulator))

    failures = []
    failed_builds = []
    started = time.monotonic()
    summary = None
    if args.summary:
        summary = open(args.summary, "a", buffering=1)
        summary.write(f"{'test':<20} {'seed':>4} {'simulator':<10} {'result':<6} {'seconds':>8}\n")

    def report(name, seed, simulator, passed, log, seconds, reason):
        word = "PASS " if passed else "FAIL "
        detail = (f"{seconds:6.1f} s" if passed
                  else f"{reason} after {seconds:.1f} s ({log.relative_to(run_tests.ROOT)})")
        elapsed = (time.monotonic() - started) / 60
        print(f"{word} {name} seed {seed} [{simulator}] {detail} at {elapsed:.0f} min", flush=True)
        if summary:
            summary.write(f"{name:<20} {seed:>4} {simulator:<10} {word:<6} {seconds:8.1f}\n")
        if not passed:
            failures.append((name, seed, simulator))

    # Builds first, then runs in seed order as slots free up
    builds = {}
    if "verilator" in simulators:
        for name in names:
            builds.setdefault(build_key(listed[name]), listed[name])
    # A build with other options regenerates and recompiles every file
    binaries = {}
    if args.reuse:
        for key in list(builds):
            binary = build_root / "verilator" / key / "Vtb"
            if not binary.is_file():
                sys.exit(f"no Verilator model {binary}")
            binaries[key] = binary
            del builds[key]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pending = {}
        waiting = list(runs)
        unbuilt = list(builds)

        def submit_ready():
            # One build at a time, the other slots on runs, the earliest seed first
            if unbuilt and len(pending) < args.jobs and "build" not in [
                    kind for kind, _ in pending.values()]:
                key = unbuilt.pop(0)
                future = pool.submit(run_tests.verilator_build, key, builds[key], build_root,
                                     args.build_jobs, False, args.build_timeout)
                pending[future] = ("build", key)
            while waiting and len(pending) < args.jobs:
                index = next((index for index, (_, _, test, simulator) in enumerate(waiting)
                              if simulator == "simulator" or build_key(test) in binaries
                              or build_key(test) in failed_builds), None)
                if index is None:
                    return
                name, seed, test, simulator = waiting.pop(index)
                key = build_key(test)
                if simulator == "verilator" and key in failed_builds:
                    report(name, seed, simulator, False, builds[key]["log"], 0.0, "build failed")
                    continue
                future = pool.submit(run_tests.run_test, test, simulator, binaries.get(key),
                                     build_root, seed, args.timeout, False)
                pending[future] = ("run", (name, seed, simulator))

        submit_ready()
        while pending:
            done, _ = concurrent.futures.wait(pending,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, what = pending.pop(future)
                if kind == "build":
                    ok, binary, log, seconds, _ = future.result()
                    print(f"BUILD {'done' if ok else 'FAILED'} {builds[what]['file_list']} "
                          f"{seconds:.0f} s ({log.relative_to(run_tests.ROOT)})", flush=True)
                    builds[what]["log"] = log
                    if ok:
                        binaries[what] = binary
                    else:
                        failed_builds.append(what)
                    continue
                passed, log, seconds, _, reason = future.result()
                report(*what, passed, log, seconds, reason)
            submit_ready()

    for name, seed, simulator in sorted(failures):
        print(f"failing: {name} +seed={seed} sim_seed={seed} [{simulator}]")
    print(f"sweep: {len(runs) - len(failures)} passed, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
