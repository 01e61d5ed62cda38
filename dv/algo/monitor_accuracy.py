#!/usr/bin/env python3
# =============================================================================
# monitor_accuracy.py: expected PDL, DGD and SNR monitor readings
# =============================================================================
"""Print the readings that the SNR, PDL and DGD monitors are expected to give
on the emulated channels of the monitors tests, with their bounds.

The PDL and DGD figures follow from the in-band response of the converged
taps, under the assumptions of the monitor accuracy section of the
microarchitecture: the taps converge from the centre-tap start to the
least-squares (MMSE) solution nearest to it, which keeps the part of the start
outside the signal band, and the estimates are read on H0 = sum M[t]*G and
H1 = sum (t - c)*M[t]*G with the arithmetic error of the monitor.
"""

import argparse
import math

import numpy as np

ROLLOFF = 0.1
SPAN = 16
TAPS = {"layout": 7, "product": 11}
# Eigenvalues of the tap-input correlation above these fractions of the
# largest are taken as adapted
ADAPTED_FRACTIONS = (0.001, 0.01)
# Error of the PDL arithmetic in units of L (1/64 octave) at each logarithm
LOG_ERROR = 1.1
# Ratio error of the DGD arithmetic (logarithms, halving, table floor)
DGD_RATIO_ERROR = 0.01
# AGC gains exact to 1/256 and the AGC power with the noise, on the X/Y axes
AGC_ERROR_DB = 0.1
# SNR window of the tests, 2^10 blocks
SNR_WINDOW = 10
# Tracking gain GAINS.MU_DD at reset: the step of one gradient in units of
# unit-power inputs and unity coefficients
MU_DD = 8
# Draws of the gradient noise per channel point, and the quantiles kept
NOISE_DRAWS = 400
NOISE_QUANTILES = (0.005, 0.995)
PDL_POINTS = (0.0, 1.0, 2.0, 3.0)
DGD_POINTS = (0.0, 0.25, 0.5, 0.75, 1.0)
FORMATS = (("QPSK", 4), ("16-QAM", 16), ("64-QAM", 64))


def sinc(value):
    return np.sinc(value)


def raised_cosine(time):
    time = np.asarray(time, dtype=float)
    edge = np.abs(np.abs(2.0 * ROLLOFF * time) - 1.0) < 1e-9
    safe = np.where(edge, 0.0, time)
    value = sinc(safe) * np.cos(np.pi * ROLLOFF * safe) / (1.0 - (2.0 * ROLLOFF * safe) ** 2)
    return np.where(edge, np.pi / 4.0 * np.sinc(1.0 / (2.0 * ROLLOFF)), value)


def root_raised_cosine(time):
    beta = ROLLOFF
    if abs(time) < 1e-12:
        return 1.0 - beta + 4.0 * beta / math.pi
    x = 4.0 * beta * time
    if abs(abs(x) - 1.0) < 1e-9:
        return beta / math.sqrt(2.0) * ((1.0 + 2.0 / math.pi) * math.sin(math.pi / (4.0 * beta))
                                        + (1.0 - 2.0 / math.pi) * math.cos(math.pi / (4.0 * beta)))
    return ((math.sin(math.pi * time * (1.0 - beta)) + x * math.cos(math.pi * time * (1.0 + beta)))
            / (math.pi * time * (1.0 - x * x)))


def noise_correlation():
    """Autocorrelation of the receiver noise at lags of T/2, unit power."""
    taps = np.array([root_raised_cosine(0.5 * (j - 2 * SPAN)) for j in range(4 * SPAN + 1)])
    taps /= math.sqrt(np.sum(taps ** 2))
    full = np.correlate(taps, taps, mode="full")
    centre = len(taps) - 1
    return lambda lag: full[centre + lag] if abs(lag) < len(taps) else 0.0


NOISE = noise_correlation()


def rotation(angle):
    c, s = math.cos(angle), math.sin(angle)
    return np.array([[c, -s], [s, c]], complex)


