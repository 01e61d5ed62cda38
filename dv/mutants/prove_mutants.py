#!/usr/bin/env python3
# =============================================================================
# prove_mutants.py: proves surviving mutants equivalent with eqy or ABC
# =============================================================================
"""Prove each mutant of the equivalence list equal to the original module.

The module that holds the mutated line is read twice, as written and with
the mutant applied, and eqy compares the two flattened designs. An
undecided or failed proof fails the run.

A mutant with a miter of its own in proofs/ (miter_mutant_ID.sv) is proved
instead on that miter, which drives the module and its mutant, renamed with
the suffix _gate, from the same inputs and raises differ_o when their
outputs differ. Yosys maps the miter to an AIG whose registers start at
zero, and the dprove command of ABC must prove the output never raised.
The miter says why the zero start covers every state that matters. This
route serves a module whose eqy proof does not end within the time limit,
or one whose equivalence holds only for the inputs its context gives.

A mutant with a bench of its own in proofs/ (tb_mutant_ID.sv) is proved
instead by driving every input word through the module and its mutant in
Verilator. This is exhaustive only for a module without feedback, whose
outputs are a function of its inputs a fixed number of clocks earlier, and
its bench says why that holds. It is a simulation, not a tool proof.
"""

import argparse
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
EQUIVALENT = os.path.join(HERE, "equivalent.list")
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
FILE_LIST = os.path.join("rtl", "wsc_slice.f")
PROOFS = os.path.join(HERE, "proofs")
INCLUDE = os.path.join(ROOT, "rtl", "include")
TIMEOUT_S = 1800
# The loops of a fault that adds a turn can pass the reader's default
# unroll limit of 4000 where the unit itself does not
UNROLL_LIMIT = 100000

# Miter to AIG. Undriven and undefined bits become free inputs, so that no
# choice of theirs can hide a difference. The word-level merge runs before
# the gate mapping, which is far slower on the fine cells.
MITER_SCRIPT = """\
read_slang -I {include} -DSYNTHESIS {sources} --top {top} --unroll-limit={unroll}
hierarchy -top {top}
proc
flatten
opt_clean
setundef -undriven -anyseq
setundef -anyseq
async2sync
dffunmap
opt -nosdff -nodffe
wreduce
opt -nosdff -nodffe
techmap
opt_clean
setundef -init -zero
dffunmap
aigmap
opt_clean
write_aiger -zinit miter.aig
"""


def rows_by_id():
    rows = {}
    with open(TABLE, encoding="utf-8") as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            row = dict(zip(COLUMNS, line.rstrip("\n").split("\t")))
            rows[row["id"]] = row
    return rows


def listed_ids():
    ids = []
    with open(EQUIVALENT, encoding="utf-8") as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            ids.append(line.split("|", 1)[0].strip())
    return ids


def rename_gate(gate, module):
    """Rename the module or package of the mutant copy with the suffix _gate,
    so that it sits beside the original in one design; False if it is not
    found."""
    with open(gate, encoding="utf-8") as handle:
        text = handle.read()
    renamed = re.sub(rf"^(module|package) {module}(;?)$", rf"\1 {module}_gate\2", text,
                     flags=re.M)
    # The classes of a package copy are renamed too, because a simulator may
    # take two classes of one name and specialization for one
    for name in re.findall(r"^\s*(?:virtual\s+)?class\s+(\w+)", text, flags=re.M):
        renamed = re.sub(rf"\b{name}\b", f"{name}_gate", renamed)
    if renamed == text:
        return False
    with open(gate, "w", encoding="utf-8") as handle:
        handle.write(renamed)
    return True


def prove_exhaustive(work, jobs, module, bench):
    """Build the bench over the design, the renamed mutant and the bench, and
    run it; it passes only with its own pass line and exit code 0."""
    gate = os.path.join(work, "gate", module + ".sv")
    if not rename_gate(gate, module):
        return False, f"module {module} not found in the mutant copy"
    top = os.path.splitext(os.path.basename(bench))[0]
    build = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
             "-Wno-style", "-f", os.path.join(ROOT, FILE_LIST), gate, bench, "--top-module", top,
             "--build-jobs", str(jobs), "-Mdir", os.path.join(work, "obj"), "-o", top]
    try:
        with open(os.path.join(work, "build.log"), "w", encoding="utf-8") as log:
            built = subprocess.run(build, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                   timeout=TIMEOUT_S, check=False)
        if built.returncode != 0:
            return False, "bench build failed, see " + work
        with open(os.path.join(work, "run.log"), "w", encoding="utf-8") as log:
            ran = subprocess.run([os.path.join(work, "obj", top)], cwd=work, stdout=log,
                                 stderr=subprocess.STDOUT, timeout=TIMEOUT_S, check=False)
    except subprocess.TimeoutExpired:
        return False, "proof timed out"
    with open(os.path.join(work, "run.log"), encoding="utf-8") as log:
        text = log.read()
    proved = ran.returncode == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    return proved, "(equal on every input word in simulation, not a tool proof)" if proved \
        else "not shown equal, see " + work


def run_logged(command, work, log_name):
    """Run one command in work with its output in log_name; the exit code,
    or None on a time-out."""
    with open(os.path.join(work, log_name), "w", encoding="utf-8") as log:
        try:
            result = subprocess.run(command, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=TIMEOUT_S, check=False)
        except subprocess.TimeoutExpired:
            return None
    return result.returncode


