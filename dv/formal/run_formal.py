#!/usr/bin/env python3
# =============================================================================
# run_formal.py: runs the formal proofs and sums up
# =============================================================================
"""Run every proof of dv/formal/proofs.list with SymbiYosys.

A proof passes when sby ends with PASS and its model holds exactly the
number of assertions that the list gives, so a checker that was not bound
fails the run. FAIL, UNKNOWN, ERROR, TIMEOUT and a missing status all fail.
A proof on the known-issues list ("formal NAME | reason") may end in FAIL
with a counterexample without failing the run.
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


def read_proofs(path):
    proofs = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split()
            if len(words) != 4 or not words[3].isdigit():
                sys.exit(f"{path}: cannot parse line: {line.rstrip()}")
            name, sby, task, count = words
            proofs.append((name, sby, None if task == "-" else task, int(count)))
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


def count_assertions(workdir):
    path = os.path.join(workdir, "model", "design_prep.il")
    if not os.path.exists(path):
        return None
    with open(path, encoding="utf-8") as handle:
        return sum(1 for line in handle if re.match(r"\s*cell \$assert ", line))


def run_proof(proof, build, timeout):
    name, sby, task, _ = proof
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
    return status, seconds, count_assertions(workdir)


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
            name, _, _, expected = results[future]
            status, seconds, count = future.result()
            note = ""
            if status == "PASS" and count == expected:
                verdict = "PASSED"
                if name in known:
                    note = "on the known-issues list, now passes"
            elif status == "FAIL" and count == expected and name in known:
                verdict = "KNOWN"
                note = known[name]
            else:
                verdict = "FAILED"
                if count is not None and count != expected:
                    note = f"{count} assertions in the model, {expected} listed"
            if verdict == "FAILED":
                failed += 1
            found = "no" if count is None else str(count)
            print(f"{verdict:6} {name:14} {status:9} {seconds:6.1f} s  {found} assertions  {note}",
                  flush=True)

    print(f"{len(proofs) - failed} of {len(proofs)} proofs passed or known")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