def pdl_jones(pdl_db, axis_deg):
    """Loss along the axis at axis_deg from X, unit mean power gain."""
    loss = 10 ** (-pdl_db / 20)
    angle = math.radians(axis_deg)
    c, s = math.cos(angle), math.sin(angle)
    jones = np.array([[c * c + loss * s * s, (1 - loss) * c * s],
                      [(1 - loss) * c * s, s * s + loss * c * c]], complex)
    return jones * math.sqrt(2.0 / np.sum(np.abs(jones) ** 2))


def converged_taps(taps, jones, delays, n0, threshold, remainder):
    """Rows of the converged butterfly and the AGC gains.

    The symbols of transmitted polarization s pass a raised-cosine pulse
    delayed by delays[s] symbols and then the Jones matrix. The taps see the
    input after the AGC gains. The adapted part is the MMSE solution in the
    eigenvectors of the tap-input correlation above threshold, and the rest
    keeps the fraction remainder of the centre-tap start.
    """
    centre = (taps - 1) // 2
    symbol_delay = (centre - 1) // 2
    offsets = np.arange(-4 * SPAN, 4 * SPAN + 1)
    power = np.zeros(2)
    for q in range(2):
        for s in range(2):
            pulse = raised_cosine(0.5 * offsets - delays[s])
            power[q] += abs(jones[q, s]) ** 2 * np.sum(pulse ** 2) / 2.0
        power[q] += n0
    gain = 1.0 / np.sqrt(power)

    # Sample index of tap t for output symbol 0 is 1 - t
    index = [(q, t) for q in range(2) for t in range(taps)]
    size = len(index)
    symbols = np.arange(-4 * SPAN, 4 * SPAN + 1)
    corr = np.zeros((size, size), complex)
    for i, (q1, t1) in enumerate(index):
        for j, (q2, t2) in enumerate(index):
            total = 0.0
            for s in range(2):
                left = raised_cosine((1 - t1) / 2.0 - symbols - delays[s])
                right = raised_cosine((1 - t2) / 2.0 - symbols - delays[s])
                total += np.conj(jones[q1, s]) * jones[q2, s] * np.sum(left * right)
            if q1 == q2:
                total += n0 * NOISE(t2 - t1)
            corr[i, j] = gain[q1] * gain[q2] * total
    values, vectors = np.linalg.eigh(corr)
    adapted = values > threshold * values.max()

    rows = np.zeros((2, 2, taps), complex)
    mse = 0.0
    for p in range(2):
        cross = np.array([gain[q] * np.conj(jones[q, p])
                          * raised_cosine((1 - t) / 2.0 + symbol_delay - delays[p])
                          for q, t in index])
        start = np.array([1.0 if (q == p and t == centre) else 0.0 for q, t in index], complex)
        coeff = vectors.conj().T @ start
        target = (vectors.conj().T @ cross) / np.where(adapted, values, 1.0)
        row = vectors @ np.where(adapted, target, remainder * coeff)
        rows[p] = row.reshape(2, taps)
        # MSE of the adapted part against unit-power symbols
        mse = max(mse, 1.0 - float(np.real(np.sum(np.abs(vectors.conj().T @ cross) ** 2
                                                   / np.where(adapted, values, np.inf)))))
    return rows, gain, mse


def in_band(rows, gain):
    taps = rows.shape[2]
    weight = np.arange(taps) - (taps - 1) // 2
    h0 = rows.sum(axis=2) * gain[np.newaxis, :]
    h1 = (rows * weight).sum(axis=2) * gain[np.newaxis, :]
    return h0, h1


def pdl_reading(h0):
    values = np.linalg.eigvalsh(h0.conj().T @ h0)
    return 10 * math.log10(values.max() / values.min())


def dgd_reading(h0, h1):
    adj = np.array([[h0[1, 1], -h0[0, 1]], [-h0[1, 0], h0[0, 0]]])
    b = adj @ h1
    d = (b[0, 0] - b[1, 1]) ** 2 + 4 * b[0, 1] * b[1, 0]
    det = h0[0, 0] * h0[1, 1] - h0[0, 1] * h0[1, 0]
    return 0.5 * math.sqrt(abs(d)) / abs(det)


