#!/usr/bin/env python3
# =============================================================================
# monitor_accuracy.py: expected PDL, DGD and SNR monitor readings
# =============================================================================
"""Print the readings that the SNR, PDL and DGD monitors are expected to give
on the emulated channels of the monitors tests, with their bounds.

The PDL and DGD figures follow from the in-band response of the taps under
the assumptions of the monitor accuracy section of the microarchitecture:
the taps move from the centre-tap start towards the least-squares (MMSE)
solution along each eigenvector of the tap-input correlation at the rate of
MDDA tracking, and carry the gradient noise of the delayed update. The
estimates are read on H0 = sum M[t]*G and H1 = sum (t - c)*M[t]*G, averaged
over consecutive evaluations, with the arithmetic error of the monitor. The
SNR figures follow from a simulation of the input quantization, the AGC, the
carrier recovery and the SNR monitor on the emulated noise.
"""

import argparse
import math

import numpy as np

ROLLOFF = 0.1
SPAN = 16
TAPS = {"layout": 7, "product": 11}
SYMBOLS = {"layout": 4, "product": 16}
# Symbols of adaptation before a reading: the frames of tracking before the
# first evaluation, and the acquisition budget of 50,000 symbols with those
# frames and the evaluations
FRAME_SYMBOLS = 2048
TRACK_FRAMES = 8
ACQUIRE_SYMBOLS = 50000
ADAPT_STEPS = 4
# Eigenvalues of the tap-input correlation below this fraction of the
# largest lie outside the signal band
OUT_OF_BAND = 0.001
# Error of the PDL arithmetic in units of L (1/64 octave) at each logarithm
LOG_ERROR = 1.1
# Ratio error of the DGD arithmetic (logarithms, halving, table floor)
DGD_RATIO_ERROR = 0.01
# AGC gains exact to 1/256 and the AGC power with the noise, on the X/Y axes
AGC_ERROR_DB = 0.1
# Tracking gain GAINS.MU_DD at reset: the step of one gradient in units of
# unit-power inputs and unity coefficients
MU_DD = 8
# Products in the gradient of one block
GRADIENTS = 4
# The update of block k first filters block k + 22, so the weight error
# follows v[k+1] = v[k] - a*v[k-21] + noise
LOOP_DELAY = 21
# An evaluation of the tap monitor takes T + 117 clocks, one block a clock
EVAL_CLOCKS = 117
# Consecutive evaluations averaged, the draws of the weight error per
# channel point and the quantiles kept
EVALUATIONS = 16
NOISE_DRAWS = 20000
DRAW_CHUNK = 2500
QUANTILES = (0.0005, 0.9995)
# Coefficient step of the 12-bit coefficients
COEF_STEP = 2.0 ** -10
# Blocks of the simulation of the MDDA error
DD_BLOCKS = 10000
# Reset SNR_WINDOW, BPS HALF and AGC settings (TARGET, SHIFT 0, WINDOW),
# the AGC update delay in blocks, and the runs from reset and the windows
# of each simulated per format
SNR_WINDOW = 8
BPS_HALF = 2
AGC_TARGET = 1024
AGC_WINDOW = 3
AGC_DELAY = 12
SNR_RUNS = 8
SNR_WINDOWS = 512
# Rounding of the SNR code to 0.25 dB
SNR_ROUNDING = 0.125
PDL_POINTS = (0.0, 1.0, 2.0, 3.0)
DGD_POINTS = (0.0, 0.25, 0.5, 0.75, 1.0)
FORMATS = (("QPSK", 4), ("16-QAM", 16), ("64-QAM", 64))


# =============================================================================
# Channel and converged taps
# =============================================================================

