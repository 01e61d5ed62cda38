#!/usr/bin/env python3
# =============================================================================
# monitor_accuracy.py: expected PDL, DGD and SNR monitor readings
# =============================================================================
"""Print the readings that the SNR, PDL and DGD monitors are expected to give
on the emulated channels of the monitors tests, with their bounds.

The figures follow from the monitor arithmetic and the tap span, under the
assumptions of the monitor accuracy section of the microarchitecture: taps
start from the identity and converge to the least-squares solution nearest to
it, so the part of the identity outside the signal band is never adapted.
"""

import math

import numpy as np

ROLLOFF = 0.1
TAPS = {"layout": 7, "product": 11}
# Eigenvalues of the tap-input correlation below these fractions of the
# largest are taken as adapted (the smaller) or not (the larger)
ADAPTED_FRACTIONS = (0.01, 0.1)
# Error of L in the ratio of the PDL and DGD arithmetic
LOG_ERROR = 3.3 / 64.0
# SNR window of the tests, 2^10 blocks
SNR_WINDOW = 10


def raised_cosine(frequency):
    edge = abs(frequency)
    if edge <= (1 - ROLLOFF) / 2:
        return 1.0
    if edge > (1 + ROLLOFF) / 2:
        return 0.0
    return 0.5 * (1 + math.cos(math.pi / ROLLOFF * (edge - (1 - ROLLOFF) / 2)))


def in_band_basis(taps, threshold):
    """Eigenvectors of the signal correlation of T/2-spaced taps that adapt."""
    index = np.arange(taps) - (taps - 1) // 2
    grid = np.linspace(-1.0, 1.0, 4001)
    corr = np.zeros((taps, taps), complex)
    for frequency in grid:
        power = raised_cosine(frequency) ** 2
        if power:
            steer = np.exp(-1j * np.pi * frequency * index)
            corr += np.outer(steer.conj(), steer) * power
    values, vectors = np.linalg.eigh(corr)
    return index, vectors[:, values > threshold * values.max()]


def adapted_fraction(taps, threshold):
    index, basis = in_band_basis(taps, threshold)
    start = (index == 0).astype(complex)
    return float(np.sum(np.abs(basis.conj().T @ start) ** 2))


def centroid_spread(taps, threshold, dgd):
    """Energy centroid difference in symbols of two rows whose in-band parts
    are delays of +dgd/2 and -dgd/2 and whose out-of-band parts keep the
    identity start."""
    index, basis = in_band_basis(taps, threshold)
    start = (index == 0).astype(complex)
    project = basis @ basis.conj().T
    centres = []
    for delay in (dgd / 2, -dgd / 2):
        # Band-limited delay by delay symbols, on the tap grid
        target = np.sinc((index - 2 * delay) * (1 + ROLLOFF) / 2) * (1 + ROLLOFF) / 2
        target = target / math.sqrt(np.sum(target ** 2))
        row = start - project @ start + project @ target
        energy = np.abs(row) ** 2
        centres.append(float(np.sum(index * energy) / np.sum(energy)))
    return abs(centres[0] - centres[1]) / 2


def pdl_45(pdl_db, fraction):
    """Reading of a channel PDL with its axis at 45 degrees."""
    ratio = 10 ** (pdl_db / 10)
    strong = 2 * ratio / (1 + ratio)
    weak = 2 / (1 + ratio)
    high = fraction / weak + 1 - fraction
    low = fraction / strong + 1 - fraction
    return 10 * math.log10(high / low)


def pdl_bound(reading_db):
    """Error of L and the table in dB at a reading."""
    gap = math.tanh(reading_db * math.log(10) / 20)
    slope = (10 / math.log(10)) * 2 * gap * math.log(2) / 64 / max(1e-9, 1 - gap * gap)
    return slope * 3.3 + 0.05


def q_function(value):
    return 0.5 * math.erfc(value / math.sqrt(2))


