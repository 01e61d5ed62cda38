#!/usr/bin/env python3
# =============================================================================
# run_formal.py: runs the formal proofs and sums up
# =============================================================================
"""Run every proof and cover task of dv/formal/proofs.list with SymbiYosys.

A task passes when sby ends with PASS and its model holds exactly the
numbers of assertions and covers that the list gives, so a checker that was
not bound or a cover that was dropped fails the run. A cover task passes
only when sby reports every cover of its model reached within the depth.
FAIL, UNKNOWN, ERROR, TIMEOUT, a missing status and an unreached cover all
fail. A task on the known-issues list ("formal NAME | reason") may end in
FAIL without failing the run.
"""

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
FORMAL = os.path.join(ROOT, "dv", "formal")


def read_count(word):
    if word == "-":
        return 0
    if word.isdigit() and int(word) > 0:
        return int(word)
    return None


def read_proofs(path):
    proofs = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split()
            counts = [read_count(word) for word in words[3:]]
            if len(words) != 5 or None in counts or counts == [0, 0]:
                sys.exit(f"{path}: cannot parse line: {line.rstrip()}")
            name, sby, task = words[:3]
            proofs.append((name, sby, None if task == "-" else task, counts[0], counts[1]))
    return proofs


def read_known(path):
    known = {}
    if path and os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                key, _, reason = line.partition("|")
                words = key.split()
                if len(words) == 2 and words[0] == "formal":
                    if not reason.strip():
                        sys.exit(f"{path}: known issue without a reason: {line.rstrip()}")
                    known[words[1]] = reason.strip()
    return known


def read_model(workdir):
    """Assertion count and cover names of the model that the engines ran."""
    path = os.path.join(workdir, "model", "design_prep.il")
    if not os.path.exists(path):
        return None, None
    assertions = 0
    covers = set()
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if re.match(r"\s*cell \$assert ", line):
                assertions += 1
            match = re.match(r"\s*cell \$cover \\?(\S+)", line)
            if match:
                covers.add(match.group(1))
    return assertions, covers


def read_reached(workdir):
    """Covers reported reached, with the step of each, and the depth."""
    reached = {}
    depth = None
    log_path = os.path.join(workdir, "logfile.txt")
    if os.path.exists(log_path):
        with open(log_path, encoding="utf-8") as handle:
            for line in handle:
                match = re.search(r"Reached cover statement in step (\d+) at \S+: (\S+)", line)
                if match:
                    reached.setdefault(match.group(2), int(match.group(1)))
    config_path = os.path.join(workdir, "config.sby")
    if os.path.exists(config_path):
        with open(config_path, encoding="utf-8") as handle:
            for line in handle:
                match = re.match(r"\s*depth\s+(\d+)\s*$", line)
                if match:
                    depth = int(match.group(1))
    return reached, depth


def run_proof(proof, build, timeout):
    name, sby, task, _, _ = proof
    workdir = os.path.join(build, "formal", name)
    command = ["sby", "-f", "-d", workdir, os.path.join(FORMAL, sby)]
    if task:
        command.append(task)
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.time()
    with open(workdir + ".log", "w", encoding="utf-8") as log:
        # sby runs in a session of its own, so that a time-out also ends
        # the solvers that it started
        try:
            process = subprocess.Popen(command, cwd=FORMAL, stdout=log, stderr=subprocess.STDOUT,
                                       env=env, start_new_session=True)
            try:
                process.wait(timeout=timeout)
                status = None
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                status = "TIMEOUT"
        except OSError as error:
            log.write(f"cannot run sby: {error}\n")
            status = "NO SBY"
    seconds = time.time() - start
    if status is None:
        status_path = os.path.join(workdir, "status")
        status = "NO STATUS"
        if os.path.exists(status_path):
            with open(status_path, encoding="utf-8") as handle:
                words = handle.read().split()
                if words:
                    status = words[0]
    assertions, covers = read_model(workdir)
    reached, depth = read_reached(workdir)
    return status, seconds, assertions, covers, reached, depth


def judge(proof, known, result):
    """Verdict, and the note that explains it."""
    name, _, _, expected_assertions, expected_covers = proof
    status, _, assertions, covers, reached, _ = result
    if assertions is None:
        return "FAILED", ""
    problems = []
    if assertions != expected_assertions:
        problems.append(f"{assertions} assertions in the model, {expected_assertions} listed")
    if len(covers) != expected_covers:
        problems.append(f"{len(covers)} covers in the model, {expected_covers} listed")
    unreached = sorted(covers - set(reached))
    if unreached and status != "TIMEOUT":
        problems.append("unreached " + " ".join(unreached))
    if status == "PASS" and not problems:
        if name in known:
            return "PASSED", "on the known-issues list, now passes"
        return "PASSED", ""
    if status == "FAIL" and name in known and assertions == expected_assertions \
            and len(covers) == expected_covers:
        return "KNOWN", known[name]
    return "FAILED", ", ".join(problems)


def summary(result):
    """Counts of the model, and for a cover task the covers reached."""
    _, _, assertions, covers, reached, depth = result
    if assertions is None:
        return "no model"
    if not covers:
        return f"{assertions} assertions"
    hit = [step for cover, step in reached.items() if cover in covers]
    deepest = f" by step {max(hit)}" if hit else ""
    bound = f" of depth {depth}" if depth is not None else ""
    return f"{len(hit)} of {len(covers)} covers reached{deepest}{bound}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=float, default=240.0)
    parser.add_argument("--list", default=os.path.join(FORMAL, "proofs.list"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "tests", "known_issues.list"))
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()

    proofs = read_proofs(args.list)
    if args.names:
        proofs = [proof for proof in proofs if proof[0] in args.names]
        if not proofs:
            sys.exit("no proof of that name")
    known = read_known(args.known)
    build = os.path.abspath(args.build)
    os.makedirs(os.path.join(build, "formal"), exist_ok=True)

    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = {pool.submit(run_proof, proof, build, args.timeout): proof for proof in proofs}
        for future in concurrent.futures.as_completed(results):
            proof = results[future]
            result = future.result()
            status, seconds = result[:2]
            verdict, note = judge(proof, known, result)
            if verdict == "FAILED":
                failed += 1
            line = f"{verdict:6} {proof[0]:20} {status:9} {seconds:6.1f} s  {summary(result)}"
            print(f"{line}  {note}".rstrip(), flush=True)

    print(f"{len(proofs) - failed} of {len(proofs)} tasks passed or known")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