def raised_cosine(time):
    time = np.asarray(time, dtype=float)
    edge = np.abs(np.abs(2.0 * ROLLOFF * time) - 1.0) < 1e-9
    safe = np.where(edge, 0.0, time)
    value = np.sinc(safe) * np.cos(np.pi * ROLLOFF * safe) / (1.0 - (2.0 * ROLLOFF * safe) ** 2)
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
    """PDL of pdl_db, unit mean power gain.

    The lossless axis lies at axis_deg from X towards Y and the lossy axis at
    right angles to it, so axis_deg 0 puts the loss along Y.
    """
    loss = 10 ** (-pdl_db / 20)
    angle = math.radians(axis_deg)
    c, s = math.cos(angle), math.sin(angle)
    jones = np.array([[c * c + loss * s * s, (1 - loss) * c * s],
                      [(1 - loss) * c * s, s * s + loss * c * c]], complex)
    return jones * math.sqrt(2.0 / np.sum(np.abs(jones) ** 2))


def tap_correlation(taps, jones, delays, n0):
    """AGC gains and the correlation of the tap inputs after them.

    The symbols of transmitted polarization s pass a raised-cosine pulse
    delayed by delays[s] symbols and then the Jones matrix. Entry (i, j) is
    E[conj(x_i)*x_j] over the inputs (column q, tap t), which is the matrix
    of the weight-error recursion of a row.
    """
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
    symbols = np.arange(-4 * SPAN, 4 * SPAN + 1)
    pulses = np.array([[raised_cosine((1 - t) / 2.0 - symbols - delays[s]) for t in range(taps)]
                       for s in range(2)])
    overlap = np.einsum("sak,sbk->sab", pulses, pulses)
    size = len(index)
    corr = np.zeros((size, size), complex)
    for i, (q1, t1) in enumerate(index):
        for j, (q2, t2) in enumerate(index):
            total = sum(np.conj(jones[q1, s]) * jones[q2, s] * overlap[s, t1, t2] for s in range(2))
            if q1 == q2:
                total += n0 * NOISE(t2 - t1)
            corr[i, j] = gain[q1] * gain[q2] * total
    return gain, corr, index


def converged_taps(taps, jones, delays, gain, corr, index, blocks, remainder):
    """Rows of the butterfly after the given blocks of adaptation, and the
    MSE of each row.

    Along each eigenvector of the tap-input correlation the row moves from
    the centre-tap start towards the MMSE solution at the rate of MDDA
    tracking, GRADIENTS*mu*l per block for eigenvalue l. Along the
    eigenvectors below OUT_OF_BAND of the largest eigenvalue, which no
    gradient moves, the row keeps the fraction remainder of the start.
    """
    centre = (taps - 1) // 2
    symbol_delay = (centre - 1) // 2
    values, vectors = np.linalg.eigh(corr)
    values = np.maximum(values, 0.0)
    inband = values > OUT_OF_BAND * values.max()
    left = np.exp(-GRADIENTS * 2.0 ** -MU_DD * values * blocks)
    rows = np.zeros((2, 2, taps), complex)
    mse = np.zeros(2)
    for p in range(2):
        cross = np.array([gain[q] * np.conj(jones[q, p])
                          * raised_cosine((1 - t) / 2.0 + symbol_delay - delays[p])
                          for q, t in index])
        start = np.array([1.0 if (q == p and t == centre) else 0.0 for q, t in index], complex)
        coeff = vectors.conj().T @ start
        target = np.where(inband, (vectors.conj().T @ cross) / np.where(inband, values, 1.0), 0.0)
        row = vectors @ (target + (np.where(inband, 1.0, remainder) * coeff - target) * left)
        rows[p] = row.reshape(2, taps)
        # MSE against unit-power symbols
        mse[p] = float(np.real(1.0 - 2.0 * np.vdot(row, cross) + np.vdot(row, corr @ row)))
    return rows, mse


def adapt_blocks(build):
    """Blocks of adaptation from the first to the last reading assumed."""
    symbols = SYMBOLS[build]
    first = TRACK_FRAMES * FRAME_SYMBOLS / symbols
    last = (ACQUIRE_SYMBOLS + TRACK_FRAMES * FRAME_SYMBOLS) / symbols + EVALUATIONS * (TAPS[build] + EVAL_CLOCKS)
    return np.geomspace(first, last, ADAPT_STEPS)


