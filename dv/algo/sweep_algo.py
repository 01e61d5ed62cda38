#!/usr/bin/env python3
# =============================================================================
# sweep_algo.py: seeded channel sweeps of the double-precision model
# =============================================================================

import argparse
import math
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor


# =============================================================================
# One run
# =============================================================================

def is_number(text):
    try:
        float(text)
    except ValueError:
        return False
    return True


def run_one(binary, seed, extra):
    command = [binary, "--seed", str(seed), "--quiet", "1"] + extra
    done = subprocess.run(command, capture_output=True, text=True, check=False)
    lines = [l for l in done.stdout.splitlines() if l.startswith("snr_db")]
    if not lines:
        return {"seed": seed, "error": done.stderr.strip() or "no result line"}
    words = lines[-1].split()
    fields = {}
    index = 0
    while index < len(words):
        key = words[index]
        values = []
        index += 1
        while index < len(words) and is_number(words[index]):
            values.append(words[index])
            index += 1
        fields[key] = values
    result = {"seed": seed}
    result["ber"] = float(fields["ber"][0])
    result["iso"] = [float(v) for v in fields["iso"]]
    result["src"] = [int(v) for v in fields["src"]]
    result["converged"] = int(fields["converged"][0])
    result["ring_error"] = float(fields["ring_error"][0])
    result["aligned"] = int(fields["aligned"][0])
    result["gain_db"] = [float(v) for v in fields["gain_db"]]
    return result


def classify(result):
    if "error" in result:
        return "error"
    if any(math.isnan(v) for v in result["iso"]) or math.isnan(result["ring_error"]):
        return "diverged"
    if result["converged"] >= 0:
        return "converged"
    if result["src"][0] == result["src"][1]:
        return "singular"
    if max(abs(v) for v in result["gain_db"]) > 1.5:
        return "collapsed"
    return "mixed"


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="seeded sweep of run_algo")
    parser.add_argument("--binary", required=True)
    parser.add_argument("--seeds", default="1:20", help="first:last")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--label", default="")
    parser.add_argument("--limit", type=int, default=0,
                        help="convergence deadline in symbols, 0 for none")
    parser.add_argument("--verbose", action="store_true")
    parser.add_argument("extra", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    first, last = (int(v) for v in args.seeds.split(":"))
    extra = [v for v in args.extra if v != "--"]
    seeds = list(range(first, last + 1))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda s: run_one(args.binary, s, extra), seeds))

    counts = {}
    times = []
    misses = []
    for result in results:
        kind = classify(result)
        if kind == "converged" and args.limit and result["converged"] > args.limit:
            kind = "late"
        counts[kind] = counts.get(kind, 0) + 1
        if kind == "converged":
            times.append(result["converged"])
        else:
            misses.append("%d:%s" % (result["seed"], kind))
        if args.verbose:
            print("seed %4d %-9s %s" % (result["seed"], kind, result))
    times.sort()
    bers = sorted(r["ber"] for r in results if "error" not in r)
    locked = sum(1 for r in results if "error" not in r and r["aligned"] and r["ber"] < 1e-2)
    summary = " ".join("%s %d" % (k, counts[k]) for k in sorted(counts))
    median = times[len(times) // 2] if times else -1
    worst = times[-1] if times else -1
    print("%s runs %d %s median %d max %d ber_median %.3e ber_locked %d misses %s" %
          (args.label, len(results), summary, median, worst,
           bers[len(bers) // 2] if bers else 1.0, locked, " ".join(misses) or "none"))
    return 0 if "error" not in counts else 1


if __name__ == "__main__":
    sys.exit(main())
