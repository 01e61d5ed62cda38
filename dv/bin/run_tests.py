#!/usr/bin/env python3
# =============================================================================
# run_tests.py: runs test lists on the simulators and sums up
# =============================================================================
"""Run the tests of one or more test lists and print a summary.

A list line is "bench build test seed [plusarg ...]". The bench is top,
adapt, carrier, pilot, freq or events, and the build is product or layout.
A test passes when the simulator exits with 0 and its log holds "TEST PASSED" and no failure
line. A test on the known-issues list may fail without failing the run,
and is reported as a known failure.

With --coverage, every Verilator run writes its coverage data to a file of
its own in that folder, and the run ends with a manifest of every test, its
outcome and its data file, which dv/bin/coverage_check.py reads.
"""

import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time

SIZES = {"product": (16, 11), "layout": (4, 7)}
BENCH_TOP = {"top": "tb_top", "adapt": "tb_adapt", "carrier": "tb_carrier", "pilot": "tb_pilot",
             "freq": "tb_freq", "events": "tb_events"}
# Modules that start from a random state in the team simulator
BENCH_DUT = {
    "top": ["wsc_slice"],
    "adapt": ["wsc_gradient", "wsc_blind_error", "wsc_dd_error", "wsc_false_lock"],
    "carrier": ["wsc_carrier"],
    "pilot": ["wsc_pilot"],
    "freq": ["wsc_freq_est"],
    "events": ["wsc_event_counters"],
}
BENCH_LIST = {
    "top": "dv/tb/tb.f",
    "adapt": "dv/unit/adapt/tb_adapt.f",
    "carrier": "dv/unit/carrier/tb_carrier.f",
    "pilot": "dv/unit/pilot/tb_pilot.f",
    "freq": "dv/unit/freq/tb_freq.f",
    "events": "dv/unit/events/tb_events.f",
}
FAIL_MARKS = ("TEST FAILED", "%Error", "Assertion failed", "assertion failed",
              "$fatal", "FATAL")
TIMEOUT_S = 1800
MANIFEST = "manifest.txt"


def read_list(path):
    entries = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split()
            if len(words) < 4 or words[0] not in BENCH_TOP or words[1] not in SIZES:
                sys.exit(f"{path}: cannot parse line: {line.rstrip()}")
            entries.append(words)
    return entries


def read_known(path):
    known = {}
    if path and os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                key, _, reason = line.partition("|")
                if not reason.strip():
                    sys.exit(f"{path}: known issue without a reason: {line.rstrip()}")
                known[" ".join(key.split())] = reason.strip()
    return known


def c_sources():
    sources = []
    for folder, skip in (("dv/model", "test_model.c"), ("dv/chan", "test_chan.c"),
                         ("dv/algo", "run_algo.c")):
        for name in sorted(os.listdir(folder)):
            if name.endswith(".c") and name != skip:
                sources.append(os.path.join(folder, name))
    return sources


def random_options(template, seed, modules):
    """Expand the random-state template; a word naming {dut}, with the option
    before it, is repeated for every module."""
    words = shlex.split(template.replace("{seed}", seed))
    options = []
    index = 0
    while index < len(words):
        word = words[index]
        if index + 1 < len(words) and words[index + 1] == "{dut}":
            for module in modules:
                options += [word, module]
            index += 2
            continue
        if "{dut}" in word:
            options += [word.replace("{dut}", module) for module in modules]
        else:
            options.append(word)
        index += 1
    return options


def coverage_file(args, entry):
    return os.path.join(args.coverage, "-".join(entry[:4]) + ".dat")


def command(args, entry):
    bench, build, test, seed, *extra = entry
    symbols, taps = SIZES[build]
    plusargs = [f"+TEST={test}", f"+SEED={seed}"] + extra
    if args.sim == "verilator":
        binary = os.path.join(args.build, "vl", f"{bench}-{build}", f"V{BENCH_TOP[bench]}")
        coverage = ([f"+verilator+coverage+file+{coverage_file(args, entry)}"]
                    if args.coverage else [])
        return [binary, f"+verilator+seed+{seed}", "+verilator+rand+reset+2"] + coverage + plusargs
    sim = shlex.split(args.team_cmd)
    random_init = random_options(args.team_random, seed, BENCH_DUT[bench])
    return (sim + ["-f", "rtl/wsc_slice.f", "-f", BENCH_LIST[bench]] + c_sources()
            + [args.team_top, BENCH_TOP[bench], args.team_seed, seed,
               "-G", f"S={symbols}", "-G", f"T={taps}"] + random_init + plusargs)


def run_one(args, entry):
    name = "-".join(entry[:4])
    log_path = os.path.join(args.build, "logs", args.sim, name + ".log")
    os.makedirs(os.path.dirname(log_path), exist_ok=True)
    start = time.time()
    try:
        with open(log_path, "w", encoding="utf-8") as log:
            result = subprocess.run(command(args, entry), stdout=log, stderr=subprocess.STDOUT,
                                    timeout=TIMEOUT_S, check=False)
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    except OSError as error:
        code = f"cannot run: {error}"
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read()
    passed = (code == 0 and "TEST PASSED" in text
              and not any(mark in text for mark in FAIL_MARKS))
    return entry, passed, code, time.time() - start, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", choices=("verilator", "team"), required=True)
    parser.add_argument("--list", nargs="+", required=True)
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--known")
    parser.add_argument("--team-cmd", default="")
    parser.add_argument("--team-top", default="")
    parser.add_argument("--team-seed", default="")
    parser.add_argument("--team-random", default="")
    parser.add_argument("--coverage", help="folder for the coverage data of every Verilator run")
    args = parser.parse_args()
    if args.sim == "team" and not (args.team_cmd and args.team_top and args.team_seed):
        sys.exit("the team simulator needs --team-cmd, --team-top and --team-seed")
    if args.coverage and args.sim != "verilator":
        sys.exit("coverage data is written by the Verilator runs only")

    entries = [entry for path in args.list for entry in read_list(path)]
    if not entries:
        sys.exit("no test in " + " ".join(args.list))
    known = read_known(args.known)

    # Stale data of an earlier run must never stand in for a missing file
    manifest = []
    if args.coverage:
        os.makedirs(args.coverage, exist_ok=True)
        for name in os.listdir(args.coverage):
            if name.endswith(".dat") or name == MANIFEST:
                os.remove(os.path.join(args.coverage, name))

    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for entry, ok, code, seconds, log_path in pool.map(lambda e: run_one(args, e), entries):
            key = " ".join(entry[:4])
            if args.coverage:
                outcome = "pass" if ok else "known" if key in known else "fail"
                manifest.append(f"{outcome} {coverage_file(args, entry)} {key}")
            if ok:
                passed += 1
                note = " (on the known-issues list, now passes)" if key in known else ""
                print(f"PASS  {args.sim:9} {key}  {seconds:6.1f} s{note}", flush=True)
            elif key in known:
                known_failed += 1
                print(f"KNOWN {args.sim:9} {key}  {seconds:6.1f} s  {known[key]}", flush=True)
            else:
                failed += 1
                print(f"FAIL  {args.sim:9} {key}  {seconds:6.1f} s  exit {code}, log {log_path}",
                      flush=True)

    if args.coverage:
        with open(os.path.join(args.coverage, MANIFEST), "w", encoding="utf-8") as handle:
            handle.write("\n".join(manifest) + "\n")

    print(f"{known_failed} known failures, listed in the known-issues list")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
