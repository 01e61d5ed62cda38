#!/usr/bin/env python3
# =============================================================================
# acquire_algo.py: acquisition of the double-precision model over seeded channels
# =============================================================================

import argparse
import random
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

# Reset configuration of the slice at S = 16, in the model's keys; the CMA
# gain shift can be overridden
MU_CMA = "10"
SLICE_DEFAULTS = [
    "--cma-mu", MU_CMA, "--cma-blocks", "1024", "--mu", MU_CMA, "--dpc-mu", "6", "--dd-mu", "8",
    "--seq", "1", "--freq", "1", "--freq-window", "4", "--freq-acq", "4", "--freq-track", "6",
    "--sing", "2", "--set", "sing_shift=3", "--set", "seq_qam_blocks=256",
    "--set", "seq_dpc_blocks=256", "--set", "seq_settle_blocks=64",
    "--set", "seq_hunt_blocks=384",
]


SIZES = [16, 11]

# SNR of BER 1e-3 per format
FORMAT_SNR = {"16qam": 16.54, "64qam": 22.55}


def channel(index, seed, offset_mhz):
    draw = random.Random(seed * 1000 + index)
    jones = 2 if index == 0 else 1
    pdl = 0.0 if index == 0 else 3.0 * draw.random()
    offset = (2.0 * draw.random() - 1.0) * offset_mhz * 1e6
    return jones, pdl, offset


def run_one(binary, fmt, index, seed, snr, symbols, count_after, offset_mhz, loop, leak, rotation,
            settings):
    jones, pdl, offset = channel(index, seed, offset_mhz)
    command = [binary, "--format", fmt, "--snr", str(snr), "--seed", str(seed * 1000 + index),
               "--symbols", str(symbols), "--jones", str(jones), "--pdl", str(pdl),
               "--foffset", str(offset), "--count-after", str(count_after),
               "--S", str(SIZES[0]), "--taps", str(SIZES[1]),
               "--rotation", str(rotation), "--rotation-start", str(count_after),
               "--set", "leak=%d" % leak] + SLICE_DEFAULTS
    for setting in settings:
        command += ["--set", setting]
    if loop == "off":
        command += ["--freq", "0"]
    done = subprocess.run(command, capture_output=True, text=True, check=False)
    line = [l for l in done.stdout.splitlines() if l.startswith("snr_db")]
    if not line:
        return index, jones, pdl, offset, None, None, None, done.stderr.strip()
    words = line[-1].split()
    ber = float(words[words.index("ber") + 1])
    aligned = int(words[words.index("aligned") + 1])
    taps = {key: float(words[words.index(key) + 1])
            for key in ("band_rest", "band_rest_budget", "band_rest_deadline", "band_settled",
                        "centre_det", "centre_least")}
    return index, jones, pdl, offset, ber, aligned, taps, ""


def main():
    parser = argparse.ArgumentParser(description="acquisition of the model over seeded channels")
    parser.add_argument("--binary", required=True)
    parser.add_argument("--channels", type=int, default=100)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--format", choices=sorted(FORMAT_SNR), default="16qam")
    parser.add_argument("--snr", type=float, help="Es/N0 in dB, the format's BER 1e-3 point if left out")
    parser.add_argument("--offset-mhz", type=float, default=200.0)
    parser.add_argument("--freq-loop", choices=("on", "off"), default="on",
                        help="off leaves the oscillator word at zero")
    parser.add_argument("--symbols", type=int, default=100000)
    parser.add_argument("--count-after", type=int, default=50000)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--mu-cma", default=MU_CMA)
    parser.add_argument("--leak", type=int, default=10,
                        help="ADAPT.LEAK, 0 for none; the reset value by default")
    parser.add_argument("--rotation", type=float, default=0.0,
                        help="endless polarization rotation in rad/s, from the counted symbols on")
    parser.add_argument("--set", action="append", default=[], metavar="KEY=VALUE",
                        help="another setting of the model, after the reset ones")
    parser.add_argument("--symbols-per-clock", type=int, default=16)
    parser.add_argument("--taps", type=int, default=11)
    args = parser.parse_args()
    SIZES[0] = args.symbols_per_clock
    SIZES[1] = args.taps
    for k, value in enumerate(SLICE_DEFAULTS):
        if value == MU_CMA and SLICE_DEFAULTS[k - 1] in ("--cma-mu", "--mu"):
            SLICE_DEFAULTS[k] = args.mu_cma
    snr = FORMAT_SNR[args.format] if args.snr is None else args.snr
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(
            lambda i: run_one(args.binary, args.format, i, args.seed, snr, args.symbols,
                              args.count_after, args.offset_mhz, args.freq_loop, args.leak,
                              args.rotation, args.set),
            range(args.channels)))
    misses = 0
    settled = []
    least = []
    budget = []
    deadline = []
    for index, jones, pdl, offset, ber, aligned, taps, error in results:
        ok = ber is not None and aligned and ber < 1e-2
        misses += 0 if ok else 1
        tap_text = ""
        if taps is not None:
            tap_text = "rest %.3f %.3f %.3f settled %d centre %.3f least %.3f" % (
                taps["band_rest_budget"], taps["band_rest_deadline"], taps["band_rest"],
                taps["band_settled"], taps["centre_det"], taps["centre_least"])
            budget.append(taps["band_rest_budget"])
            deadline.append(taps["band_rest_deadline"])
            settled.append(taps["band_settled"] if taps["band_settled"] >= 0 else float("inf"))
            if ok:
                least.append(taps["centre_least"])
        print("channel %3d %s PDL %.2f dB offset %7.1f MHz: %s BER %s %s %s" %
              (index, "example" if jones == 2 else "unitary", pdl, offset / 1e6,
               "tracking" if ok else "MISS", "%.3e" % ber if ber is not None else "-", tap_text,
               error))
    print("model acquisition, %s, MU_CMA %s, LEAK %d, offsets up to %g MHz, frequency loop %s: %d of %d "
          "channels with BER below 1e-2 from symbol %d on, %d misses" %
          (args.format, args.mu_cma, args.leak, args.offset_mhz, args.freq_loop,
           args.channels - misses, args.channels, args.count_after, misses))
    if settled:
        settled.sort()
        print("out-of-band rest below %.2f of the start: median symbol %s, worst %s, %d channels within %d symbols" %
              (0.1, settled[len(settled) // 2], settled[-1],
               sum(1 for v in settled if v <= args.count_after), args.count_after))
    if budget:
        budget.sort()
        deadline.sort()
        print("out-of-band rest |Hpi|^2/|H0|^2 (1 at the start): median %.3f, worst %.3f at symbol 29600; median %.3f, worst %.3f at symbol %d" %
              (budget[len(budget) // 2], budget[-1], deadline[len(deadline) // 2], deadline[-1],
               args.count_after))
    if least:
        least.sort()
        print("centre-tap |det|^2 over the row powers in MDDA, tracking channels: least %.4f, median %.4f" %
              (least[0], least[len(least) // 2]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