# =============================================================================
# Monitor readings
# =============================================================================

def in_band(rows, gain):
    """H0 and H1 of tap sets rows[..., p, q, t]."""
    taps = rows.shape[-1]
    weight = np.arange(taps) - (taps - 1) // 2
    h0 = rows.sum(axis=-1) * gain
    h1 = (rows * weight).sum(axis=-1) * gain
    return h0, h1


def pdl_reading(h0):
    a = np.abs(h0[..., 0, 0]) ** 2 + np.abs(h0[..., 1, 0]) ** 2
    b = np.abs(h0[..., 0, 1]) ** 2 + np.abs(h0[..., 1, 1]) ** 2
    e = np.conj(h0[..., 0, 0]) * h0[..., 0, 1] + np.conj(h0[..., 1, 0]) * h0[..., 1, 1]
    total = a + b
    spread = np.sqrt((a - b) ** 2 + 4 * np.abs(e) ** 2)
    return 10 * np.log10((total + spread) / (total - spread))


def dgd_reading(h0, h1):
    b00 = h0[..., 1, 1] * h1[..., 0, 0] - h0[..., 0, 1] * h1[..., 1, 0]
    b01 = h0[..., 1, 1] * h1[..., 0, 1] - h0[..., 0, 1] * h1[..., 1, 1]
    b10 = h0[..., 0, 0] * h1[..., 1, 0] - h0[..., 1, 0] * h1[..., 0, 0]
    b11 = h0[..., 0, 0] * h1[..., 1, 1] - h0[..., 1, 0] * h1[..., 0, 1]
    d = (b00 - b11) ** 2 + 4 * b01 * b10
    det = h0[..., 0, 0] * h0[..., 1, 1] - h0[..., 0, 1] * h0[..., 1, 0]
    return 0.5 * np.sqrt(np.abs(d)) / np.abs(det)


def pdl_bound(reading_db):
    """Error of L and the table in dB at a reading."""
    gap = math.tanh(reading_db * math.log(10) / 20)
    slope = (10 / math.log(10)) * 2 * gap * math.log(2) / 64 / max(1e-9, 1 - gap * gap)
    return slope * 3 * LOG_ERROR + 0.05


# =============================================================================
# Decisions and short estimate of the MDDA error
# =============================================================================

LEVEL_COUNT = {4: 2, 16: 4, 64: 8}
ENERGY = {4: 2, 16: 10, 64: 42}
TEST_PHASES = (np.arange(32) - 16) * np.pi / 64
PHASE_COS = np.round(64 * np.cos(TEST_PHASES))
PHASE_SIN = np.round(64 * np.sin(TEST_PHASES))


def rnd(value, bits):
    return np.floor(value / 2.0 ** bits + 0.5)


def symbols_of(points, rng, shape):
    count = LEVEL_COUNT[points]
    scale = 1.0 / math.sqrt(ENERGY[points])
    return ((2 * rng.integers(0, count, shape) - count + 1) * scale
            + 1j * (2 * rng.integers(0, count, shape) - count + 1) * scale)


def distance_table(points):
    """DT_f of the carrier recovery over the 8-bit range."""
    count = LEVEL_COUNT[points]
    levels = (2 * np.arange(count) - count + 1) * 16 / math.sqrt(ENERGY[points])
    values = np.arange(-128, 128)
    return np.minimum(255, np.round(np.min((values[:, None] - levels[None, :]) ** 2, axis=1)))


def test_phase_distances(x, table):
    """Y_i of every test phase and D_i for symbols x of the 12-bit scale."""
    xq_re = np.clip(rnd(x.real, 3), -128, 127)[..., None]
    xq_im = np.clip(rnd(x.imag, 3), -128, 127)[..., None]
    y_re = np.clip(rnd(xq_re * PHASE_COS + xq_im * PHASE_SIN, 6), -128, 127)
    y_im = np.clip(rnd(xq_im * PHASE_COS - xq_re * PHASE_SIN, 6), -128, 127)
    distance = table[(y_re + 128).astype(int)] + table[(y_im + 128).astype(int)]
    return y_re, y_im, distance


