#!/usr/bin/env python3
# =============================================================================
# run_tests.py: runs test lists on the simulators and sums up
# =============================================================================
"""Run the tests of one or more test lists and print a summary.

A list line is "bench build test seed [plusarg ...]". The bench is top,
adapt, carrier, pilot, freq, events or mon, and the build is product or layout.
A test passes when the simulator exits with 0 and its log holds
"TEST PASSED" and no failure line. A test on the known-issues list, as
'bench build test seed | "pattern" ... | reason', may fail without failing
the run, and is reported as a known failure, only when it failed in the way
its entry documents: the bench ended with its verdict, every failed check it
printed holds one of the entry's patterns (fixed strings, each in double
quotes), and the log holds no model mismatch, no watchdog, no failed
assertion and no early end. A time-out or a test that cannot run is never a
known failure. A listed test that passes is noted.

With --coverage, every Verilator run writes its coverage data to a file of
its own in that folder, and the run ends with a manifest of every test, its
outcome and its data file, which dv/bin/coverage_check.py reads.

With --subset, a test of the product build runs only when the subset list
names it by bench, build, test and seed, and every test of the layout build
runs. A subset line that names no test of the lists fails the run. With
--durations, the tests start longest first by the run times of an earlier
run, and a test that the file does not hold starts first. Every run writes
the run time of each test, as it ends, to durations.txt in its log folder.
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

SIZES = {"product": (16, 11), "layout": (4, 7)}
BENCH_TOP = {"top": "tb_top", "adapt": "tb_adapt", "carrier": "tb_carrier", "pilot": "tb_pilot",
             "freq": "tb_freq", "events": "tb_events", "mon": "tb_mon"}
# Modules that start from a random state in the team simulator
BENCH_DUT = {
    "top": ["wsc_slice"],
    "adapt": ["wsc_gradient", "wsc_blind_error", "wsc_dd_error", "wsc_false_lock"],
    "carrier": ["wsc_carrier"],
    "pilot": ["wsc_pilot"],
    "freq": ["wsc_freq_est"],
    "events": ["wsc_event_counters"],
    "mon": ["wsc_mon_taps", "wsc_singular"],
}
BENCH_LIST = {
    "top": "dv/tb/tb.f",
    "adapt": "dv/unit/adapt/tb_adapt.f",
    "carrier": "dv/unit/carrier/tb_carrier.f",
    "pilot": "dv/unit/pilot/tb_pilot.f",
    "freq": "dv/unit/freq/tb_freq.f",
    "events": "dv/unit/events/tb_events.f",
    "mon": "dv/unit/mon/tb_mon.f",
}
# Failure lines in the words of Verilator, which the team simulator is set
# to use too, and those of the assertion macros in either simulator
FAIL_MARKS = ("TEST FAILED", "%Error", "%Fatal", "Assertion failed", "assertion failed",
              "$fatal", "FATAL")
FAIL_LINE = re.compile(r"assertion \S+ failed|static check .* failed")

# Failures that a known-issues entry never covers
UNEXPECTED = (
    ("model mismatch", re.compile(r"MISMATCH clock|model mismatch|mismatches with the bit-exact model")),
    ("watchdog", re.compile(r"watchdog")),
    ("failed assertion", re.compile(r"%Error: .*Assertion failed|assertion \S+ failed"
                                    r"|static check .* failed|\S is unknown")),
    ("early end", re.compile(r"simulation ended at clock \d+ before the test finished")),
)
# The verdict of a bench and the failed checks it printed
VERDICT = re.compile(r"TEST FAILED:.*?(\d+) errors, first: ")
CHECK_LINE = re.compile(r"^ERROR \d+: ", re.MULTILINE)
TIMEOUT_S = 1800
MANIFEST = "manifest.txt"
DURATIONS = "durations.txt"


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
    """Entries of the benches' tests, as key: (failure patterns, reason)."""
    known = {}
    if not path:
        return known
    if not os.path.exists(path):
        sys.exit(f"no known-issues list {path}")
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            key = line.partition("|")[0].split()
            if not key or key[0] not in BENCH_TOP:
                continue
            fields = [field.strip() for field in line.split("|", 2)]
            patterns = quoted_strings(fields[1]) if len(fields) == 3 else None
            if len(key) != 4 or key[1] not in SIZES or not patterns or not fields[2]:
                sys.exit(f"{path}: a test entry needs \"bench build test seed | \"failure"
                         f" pattern\" ... | reason\": {line.rstrip()}")
            known[" ".join(key)] = (patterns, fields[2])
    return known


def quoted_strings(field):
    """The double-quoted strings of a field, or None when anything else is in it."""
    strings = re.findall(r'"([^"]+)"', field)
    if not strings or re.sub(r'"[^"]+"', "", field).strip():
        return None
    return strings


