#!/usr/bin/env python3
# =============================================================================
# dpc_false_lock.py: static DPC false locks of the double-precision model
# =============================================================================

import argparse
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

from monitor_accuracy import snr_at_ber

FORMATS = {"16qam": 16, "64qam": 64}

# Output SNRs above the BER 1e-3 point for the curves, and channel SNRs for
# the model runs; 99 is no noise
CURVE_STEPS_DB = [0.0, 0.5, 1.0, 1.5, 2.0, 3.0, 4.0, 6.0, 8.0, 12.0, 18.0]
MODEL_SNRS = ["ber", 30.0, 40.0]
STAGED_SNRS = ["ber", 25.0, 30.0, 35.0, 40.0]

# Reset gains of the slice (MU_CMA 9, MU_DPC 6), and the DPC gain of the
# top-level false-lock tests
MU_CMA = 9
MU_DPC = (6, 8)
QAM_BLOCKS = 256
HELD_RANGE = {"16qam": (20.0, 40.0), "64qam": (8.0, 24.0)}
STAGED_TURNS = {"16qam": [26, 28, 30, 32, 34], "64qam": [11, 12, 13, 14, 16, 18, 20]}
STAGED_SYMBOLS = 400000
STAGED_WINDOW = 10000

# A staged start has returned once the turn of the centre taps comes within
# this many degrees of zero
RETURNED = 4.0


def run(command):
    done = subprocess.run(command, capture_output=True, text=True, check=False)
    if done.returncode != 0:
        raise RuntimeError("%s failed: %s" % (" ".join(command), done.stderr.strip()))
    return done.stdout.splitlines()


def table(lines):
    rows = []
    for line in lines:
        words = line.split()
        try:
            rows.append([float(word) for word in words])
        except ValueError:
            continue
    return rows


def crossings(rows):
    """Zero crossings of the mean error over the phase, linearly
    interpolated; a crossing from below to above is stable."""
    found = []
    for left, right in zip(rows, rows[1:]):
        if (left[1] < 0.0) != (right[1] < 0.0):
            phase = left[0] + (right[0] - left[0]) * left[1] / (left[1] - right[1])
            found.append((phase, "stable" if right[1] > left[1] else "unstable"))
    return found


def describe(rows):
    found = crossings([row for row in rows if row[0] > 1.0])
    inner = [row for row in rows if 5.0 <= row[0] <= 40.0]
    low = min(inner, key=lambda row: row[1])
    text = ", ".join("%.2f %s" % item for item in found) if found else "none"
    return found, "crossings %s; least error %.3f deg at %.2f deg" % (text, low[1], low[0])


def curve(binary, name, snr, trials):
    rows = table(run([binary, "--format", name, "--snr", "%.3f" % snr, "--trials", str(trials),
                      "--dpc-curve", "0:45:0.25"]))
    return rows


def held(binary, name, snr):
    low, high = HELD_RANGE[name]
    return table(run([binary, "--format", name, "--snr", "%.3f" % snr, "--jones", "0",
                      "--dpc", "1", "--dpc-mu", str(MU_DPC[0]), "--mu", str(MU_CMA),
                      "--held-curve", "%g:%g:1" % (low, high), "--settle", "3000",
                      "--average", "2000", "--count-after", "1000000000"]))


def staged(binary, name, snr, mu_dpc, turn):
    rows = table(run([binary, "--format", name, "--snr", "%.3f" % snr, "--jones", "0",
                      "--seq", "2", "--mu", str(MU_CMA), "--dpc-mu", str(mu_dpc),
                      "--set", "seq_qam_blocks=%d" % QAM_BLOCKS,
                      "--set", "seq_dpc_blocks=1000000", "--stage-turn", str(turn),
                      "--symbols", str(STAGED_SYMBOLS), "--window", str(STAGED_WINDOW),
                      "--count-after", "1000000000"]))
    trace = [row for row in rows if len(row) == 3]
    return trace


def main():
    parser = argparse.ArgumentParser(description="static DPC false locks of the model")
    parser.add_argument("--binary", required=True)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--trials", type=int, default=1000)
    parser.add_argument("--parts", default="curve,held,staged",
                        help="comma-separated: curve, held, staged")
    args = parser.parse_args()

    parts = args.parts.split(",")
    jobs = []
    for name, points in FORMATS.items():
        base = snr_at_ber(points)
        if "curve" in parts:
            for step in CURVE_STEPS_DB + [None]:
                snr = 99.0 if step is None else base + step
                jobs.append(("curve", name, snr, None, None))
        if "held" in parts:
            for snr in MODEL_SNRS:
                jobs.append(("held", name, base if snr == "ber" else snr, None, None))
        if "staged" in parts:
            for snr in STAGED_SNRS:
                for mu_dpc in MU_DPC:
                    for turn in STAGED_TURNS[name]:
                        jobs.append(("staged", name, base if snr == "ber" else snr, mu_dpc,
                                     turn))

    def work(job):
        kind, name, snr, mu_dpc, turn = job
        if kind == "curve":
            return curve(args.binary, name, snr, args.trials)
        if kind == "held":
            return held(args.binary, name, snr)
        return staged(args.binary, name, snr, mu_dpc, turn)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(work, jobs))

    smallest = {}
    for job, rows in zip(jobs, results):
        kind, name, snr, mu_dpc, turn = job
        label = "no noise" if snr >= 99.0 else "%.2f dB" % snr
        if kind == "curve":
            found, text = describe(rows)
            print("%s curve, output SNR %s: %s" % (name, label, text))
            for phase, sort in found:
                if sort == "stable" and phase < smallest.get(name, 90.0):
                    smallest[name] = phase
        elif kind == "held":
            found, text = describe(rows)
            print("%s model, channel SNR %s, taps settled and held: %s" % (name, label, text))
            for phase, sort in found:
                if sort == "stable" and phase < smallest.get(name + " model", 90.0):
                    smallest[name + " model"] = phase
        else:
            held_rows = []
            for row in rows:
                if abs(row[1]) < RETURNED:
                    break
                held_rows.append(row)
            if len(held_rows) == len(rows):
                fate = "held throughout"
            else:
                fate = "returned after %d symbols" % rows[len(held_rows)][0]
            if not held_rows:
                print("%s staged start, channel SNR %s, MU_DPC %d, turn %d deg: %s" %
                      (name, label, mu_dpc, turn, fate))
                continue
            turns = [abs(row[1]) for row in held_rows]
            later = held_rows[len(held_rows) // 2:]
            print("%s staged start, channel SNR %s, MU_DPC %d, turn %d deg: %s, turn %.2f to "
                  "%.2f deg before, mean %.2f deg over the later half" %
                  (name, label, mu_dpc, turn, fate, min(turns), max(turns),
                   sum(abs(row[1]) for row in later) / len(later)))
    for name in FORMATS:
        for key, part in ((name, "curve"), (name + " model", "held")):
            if part not in parts:
                continue
            if key in smallest:
                print("smallest stable false lock, %s: %.2f deg" % (key, smallest[key]))
            else:
                print("smallest stable false lock, %s: none" % key)
    return 0


if __name__ == "__main__":
    sys.exit(main())