def pdl_bound(reading_db):
    """Error of L and the table in dB at a reading."""
    gap = math.tanh(reading_db * math.log(10) / 20)
    slope = (10 / math.log(10)) * 2 * gap * math.log(2) / 64 / max(1e-9, 1 - gap * gap)
    return slope * 3 * LOG_ERROR + 0.05


def readings(taps, jones, delays, n0, kind):
    """Range of a reading over the adaptation assumptions, with the
    gradient noise of tracking.

    LMS with a step mu per gradient leaves a weight error of covariance
    mu*J/2 per coefficient in steady state, whatever the input correlation,
    where J is the MSE of the solution. The readings of noisy tap sets are
    drawn around each solution and their quantiles kept.
    """
    rng = np.random.default_rng(1)
    values = []
    for threshold in ADAPTED_FRACTIONS:
        for remainder in (0.0, 1.0):
            rows, gain, mse = converged_taps(taps, jones, delays, n0, threshold, remainder)
            h0, h1 = in_band(rows, gain)
            values.append(pdl_reading(h0) if kind == "pdl" else dgd_reading(h0, h1))
            sigma = math.sqrt(2.0 ** -MU_DD * mse / 2.0 / 2.0)
            draws = []
            for _ in range(NOISE_DRAWS):
                noise = sigma * (rng.standard_normal(rows.shape)
                                 + 1j * rng.standard_normal(rows.shape))
                h0, h1 = in_band(rows + noise, gain)
                draws.append(pdl_reading(h0) if kind == "pdl" else dgd_reading(h0, h1))
            values += list(np.quantile(draws, NOISE_QUANTILES))
    return min(values), max(values)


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


def pdl_rows(taps, n0):
    lines = []
    for axis, name in ((0.0, "X/Y axes"), (45.0, "45 degrees")):
        for pdl_db in PDL_POINTS:
            low, high = readings(taps, pdl_jones(pdl_db, axis), (0.0, 0.0), n0, "pdl")
            margin = AGC_ERROR_DB if axis == 0.0 else 0.0
            low = max(0.0, low - pdl_bound(low) - margin)
            high = high + pdl_bound(high) + margin
            lines.append((f"PDL {pdl_db:.0f} dB, {name}", f"{low:.2f} to {high:.2f} dB"))
    return lines


def dgd_rows(taps, n0):
    lines = []
    for jones, name in ((np.eye(2, dtype=complex), "axes"), (rotation(math.pi / 4), "45 degrees")):
        for dgd in DGD_POINTS:
            low, high = readings(taps, jones, (dgd / 2, -dgd / 2), n0, "dgd")
            low = max(0.0, low * (1 - DGD_RATIO_ERROR) - 1 / 256)
            high = high * (1 + DGD_RATIO_ERROR) + 1 / 256
            lines.append((f"DGD {dgd:.2f} symbol, {name}", f"{low:.3f} to {high:.3f} symbol"))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", choices=sorted(TAPS), action="append",
                        help="build to print (default both)")
    args = parser.parse_args()
    for build in args.build or list(TAPS):
        taps = TAPS[build]
        for name, points in FORMATS:
            snr_db = snr_at_ber(points)
            n0 = 10 ** (-snr_db / 10)
            print(f"{build} build, T = {taps}, {name} at Es/N0 {snr_db:.2f} dB")
            for channel, reading in pdl_rows(taps, n0) + dgd_rows(taps, n0):
                print(f"  {channel:28s} {reading}")
    for name, points in FORMATS:
        snr_db = snr_at_ber(points)
        print(f"{name}: BER 1e-3 at Es/N0 {snr_db:.2f} dB, SNR reads "
              f"{decided_snr(points, snr_db):.2f} +- {snr_bound(SNR_WINDOW):.2f} dB")


if __name__ == "__main__":
    main()