def prove_miter(work, row, module, others, miter):
    """Map the miter to an AIG and prove its output never raised."""
    gate = os.path.join(work, "gate", os.path.basename(row["file"]))
    if not rename_gate(gate, module):
        return False, f"module {module} not found in the mutant copy"

    top = os.path.splitext(os.path.basename(miter))[0]
    gold = os.path.join(work, "gold", os.path.basename(row["file"]))
    sources = " ".join(others + [gold, gate, miter])
    with open(os.path.join(work, "miter.ys"), "w", encoding="utf-8") as handle:
        handle.write(MITER_SCRIPT.format(include=INCLUDE, sources=sources, top=top,
                                         unroll=UNROLL_LIMIT))
    code = run_logged(["yosys", "-q", "-l", "yosys.log", "miter.ys"], work, "yosys.out")
    if code is None:
        return False, "miter mapping timed out, see " + work
    if code != 0 or not os.path.exists(os.path.join(work, "miter.aig")):
        return False, "miter mapping failed, see " + work

    code = run_logged(["yosys-abc", "-c", "read miter.aig; print_stats; dprove"], work,
                      "abc.log")
    if code is None:
        return False, "dprove timed out, see " + work
    with open(os.path.join(work, "abc.log"), encoding="utf-8", errors="replace") as log:
        text = log.read()
    stats = re.search(r"i/o\s*=\s*(\d+)/\s*(\d+)\s+lat\s*=\s*(\d+)\s+and\s*=\s*(\d+)", text)
    if not stats or stats.group(2) != "1":
        return False, "the AIG of the miter does not have exactly one output, see " + work
    verdict = re.findall(r"^Networks are (.+?)\.", text, flags=re.M)
    proved = code == 0 and verdict == ["equivalent"]
    note = f"(miter, dprove on {stats.group(3)} latches and {stats.group(4)} AND nodes)"
    return proved, note if proved else "not proved, see " + work


def prove(build, jobs, row):
    work = os.path.join(os.path.abspath(build), "proofs", f"mutant-{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(os.path.join(work, "gold"))
    os.makedirs(os.path.join(work, "gate"))

    source = os.path.join(ROOT, row["file"])
    module = os.path.splitext(os.path.basename(source))[0]
    with open(source, encoding="utf-8") as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if lines[index].rstrip("\n") != row["old"]:
        return False, "line no longer holds the old text"
    shutil.copy(source, os.path.join(work, "gold"))
    lines[index] = row["new"] + "\n"
    with open(os.path.join(work, "gate", os.path.basename(source)), "w",
              encoding="utf-8") as handle:
        handle.writelines(lines)

    # Every other file of the design is read as it is, so the unit's
    # packages are found
    with open(os.path.join(ROOT, FILE_LIST), encoding="utf-8") as handle:
        others = [os.path.join(ROOT, path.strip()) for path in handle
                  if path.strip() and not path.startswith("+") and path.strip() != row["file"]]

    miter = os.path.join(PROOFS, f"miter_mutant_{row['id']}.sv")
    if os.path.exists(miter):
        return prove_miter(work, row, module, others, miter)
    bench = os.path.join(PROOFS, f"tb_mutant_{row['id']}.sv")
    if os.path.exists(bench):
        return prove_exhaustive(work, jobs, module, bench)

    # The unit's submodules, which the fault does not touch, become black
    # boxes whose outputs are the same free inputs on both sides
    sections = []
    for side in ("gold", "gate"):
        sources = " ".join(others + [f"{side}/{os.path.basename(source)}"])
        sections.append(
            f"[{side}]\n"
            f"read_slang -I {INCLUDE} {sources} --top {module} --keep-hierarchy "
            f"--unroll-limit={UNROLL_LIMIT}\n"
            f"hierarchy -top {module}\nblackbox =* {module} %d\n"
            f"prep -top {module}\nflatten\n")
    config = "\n".join(sections) + "\n[strategy sat]\nuse sat\ndepth 2\n"
    with open(os.path.join(work, "mutant.eqy"), "w", encoding="utf-8") as handle:
        handle.write(config)

    try:
        result = subprocess.run(["eqy", "-j", str(jobs), "-f", "mutant.eqy"], cwd=work,
                                capture_output=True,
                                text=True, timeout=TIMEOUT_S, check=False)
    except subprocess.TimeoutExpired:
        return False, "proof timed out"
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    return proved, "" if proved else "not proved, see " + work


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--only", default="",
                        help="comma-separated ids of the equivalence list, by default all of them")
    args = parser.parse_args()

    rows = rows_by_id()
    mutants = listed_ids()
    if args.only:
        only = [word.strip() for word in args.only.split(",") if word.strip()]
        missing = [mutant for mutant in only if mutant not in mutants]
        if missing:
            sys.exit(f"--only: {', '.join(missing)} not on the equivalence list")
        mutants = only
    failed = 0
    for mutant in mutants:
        proved, note = prove(args.build, args.jobs, rows[mutant])
        simulated = os.path.exists(os.path.join(PROOFS, f"tb_mutant_{mutant}.sv")) and \
            not os.path.exists(os.path.join(PROOFS, f"miter_mutant_{mutant}.sv"))
        verdict = ("SHOWN" if simulated else "PROVED") if proved else "FAILED"
        print(f"{verdict:7} mutant {mutant} {note}".rstrip(), flush=True)
        failed += not proved
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