def dd_statistics(points, mse, symbols, seed):
    """MSE of the MDDA error and the part of the noise that its reference
    follows, per polarization, at the output MSE of each row.

    The butterfly outputs of a block are the symbols with Gaussian noise of
    the row's MSE, at a carrier phase spread over one test-phase step. The
    short estimate takes the test phase of the least distance over the 2*S
    symbols of the block, and the error of the four selected symbols is
    c*exp(j*phi_s) - X with the tentative decisions c at that phase. The
    reference c*exp(j*phi_s) is split into a*d + b*n + rest (d the symbol,
    n the noise): b is the fraction of the noise that the decisions and the
    short estimate follow.
    """
    rng = np.random.default_rng(seed)
    table = distance_table(points)
    count = LEVEL_COUNT[points]
    levels = (2 * np.arange(count) - count + 1) / math.sqrt(ENERGY[points])
    table_cos = np.round(128 * levels[:, None] * np.cos(TEST_PHASES)[None, :])
    table_sin = np.round(128 * levels[:, None] * np.sin(TEST_PHASES)[None, :])
    half_step = math.pi / 128
    phase = rng.uniform(-half_step, half_step, (DD_BLOCKS, 1, 1))
    sent = symbols_of(points, rng, (DD_BLOCKS, 2, symbols)) * np.exp(1j * phase)
    sigma = np.sqrt(np.asarray(mse) / 2.0)[None, :, None]
    noise = sigma * (rng.standard_normal(sent.shape) + 1j * rng.standard_normal(sent.shape))
    x = np.round(128 * (sent + noise))
    y_re, y_im, distance = test_phase_distances(x, table)
    short = np.argmin(distance.sum(axis=(1, 2)), axis=1)[:, None, None]
    chosen = np.arange(0, symbols, symbols // GRADIENTS)

    def level_index(value):
        return np.clip(np.floor((value * math.sqrt(ENERGY[points]) / 16 + count) / 2), 0,
                       count - 1).astype(int)

    n_re = level_index(np.take_along_axis(y_re[:, :, chosen], short[..., None], 3)[..., 0])
    n_im = level_index(np.take_along_axis(y_im[:, :, chosen], short[..., None], 3)[..., 0])
    reference = (table_cos[n_re, short] - table_sin[n_im, short]
                 + 1j * (table_sin[n_re, short] + table_cos[n_im, short])) / 128
    error = reference - x[:, :, chosen] / 128
    sent = sent[:, :, chosen]
    noise = noise[:, :, chosen]
    error_mse = np.mean(np.abs(error) ** 2, axis=(0, 2))
    follow = np.mean(reference * np.conj(noise), axis=(0, 2)) / np.mean(np.abs(noise) ** 2, axis=(0, 2))
    signal = np.mean(reference * np.conj(sent), axis=(0, 2)) / np.mean(np.abs(sent) ** 2, axis=(0, 2))
    return error_mse, follow, signal


# =============================================================================
# Weight error of the delayed update
# =============================================================================

def loop_autocovariance(gain, lags):
    """Autocovariance at the given lags of v[k+1] = v[k] - gain*v[k-D] + u[k]
    with unit-variance u, from the Yule-Walker equations of that AR process."""
    order = LOOP_DELAY + 1
    if gain < 1e-6:
        return np.array([(1 - gain) ** lag / (gain * (2 - gain)) for lag in lags])
    coeff = np.zeros(order + 1)
    coeff[1] = 1.0
    coeff[order] -= gain
    system = np.eye(order + 1)
    for k in range(order + 1):
        for j in range(1, order + 1):
            system[k, abs(k - j)] -= coeff[j]
    right = np.zeros(order + 1)
    right[0] = 1.0
    values = list(np.linalg.solve(system, right))
    for k in range(order + 1, max(lags) + 1):
        values.append(values[k - 1] - gain * values[k - order])
    return np.array([values[lag] for lag in lags])


def weight_error_factors(values, taps, follow):
    """Square roots of the covariance of each mode over the evaluations,
    per unit of the gradient MSE, and the misadjustment of the row.

    Mode i of the correlation (eigenvalue l) moves by the gain
    a = GRADIENTS*mu*l*(1 - b) per block, b the part of the noise that the
    reference follows, and takes GRADIENTS*mu^2*J*l of gradient noise per
    block.
    """
    mu = 2.0 ** -MU_DD
    period = taps + EVAL_CLOCKS
    lags = [m * period for m in range(EVALUATIONS)]
    roots = []
    excess = 0.0
    for value in np.maximum(values, 0.0):
        gain = GRADIENTS * mu * value * (1 - follow)
        scale = GRADIENTS * mu * mu * value
        cov = loop_autocovariance(gain, lags) * scale if value > 0 else np.zeros(EVALUATIONS)
        excess += value * cov[0]
        matrix = cov[np.abs(np.subtract.outer(np.arange(EVALUATIONS), np.arange(EVALUATIONS)))]
        eig_values, eig_vectors = np.linalg.eigh(matrix)
        roots.append(eig_vectors * np.sqrt(np.maximum(eig_values, 0.0)))
    return np.array(roots), excess


def mean_readings(kind, rows_set, gain, vectors, roots, gradient_mse, rng):
    """Quantiles of the mean over the evaluations of the reading of each
    tap set in rows_set, with the same draws of the weight error."""
    taps = rows_set[0].shape[-1]
    size = 2 * taps
    means = [[] for _ in rows_set]
    for _ in range(NOISE_DRAWS // DRAW_CHUNK):
        shape = (DRAW_CHUNK, 2, size, EVALUATIONS)
        white = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / math.sqrt(2.0)
        modes = np.einsum("pimn,dpin->dpim", roots, white)
        modes *= np.sqrt(gradient_mse)[None, :, None, None]
        error = np.einsum("ki,dpin->dnpk", vectors, modes).reshape(DRAW_CHUNK, EVALUATIONS, 2, 2, taps)
        error += COEF_STEP * (rng.uniform(-0.5, 0.5, error.shape) + 1j * rng.uniform(-0.5, 0.5, error.shape))
        for k, rows in enumerate(rows_set):
            h0, h1 = in_band(rows + error, gain)
            reading = pdl_reading(h0) if kind == "pdl" else dgd_reading(h0, h1)
            means[k].append(reading.mean(axis=1))
    return [np.quantile(np.concatenate(m), QUANTILES) for m in means]


def readings(build, points, jones, delays, snr_db, kind, seed):
    """Range of the mean reading over the adaptation assumptions. The
    gradient noise is taken at the largest MSE of the assumed rows."""
    taps = TAPS[build]
    n0 = 10 ** (-snr_db / 10)
    gain, corr, index = tap_correlation(taps, jones, delays, n0)
    values, vectors = np.linalg.eigh(corr)
    rows_set = []
    mse_most = np.zeros(2)
    for blocks in adapt_blocks(build):
        for remainder in (0.0, 1.0):
            rows, mse = converged_taps(taps, jones, delays, gain, corr, index, blocks, remainder)
            rows_set.append(rows)
            mse_most = np.maximum(mse_most, mse)

    # Output MSE with the misadjustment, the MDDA error and the scale of
    # each row at the fixed point of the decision-directed update
    output_mse = mse_most.copy()
    for _ in range(2):
        error_mse, follow, signal = dd_statistics(points, output_mse, SYMBOLS[build], seed)
        ratio = error_mse / output_mse
        excess = np.zeros(2)
        root_set = []
        for p in range(2):
            roots, excess[p] = weight_error_factors(values, taps, follow[p].real)
            root_set.append(roots)
        output_mse = mse_most / (1 - ratio * excess)
    gradient_mse = ratio * output_mse
    scale = np.abs((signal - follow) / (1 - follow))
    rows_set = [rows * scale[:, None, None] for rows in rows_set]
    roots = np.array(root_set)

    rng = np.random.default_rng(seed)
    ranges = mean_readings(kind, rows_set, gain, vectors, roots, gradient_mse, rng)
    return min(r[0] for r in ranges), max(r[1] for r in ranges)


# =============================================================================
# SNR
# =============================================================================

# Level step A_f of the demapper and the largest level index N
LEVEL_STEP = {4: 91.0, 16: 40.0, 64: 20.0}
TOP_LEVEL = {4: 1, 16: 3, 64: 7}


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


def monitor_log(value):
    """L of the monitors in 1/64 octave, for positive integers."""
    value = np.asarray(value, dtype=np.int64)
    top = np.frompyfunc(lambda v: int(v).bit_length() - 1, 1, 1)(value).astype(np.int64)
    mantissa = np.where(top >= 6, value >> np.maximum(top - 6, 0), value << np.maximum(6 - top, 0)) & 63
    table = np.round(64 * np.log2(1 + np.arange(64) / 64))
    return 64 * top + table[mantissa]


def input_samples(points, snr_db, symbols, rng):
    """T/2 samples of the emulator on an identity channel, both polarizations.

    The symbols pass a raised-cosine pulse, so the even samples hold the
    symbols and the odd ones 1 - ROLLOFF/4 of their power, the noise is
    white noise through a root-raised-cosine filter, and the samples are
    scaled to a mean power of 1024 and quantized in steps of 1.
    """
    n0 = 10 ** (-snr_db / 10)
    half = raised_cosine(0.5 + np.arange(-SPAN, SPAN + 1))
    shaping = np.array([root_raised_cosine(0.5 * (j - 2 * SPAN)) for j in range(4 * SPAN + 1)])
    shaping /= math.sqrt(np.sum(shaping ** 2))
    sent = symbols_of(points, rng, (2, symbols))
    samples = np.zeros((2, 2 * symbols), complex)
    samples[:, 0::2] = sent
    for p in range(2):
        samples[p, 1::2] = np.convolve(sent[p], half, mode="full")[SPAN:SPAN + symbols]
        white = rng.standard_normal(2 * symbols + 4 * SPAN) + 1j * rng.standard_normal(2 * symbols + 4 * SPAN)
        samples[p] += math.sqrt(n0 / 2) * np.convolve(white, shaping, mode="valid")
    scale = 32 / math.sqrt((1 + np.sum(half ** 2)) / 2 + n0)
    return (np.clip(np.floor(samples.real * scale + 0.5), -128, 127)
            + 1j * np.clip(np.floor(samples.imag * scale + 0.5), -128, 127))


def agc_output(x, symbols):
    """R of every sample with the AGC of each polarization at its reset
    settings: the gain G = floor(GA/256) scales by rnd(G*2047, 8)/2048, a
    window of 2^WINDOW blocks gives P = floor(mean |R|^2), and GA takes
    TARGET - P from the AGC_DELAY-th block after the window."""
    blocks = x.shape[1] // (2 * symbols)
    x = x.reshape(2, blocks, 2 * symbols)
    out = np.zeros_like(x)
    accumulator = np.full(2, 65536)
    pending = []
    power = np.zeros(2)
    count = 0
    for block in range(blocks):
        while pending and pending[0][0] <= block:
            accumulator = np.clip(accumulator + pending.pop(0)[1], 0, 2 ** 20 - 1)
        scale = np.floor(((accumulator // 256) * 2047 + 128) / 256)[:, None]
        out[:, block] = (np.clip(rnd(x[:, block].real * scale, 11), -127, 127)
                         + 1j * np.clip(rnd(x[:, block].imag * scale, 11), -127, 127))
        power += np.sum(np.abs(out[:, block]) ** 2, axis=1)
        count += 1
        if count == 2 ** AGC_WINDOW:
            mean = np.floor(power / (2 * symbols * count)).astype(int)
            pending.append((block + 1 + AGC_DELAY, AGC_TARGET - mean))
            power[:] = 0
            count = 0
    return out.reshape(2, -1)


def snr_windows(points, snr_db, symbols, seed):
    """SNR values of consecutive windows before the rounding, and the RMS
    phase error of the carrier recovery.

    The taps are at the identity, so X is four times the even samples of R.
    The carrier recovery takes the test phase of the least window sum over
    2*HALF + 1 groups of four symbols of both polarizations, unwraps it and
    rotates X into Z. The monitor reads symbols 0, S/4, S/2 and 3S/4 of each
    block, decides them against the levels of the demapper and forms the
    code from L of the window sums. The first two windows are left out.
    """
    rng = np.random.default_rng(seed)
    window_blocks = 2 ** SNR_WINDOW
    x = 4 * agc_output(input_samples(points, snr_db, symbols * window_blocks * (SNR_WINDOWS + 2), rng),
                       symbols)[:, 0::2]
    groups = x.reshape(2, -1, 4).transpose(1, 0, 2)
    table = distance_table(points)
    sums = np.concatenate([test_phase_distances(groups[k:k + 32768], table)[2].sum(axis=(1, 2))
                           for k in range(0, len(groups), 32768)])
    window = sum(np.roll(sums, -k, axis=0) for k in range(-BPS_HALF, BPS_HALF + 1))
    estimate = np.argmin(window, axis=1)
    step = np.diff(np.concatenate(([16], estimate)))
    quadrant = np.cumsum((step < -16).astype(int) - (step > 16).astype(int))
    phase = (estimate - 16 + 32 * quadrant) % 128
    cos7 = np.round(2047 * np.cos(phase * np.pi / 64))[:, None, None]
    sin7 = np.round(2047 * np.sin(phase * np.pi / 64))[:, None, None]
    z_re = rnd(groups.real * cos7 + groups.imag * sin7, 11)
    z_im = rnd(groups.imag * cos7 - groups.real * sin7, 11)

    def powers(value):
        step_a = LEVEL_STEP[points]
        index = np.minimum(TOP_LEVEL[points], 2 * np.floor(np.abs(value) / (2 * step_a)) + 1)
        level = np.where(value >= 0, index * step_a, -index * step_a)
        return (value - level) ** 2, level ** 2

    error_re, power_re = powers(z_re)
    error_im, power_im = powers(z_im)
    pick = slice(None) if symbols == 4 else slice(0, 1)
    error = (error_re + error_im)[:, :, pick].sum(axis=2)
    power = (power_re + power_im)[:, :, pick].sum(axis=2)
    per_window = window_blocks * symbols // 4
    error = error.reshape(-1, per_window, 2).sum(axis=1)[2:].astype(np.int64)
    power = power.reshape(-1, per_window, 2).sum(axis=1)[2:].astype(np.int64)
    value = 385 * (monitor_log(power) - monitor_log(error)) / 2048 / 4
    phase_error = ((phase + 64) % 128 - 64) * np.pi / 64
    return value.ravel(), math.sqrt(np.mean(phase_error ** 2))


def snr_rows():
    """Expected reading and bound of a single window per format and build.

    The AGC leaves the readings a tail on the low side, so the bound is
    taken from the quantiles of the simulated readings and not from their
    deviation.
    """
    lines = []
    for name, points in FORMATS:
        snr_db = snr_at_ber(points)
        cells = []
        for build in TAPS:
            runs = [snr_windows(points, snr_db, SYMBOLS[build], 100 * points + run)
                    for run in range(SNR_RUNS)]
            values = np.concatenate([run[0] for run in runs])
            phase_rms = math.sqrt(np.mean([run[1] ** 2 for run in runs]))
            mean = values.mean()
            low, high = np.quantile(values, QUANTILES)
            bound = max(mean - low, high - mean) + SNR_ROUNDING
            cells.append((mean, bound, phase_rms))
        lines.append((name, snr_db, cells))
    return lines


# =============================================================================
# Tables
# =============================================================================

def pdl_rows(build, points, snr_db):
    lines = []
    # The X/Y rows are computed with the loss along Y. Exchanging X and Y
    # maps that channel onto the one with the loss along X and leaves the
    # distribution of the readings unchanged, so they hold for both.
    for axis, name in ((0.0, "X/Y"), (45.0, "45 deg.")):
        for pdl_db in PDL_POINTS:
            low, high = readings(build, points, pdl_jones(pdl_db, axis), (0.0, 0.0), snr_db, "pdl",
                                 int(10 * pdl_db + axis))
            margin = AGC_ERROR_DB if axis == 0.0 else 0.0
            low = max(0.0, low - pdl_bound(low) - margin)
            high = high + pdl_bound(high) + margin
            lines.append((f"PDL {pdl_db:.0f} dB, {name}", math.floor(100 * low) / 100,
                          math.ceil(100 * high) / 100))
    return lines


def dgd_rows(build, points, snr_db):
    lines = []
    for dgd in DGD_POINTS:
        low, high = math.inf, 0.0
        for jones in (np.eye(2, dtype=complex), rotation(math.pi / 4)):
            each = readings(build, points, jones, (dgd / 2, -dgd / 2), snr_db, "dgd",
                            int(100 * dgd))
            low, high = min(low, each[0]), max(high, each[1])
        low = max(0.0, low * (1 - DGD_RATIO_ERROR) - 1 / 256)
        high = high * (1 + DGD_RATIO_ERROR) + 1 / 256
        lines.append((f"DGD {dgd:.2f} symbol", math.floor(1000 * low) / 1000,
                      math.ceil(1000 * high) / 1000))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", choices=sorted(TAPS), action="append",
                        help="build to print (default both)")
    parser.add_argument("--skip", choices=("pdl", "dgd", "snr"), action="append", default=[],
                        help="leave out a monitor")
    args = parser.parse_args()
    for build in args.build or list(TAPS):
        dgd_table = {}
        for name, points in FORMATS:
            snr_db = snr_at_ber(points)
            if "pdl" not in args.skip:
                print(f"{build} build, T = {TAPS[build]}, {name} at Es/N0 {snr_db:.2f} dB, "
                      f"mean of {EVALUATIONS} evaluations", flush=True)
                for channel, low, high in pdl_rows(build, points, snr_db):
                    print(f"  {channel:28s} {low:.2f} to {high:.2f} dB", flush=True)
            if "dgd" not in args.skip:
                for channel, low, high in dgd_rows(build, points, snr_db):
                    old = dgd_table.get(channel, (math.inf, 0.0))
                    dgd_table[channel] = (min(old[0], low), max(old[1], high))
        if dgd_table:
            print(f"{build} build, T = {TAPS[build]}, DGD along the axes and at 45 degrees, "
                  f"every format, mean of {EVALUATIONS} evaluations")
            for channel, (low, high) in dgd_table.items():
                print(f"  {channel:28s} {low:.3f} to {high:.3f} symbol")
    if "snr" not in args.skip:
        for name, snr_db, cells in snr_rows():
            text = ", ".join(f"{build} {mean:.2f} +- {math.ceil(100 * bound) / 100:.2f} dB "
                             f"(carrier phase error {math.degrees(phase):.2f} degrees RMS)"
                             for build, (mean, bound, phase) in zip(TAPS, cells))
            print(f"{name} at Es/N0 {snr_db:.2f} dB, one window of 2^{SNR_WINDOW} blocks: {text}")


if __name__ == "__main__":
    main()