def known_failure(code, text, patterns):
    """Why a failed run is not the documented failure, or None when it is."""
    if not isinstance(code, int) or code == 0:
        return f"exit {code}"
    for what, mark in UNEXPECTED:
        if mark.search(text):
            return what
    verdict = VERDICT.search(text)
    if not verdict:
        return "no verdict of the bench"
    checks = [line for line in text.splitlines() if CHECK_LINE.match(line)]
    if len(checks) != int(verdict.group(1)):
        return f"{verdict.group(1)} failed checks, {len(checks)} printed"
    others = [line for line in checks if not any(pattern in line for pattern in patterns)]
    if others:
        return f"another failed check: {others[0]}"
    return None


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
    return (sim + ["-f", "rtl/wsc_slice.f", "-f", BENCH_LIST[bench]] + shlex.split(args.team_models)
            + [args.team_top, BENCH_TOP[bench], args.team_seed, seed,
               "-G", f"S={symbols}", "-G", f"T={taps}"] + random_init + plusargs)


def product_subset(entries, path):
    """The entries of other builds, and those of the product build that the
    subset names. A subset line names a list entry by its bench, build,
    test and seed."""
    listed = {" ".join(entry[:4]) for entry in entries}
    chosen = set()
    for entry in read_list(path):
        key = " ".join(entry[:4])
        if entry[1] != "product" or len(entry) != 4:
            sys.exit(f"{path}: a subset line is \"bench product test seed\": {key}")
        if key not in listed:
            sys.exit(f"{path}: {key} is no test of the lists")
        chosen.add(key)
    return [entry for entry in entries
            if entry[1] != "product" or " ".join(entry[:4]) in chosen]


def longest_first(entries, sim, path):
    """The entries by their run time in the durations file, longest first.
    A test that the file does not hold for this simulator comes first."""
    if not path:
        return entries
    if not os.path.exists(path):
        sys.exit(f"no durations file {path}")
    seconds = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) != 6 or not re.fullmatch(r"\d+(\.\d+)?", words[5]):
                sys.exit(f"{path}: cannot parse line: {line.rstrip()}")
            seconds[" ".join(words[:5])] = float(words[5])
    return sorted(entries, key=lambda entry: -seconds.get(" ".join([sim] + entry[:4]),
                                                          float("inf")))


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
              and not any(mark in text for mark in FAIL_MARKS) and not FAIL_LINE.search(text))
    return entry, passed, code, text, time.time() - start, log_path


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
    parser.add_argument("--team-models", default="",
                        help="words that load the C models, built once, into the team simulator")
    parser.add_argument("--coverage", help="folder for the coverage data of every Verilator run")
    parser.add_argument("--subset", help="list of the product-build tests that run; the tests"
                        " of the layout build all run")
    parser.add_argument("--durations", help="run times of an earlier run, longest started first")
    args = parser.parse_args()
    if args.sim == "team" and not (args.team_cmd and args.team_top and args.team_seed
                                   and args.team_models):
        sys.exit("the team simulator needs --team-cmd, --team-top, --team-seed and --team-models")
    if args.coverage and args.sim != "verilator":
        sys.exit("coverage data is written by the Verilator runs only")

    entries = [entry for path in args.list for entry in read_list(path)]
    if not entries:
        sys.exit("no test in " + " ".join(args.list))
    if args.subset:
        entries = product_subset(entries, args.subset)
    entries = longest_first(entries, args.sim, args.durations)
    known = read_known(args.known)

    # Stale data of an earlier run must never stand in for a missing file
    manifest = []
    if args.coverage:
        os.makedirs(args.coverage, exist_ok=True)
        for name in os.listdir(args.coverage):
            if name.endswith(".dat") or name == MANIFEST:
                os.remove(os.path.join(args.coverage, name))

    passed = failed = known_failed = 0
    now_passing = []
    # Each run time is written as its test ends, so that a stopped run
    # leaves the times of the tests that ended
    os.makedirs(os.path.join(args.build, "logs", args.sim), exist_ok=True)
    durations = open(os.path.join(args.build, "logs", args.sim, DURATIONS), "w",
                     encoding="utf-8")
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for entry, ok, code, text, seconds, log_path in pool.map(lambda e: run_one(args, e),
                                                                 entries):
            key = " ".join(entry[:4])
            durations.write(f"{args.sim:9} {key:40} {seconds:7.1f}\n")
            durations.flush()
            if ok:
                outcome = "pass"
                passed += 1
                note = ""
                if key in known:
                    now_passing.append(key)
                    note = "  NOTE: on the known-issues list, now passes"
                print(f"PASS  {args.sim:9} {key}  {seconds:6.1f} s{note}", flush=True)
            else:
                why = known_failure(code, text, known[key][0]) if key in known else "not listed"
                if why is None:
                    outcome = "known"
                    known_failed += 1
                    print(f"KNOWN {args.sim:9} {key}  {seconds:6.1f} s  {known[key][1]}",
                          flush=True)
                else:
                    outcome = "fail"
                    failed += 1
                    listed = f", not the listed failure ({why})" if key in known else ""
                    print(f"FAIL  {args.sim:9} {key}  {seconds:6.1f} s  exit {code}{listed},"
                          f" log {log_path}", flush=True)
            if args.coverage:
                manifest.append(f"{outcome} {coverage_file(args, entry)} {key}")

    if args.coverage:
        with open(os.path.join(args.coverage, MANIFEST), "w", encoding="utf-8") as handle:
            handle.write("\n".join(manifest) + "\n")
    durations.close()

    print(f"{known_failed} known failures, listed in the known-issues list")
    for key in now_passing:
        print(f"NOTE: {key} passes and is still on the known-issues list")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