def ber(points, snr_db):
    side = int(math.isqrt(points))
    bits = int(math.log2(points))
    es_n0 = 10 ** (snr_db / 10)
    argument = math.sqrt(3 * es_n0 / (points - 1))
    return 4 * (1 - 1 / side) * q_function(argument) / bits


def snr_at_ber(points, target=1e-3):
    low, high = 0.0, 40.0
    for _ in range(60):
        middle = (low + high) / 2
        if ber(points, middle) > target:
            low = middle
        else:
            high = middle
    return high


# Level step A_f of the demapper, mean power of R set by the AGC (TARGET
# 1024) and the power gain 16 from R to Z at identity taps
LEVEL_STEP = {4: 91.0, 16: 40.0, 64: 20.0}
Z_POWER = 1024.0 * 16.0


def decided_snr(points, snr_db):
    """10 log10(P/E) of decisions against the levels, per dimension, with
    the signal and noise scaled together by the AGC and the quantization of
    the 8-bit input (step 4 at Z)."""
    side = int(math.isqrt(points))
    levels = np.arange(-(side - 1), side, 2, dtype=float) * LEVEL_STEP[points]
    level_power = 2 * np.mean(levels ** 2)
    noise_power = 10 ** (-snr_db / 10)
    amplitude = math.sqrt(Z_POWER / (level_power * (1 + noise_power)))
    sigma = math.sqrt(amplitude ** 2 * noise_power * level_power / 2 + 16.0 / 12.0)
    noise = np.linspace(-8 * sigma, 8 * sigma, 8001)
    weight = np.exp(-noise ** 2 / (2 * sigma ** 2))
    weight /= weight.sum()
    step = LEVEL_STEP[points]
    power = error = 0.0
    for level in levels:
        received = amplitude * level + noise
        decided = np.minimum(2 * np.floor(np.abs(received) / (2 * step)) + 1, side - 1) * step
        decided = np.where(received >= 0, decided, -decided)
        power += np.sum(weight * decided ** 2)
        error += np.sum(weight * (received - decided) ** 2)
    return 10 * math.log10(power / error)


def snr_bound(window):
    """Arithmetic error and three standard deviations of a window of
    2^window blocks of eight dimensions."""
    spread = math.sqrt(2.0 / (8 * 2 ** window))
    return 0.07 + 0.125 + 3 * 10 * math.log10(1 + spread)


def main():
    for build, taps in TAPS.items():
        fractions = [adapted_fraction(taps, t) for t in ADAPTED_FRACTIONS]
        print(f"{build} build, T = {taps}: adapted fraction of the start "
              f"{min(fractions):.3f} to {max(fractions):.3f}")
        for pdl_db in (0.0, 1.0, 2.0, 3.0):
            print(f"  PDL {pdl_db:.0f} dB on X/Y: {pdl_db:.2f} +- {pdl_bound(pdl_db) + 0.1:.2f} dB")
        for pdl_db in (0.0, 1.0, 2.0, 3.0):
            readings = [pdl_45(pdl_db, f) for f in fractions]
            low = min(readings) - pdl_bound(min(readings))
            high = max(readings) + pdl_bound(max(readings))
            print(f"  PDL {pdl_db:.0f} dB at 45 degrees: {max(0.0, low):.2f} to {high:.2f} dB")
        for dgd in (0.0, 0.25, 0.5, 0.75, 1.0):
            spreads = [centroid_spread(taps, t, dgd) for t in ADAPTED_FRACTIONS]
            low = min(spreads) * (1 - LOG_ERROR) - 1 / 256
            high = max(spreads) * (1 + LOG_ERROR) + 1 / 256
            print(f"  DGD {dgd:.2f} symbol: {max(0.0, low):.3f} to {high:.3f} symbol")
    for name, points in (("QPSK", 4), ("16-QAM", 16), ("64-QAM", 64)):
        snr_db = snr_at_ber(points)
        print(f"{name}: BER 1e-3 at Es/N0 {snr_db:.2f} dB, reads "
              f"{decided_snr(points, snr_db):.2f} +- {snr_bound(SNR_WINDOW):.2f} dB")


if __name__ == "__main__":
    main()
