#!/usr/bin/env python3
# =============================================================================
# run_mutants.py: runs each mutant of the table against its test
# =============================================================================
"""Apply each mutant of the table to a copy of the RTL and run its test.

Each distinct test of the run first runs once on an unmutated copy of the
RTL, with the same commands as the mutants, and the run stops unless every
one passes. Each mutant is then elaborated and simulated with the team
simulator. A mutant is killed only when the simulation fails and its log
shows the bench's own failure, a "TEST FAILED" verdict (the cycle watchdog
gives one) or the message of a failed assertion of the RTL or of a checker
bound to it. Any other failure, a build error, a wall-clock time-out, a bench
that cannot start its test or a line that no longer holds the old text is an
error of the run, never a kill. Units join the run through the enabled-units
file. A surviving mutant fails the run unless it is proved equivalent
(equivalence list, checked by prove_mutants.py) or waived with a reason, at
most two, and each waived mutant also stands on the known-issues list as
"mutant ID | reason".
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
ENABLED = os.path.join(HERE, "enabled_units.list")
WAIVED = os.path.join(HERE, "waived.list")
KNOWN = os.path.join(ROOT, "dv", "tests", "known_issues.list")
EQUIVALENT = os.path.join(HERE, "equivalent.list")
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
SIZES = {"product": (16, 11), "layout": (4, 7)}
BENCH = {
    "top": ("tb_top", "dv/tb/tb.f"),
    "adapt": ("tb_adapt", "dv/unit/adapt/tb_adapt.f"),
    "carrier": ("tb_carrier", "dv/unit/carrier/tb_carrier.f"),
    "pilot": ("tb_pilot", "dv/unit/pilot/tb_pilot.f"),
    "freq": ("tb_freq", "dv/unit/freq/tb_freq.f"),
}
MAX_WAIVED = 2
BUILD_TIMEOUT_S = 1200
RUN_TIMEOUT_S = 1200

# Failures of the bench, as the simulator prints them. A verdict line comes
# from $display or, in the top bench, from $fatal. The assertion lines are
# the $error messages of the assertion macros.
# The simulator reports in its own words or, with its Verilator style of
# messages, as "[time] %Fatal: file:line: Assertion failed in scope: text".
VERDICT = re.compile(r"^(?:FATAL: \S+:\d+: |(?:\[\d+\] )?%Fatal: \S+:\d+: Assertion failed in \S+: )?"
                     r"TEST FAILED\b:? *(.*)$")
ASSERTION = re.compile(r"^(?:ERROR: |(?:\[\d+\] )?%Error: )\S+:\d+: (?:Assertion failed in \S+: )?"
                       r"\S+: (?:assertion \S+ failed|.+ is unknown)$")

# Verdicts that say the bench could not start its test, or that the
# simulation stopped without a verdict. The final block prints the last
# after the watchdog too, so alone it is no failure of the bench.
NOT_STARTED = re.compile(r"no \+TEST=name given|unknown test|refused")
ENDED_EARLY = re.compile(r"simulation ended at clock")


def read_rows(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            rows.append(dict(zip(COLUMNS, line.rstrip("\n").split("\t"))))
    return rows


def read_words(path):
    if not os.path.exists(path):
        return {}
    entries = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            key, _, reason = line.partition("|")
            entries[key.strip()] = reason.strip()
    return entries


def read_known_mutants():
    mutants = {}
    for key, reason in read_words(KNOWN).items():
        words = key.split()
        if not words or words[0] != "mutant":
            continue
        if len(words) != 2 or not reason:
            sys.exit(f"{KNOWN}: cannot parse mutant line: {key} | {reason}")
        mutants[words[1]] = reason
    return mutants


def check_waivers(rows, waived):
    """Every waiver names a row and stands on the known-issues list, which
    names no other mutant."""
    if len(waived) > MAX_WAIVED:
        sys.exit(f"{WAIVED}: {len(waived)} waived mutants, at most {MAX_WAIVED} may be")
    ids = {row["id"] for row in rows}
    problems = []
    for key, reason in waived.items():
        if key not in ids:
            problems.append(f"waived mutant {key} is not a row of the table")
        if not reason:
            problems.append(f"waived mutant {key} has no reason")
    known = read_known_mutants()
    for key in sorted(set(waived) - set(known)):
        problems.append(f"waived mutant {key} has no line \"mutant {key} | reason\" "
                        "in the known-issues list")
    for key in sorted(set(known) - set(waived)):
        problems.append(f"the known-issues list names mutant {key}, which is not waived")
    if problems:
        sys.exit("\n".join(problems))


def copy_design(work):
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
    os.symlink(os.path.join(ROOT, "dv"), os.path.join(work, "dv"))


def judge(code, text):
    """Outcome of one simulation: failed, passed or error, with a note."""
    verdicts, assertions, messages, failures = [], [], [], []
    for line in text.splitlines():
        line = line.rstrip()
        verdict = VERDICT.match(line)
        if verdict:
            verdicts.append(verdict.group(1))
            if not ENDED_EARLY.search(line):
                failures.append(line)
        elif ASSERTION.match(line):
            assertions.append(line)
            failures.append(line)
        elif re.search(r"\b(?:error|fatal)\b", line, re.IGNORECASE):
            messages.append(line)

    not_started = [v for v in verdicts if NOT_STARTED.search(v)]
    bench_failed = [v for v in verdicts if not ENDED_EARLY.search(v)]
    if not_started:
        return "error", f"the bench did not start the test: {not_started[0]}"
    if code < 0:
        return "error", f"simulator ended by signal {-code}"
    if code != 0 and (bench_failed or assertions):
        return "failed", failures[0][:160]
    if code != 0:
        first = f": {messages[0][:160]}" if messages else ""
        return "error", f"simulation exit {code} without a failure of the bench{first}"
    if verdicts or assertions:
        return "error", "failure in the log but simulation exit 0"
    if "TEST PASSED" not in text:
        return "error", "test neither passed nor failed"
    return "passed", ""


def run_test(args, work, test):
    """Build and simulate one test in a copied design folder."""
    bench, build, name, seed = test.split(":")
    top, bench_list = BENCH[bench]
    symbols, taps = SIZES[build]
    sources = ["-f", "rtl/wsc_slice.f", "-f", bench_list] + shlex.split(args.models)
    sizes = ["-G", f"S={symbols}", "-G", f"T={taps}"]

    elab_cmd = shlex.split(args.elab_cmd) + sources + [args.top_flag, top] + sizes
    with open(os.path.join(work, "build.log"), "w", encoding="utf-8") as log:
        try:
            built = subprocess.run(elab_cmd, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                   timeout=BUILD_TIMEOUT_S, check=False)
        except subprocess.TimeoutExpired:
            return "error", "build timed out"
        except OSError as error:
            return "error", f"cannot build: {error}"
    if built.returncode != 0:
        return "error", "does not build"

    # The simulation command builds the design again, so its log may hold a
    # build error, which judge() reports as an error
    run_cmd = (shlex.split(args.sim_cmd) + sources + [args.top_flag, top, args.seed_flag, seed]
               + sizes + [f"+TEST={name}", f"+SEED={seed}"])
    run_log = os.path.join(work, "run.log")
    with open(run_log, "w", encoding="utf-8") as log:
        try:
            result = subprocess.run(run_cmd, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=RUN_TIMEOUT_S, check=False)
        except subprocess.TimeoutExpired:
            return "error", "run timed out"
        except OSError as error:
            return "error", f"cannot run: {error}"
    with open(run_log, encoding="utf-8", errors="replace") as log:
        return judge(result.returncode, log.read())


def run_reference(args, test):
    work = os.path.join(os.path.abspath(args.build), "mutants", "reference", test.replace(":", "-"))
    copy_design(work)
    outcome, note = run_test(args, work, test)
    return test, outcome, note


def run_mutant(args, row):
    work = os.path.join(os.path.abspath(args.build), "mutants", row["id"])
    copy_design(work)

    target = os.path.join(work, row["file"])
    with open(target, encoding="utf-8") as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].rstrip("\n") != row["old"]:
        return row, "error", "line no longer holds the old text"
    lines[index] = row["new"] + "\n"
    with open(target, "w", encoding="utf-8") as handle:
        handle.writelines(lines)

    outcome, note = run_test(args, work, row["test"])
    outcome = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
    return row, outcome, note


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--models", required=True,
                        help="words that load the C models, built once, into the simulator")
    parser.add_argument("--sim-cmd", required=True)
    parser.add_argument("--elab-cmd", required=True)
    parser.add_argument("--top-flag", required=True)
    parser.add_argument("--seed-flag", required=True)
    parser.add_argument("--table", default=TABLE, help="mutant table, by default mutants.tsv")
    parser.add_argument("--only", default="",
                        help="comma-separated mutant ids to run, by default every row")
    args = parser.parse_args()

    enabled = read_words(ENABLED)
    waived = read_words(WAIVED)
    equivalent = read_words(EQUIVALENT)
    all_rows = read_rows(args.table)
    check_waivers(all_rows, waived)
    rows = [row for row in all_rows if row["unit"] in enabled]
    if not rows:
        sys.exit("no mutant of an enabled unit in the table")
    if args.only:
        only = {word.strip() for word in args.only.split(",") if word.strip()}
        missing = sorted(only - {row["id"] for row in rows})
        if missing:
            sys.exit(f"--only: {', '.join(missing)} not a row of an enabled unit in the table")
        rows = [row for row in rows if row["id"] in only]
    # The copies link dv/ to the repository, so a mutant may touch rtl/ alone
    for row in rows:
        words = row.get("test", "").split(":")
        if len(words) != 4 or words[0] not in BENCH or words[1] not in SIZES:
            sys.exit(f"mutant {row['id']}: cannot parse test {row.get('test')}")
        if not row["file"].startswith("rtl/") or ".." in row["file"].split("/"):
            sys.exit(f"mutant {row['id']}: {row['file']} is not a file of rtl/")

    # Reference run of each test on the unmutated RTL
    tests = sorted({row["test"] for row in rows})
    not_passed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for test, outcome, note in pool.map(lambda t: run_reference(args, t), tests):
            status = "PASS" if outcome == "passed" else "FAIL" if outcome == "failed" else "ERROR"
            print(f"REFERENCE {status:5} {test} {note}".rstrip(), flush=True)
            if outcome != "passed":
                not_passed.append(test)
    if not_passed:
        sys.exit(f"reference run: {len(not_passed)} of {len(tests)} tests do not pass on the "
                 f"unmutated RTL, so no mutant can be judged ({', '.join(not_passed)}; logs in "
                 f"{os.path.join(os.path.abspath(args.build), 'mutants', 'reference')})")
    print(f"reference: {len(tests)} tests pass on the unmutated RTL", flush=True)

    # Mutants
    killed = survived = errors = listed = excused = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row, outcome, note in pool.map(lambda r: run_mutant(args, r), rows):
            label = f"{row['id']:>3} {row['unit']:10} {row['kind']:7} {row['file']}:{row['line']}"
            if outcome == "killed" and row["id"] in equivalent:
                outcome, note = "error", "killed, but on the equivalence list"
            if outcome == "killed":
                killed += 1
                if row["id"] in waived:
                    note = "waived, and the waiver is no longer needed"
            elif outcome == "survived" and row["id"] in equivalent:
                print(f"EQUIV    {label}  proved by make mutant-proofs: {equivalent[row['id']]}")
                listed += 1
                continue
            elif outcome == "survived" and row["id"] in waived:
                print(f"WAIVED   {label}  {waived[row['id']]}")
                excused += 1
                continue
            elif outcome == "survived":
                survived += 1
            else:
                errors += 1
            print(f"{outcome.upper():8} {label} {note}".rstrip(), flush=True)

    print(f"mutants: {len(rows)} run, {killed} killed, {listed} equivalent (make mutant-proofs), "
          f"{excused} waived, {survived} survived, {errors} errors")
    print(f"{killed} passed, {survived + errors} failed")
    sys.exit(1 if survived or errors else 0)


if __name__ == "__main__":
    main()
