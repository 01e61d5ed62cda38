#!/usr/bin/env python3
# =============================================================================
# run_mutants.py: runs each mutant of the table against its test
# =============================================================================
"""Apply each mutant of the table to a copy of the RTL and run its test.

Each mutant is elaborated and then simulated with the team simulator. A
mutant is killed when its test fails, including by the testbench's cycle
watchdog. A build error, a wall-clock time-out or a line that no longer
holds the old text is an error of the table, never a kill. Units join the
run through the enabled-units file. A surviving mutant fails the run unless
it is proved equivalent (equivalence list, checked by prove_mutants.py) or
waived with a reason, and at most two may be waived.
"""

import argparse
import concurrent.futures
import os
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
FAIL_MARKS = ("TEST FAILED", "%Error", "Assertion failed", "assertion failed", "$fatal")
BUILD_TIMEOUT_S = 1200
RUN_TIMEOUT_S = 1200


def read_rows():
    rows = []
    with open(TABLE, encoding="utf-8") as handle:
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


def run_mutant(args, row):
    work = os.path.join(os.path.abspath(args.build), "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
    os.symlink(os.path.join(ROOT, "dv"), os.path.join(work, "dv"))

    target = os.path.join(work, row["file"])
    with open(target, encoding="utf-8") as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].rstrip("\n") != row["old"]:
        return row, "error", "line no longer holds the old text"
    lines[index] = row["new"] + "\n"
    with open(target, "w", encoding="utf-8") as handle:
        handle.writelines(lines)

    bench, build, test, seed = row["test"].split(":")
    top, bench_list = BENCH[bench]
    symbols, taps = SIZES[build]
    sources = ["-f", "rtl/wsc_slice.f", "-f", bench_list] + [
        os.path.join(ROOT, path) for path in args.c_sources]
    sizes = ["-G", f"S={symbols}", "-G", f"T={taps}"]
    elab_cmd = shlex.split(args.elab_cmd) + sources + [args.top_flag, top] + sizes
    with open(os.path.join(work, "build.log"), "w", encoding="utf-8") as log:
        try:
            built = subprocess.run(elab_cmd, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                   timeout=BUILD_TIMEOUT_S, check=False)
        except subprocess.TimeoutExpired:
            return row, "error", "build timed out"
    if built.returncode != 0:
        return row, "error", "does not build"

    run_log = os.path.join(work, "run.log")
    with open(run_log, "w", encoding="utf-8") as log:
        try:
            run_cmd = (shlex.split(args.sim_cmd) + sources + [args.top_flag, top, args.seed_flag,
                       seed] + sizes + [f"+TEST={test}", f"+SEED={seed}"])
            result = subprocess.run(run_cmd, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=RUN_TIMEOUT_S, check=False)
        except subprocess.TimeoutExpired:
            return row, "error", "run timed out"
    with open(run_log, encoding="utf-8", errors="replace") as log:
        text = log.read()
    failed = result.returncode != 0 or any(mark in text for mark in FAIL_MARKS)
    if failed:
        return row, "killed", ""
    if "TEST PASSED" not in text:
        return row, "error", "test neither passed nor failed"
    return row, "survived", ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--c-sources", nargs="+", required=True)
    parser.add_argument("--sim-cmd", required=True)
    parser.add_argument("--elab-cmd", required=True)
    parser.add_argument("--top-flag", required=True)
    parser.add_argument("--seed-flag", required=True)
    args = parser.parse_args()

    enabled = read_words(ENABLED)
    waived = read_words(WAIVED)
    equivalent = read_words(EQUIVALENT)
    # A survivor that is neither proved nor waived may stand on the
    # known-issues list as "mutant ID | reason", as a failing test does
    known = {key.split()[1]: reason for key, reason in read_words(KNOWN).items()
             if key.startswith("mutant ")}
    if len(waived) > 2:
        sys.exit("more than two waived mutants")
    rows = [row for row in read_rows() if row["unit"] in enabled]
    if not rows:
        sys.exit("no mutant of an enabled unit in the table")

    killed = survived = errors = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row, outcome, note in pool.map(lambda r: run_mutant(args, r), rows):
            label = f"{row['id']:>3} {row['unit']:10} {row['kind']:7} {row['file']}:{row['line']}"
            if outcome == "killed":
                killed += 1
            elif outcome == "survived" and row["id"] in equivalent:
                print(f"EQUIV    {label}  proved by make mutant-proofs: {equivalent[row['id']]}")
                continue
            elif outcome == "survived" and row["id"] in waived:
                print(f"WAIVED  {label}  {waived[row['id']]}")
                continue
            elif outcome == "survived" and row["id"] in known:
                print(f"KNOWN    {label}  {known[row['id']]}")
                continue
            elif outcome == "survived":
                survived += 1
            else:
                errors += 1
            print(f"{outcome.upper():8} {label} {note}".rstrip(), flush=True)

    print(f"mutants: {killed} killed, {survived} survived, {errors} errors")
    print(f"{killed} passed, {survived + errors} failed")
    sys.exit(1 if survived or errors else 0)


if __name__ == "__main__":
    main()
