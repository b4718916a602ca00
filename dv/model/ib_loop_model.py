#!/usr/bin/env python3
# =============================================================================
# ib_loop_model.py : floating-point timing and equalizer loops
# =============================================================================
"""Floating-point model of the timing loop and the adaptive equalizer.

The timing loop measures the Godard clock tone of every overlap-save block,
filters the phase error with a proportional-integral loop and moves an NCO
that places the symbols on the sample stream. The equalizer is a 2x2
half-symbol-spaced butterfly adapted by CMA and then by the radius-directed
error, delayed and decimated as the architecture states, with leakage and
singularity recovery. The phase search is a float blind phase search.

The model sets the bounds that the fixed-point chain is held to: the SNR
after convergence and the convergence time in words. Gains use the register
fields at their register meaning, in the normalizations given with each loop
below, so that the model runs at the same settings as the design.
"""

import argparse
import json
import math
import sys
from dataclasses import dataclass, asdict
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel  # noqa: E402

SPS = channel.SPS
BAUD = channel.BAUD
NPOL = 2
LEVELS = np.array([-3.0, -1.0, 1.0, 3.0])
ES_16QAM = 10.0
RDE_R2 = (2.0, 10.0, 18.0)
CMA_R2 = 13.2
SINC_HALF = 48


# -----------------------------------------------------------------------------
# Channel with DGD and jitter
# -----------------------------------------------------------------------------
def dgd_jones(f_norm, dgd_sym, theta_deg, phi_deg, axis_deg):
    """Jones matrices per frequency: rotation, DGD on rotated axes, rotation.

    f_norm is in cycles per symbol and dgd_sym in symbol periods. The fast
    axis is launched at axis_deg to the X polarization.
    """
    out = channel.jones(theta_deg, phi_deg)
    axes = channel.jones(axis_deg, 0.0)
    half = np.pi * f_norm * dgd_sym
    diag = np.stack([np.exp(-1j * half), np.exp(1j * half)])
    m = np.einsum("ij,jf,jk->fik", out, diag, axes.conj().T)
    return m


def make_channel(n=64, words=400, seed=1, snr=None, theta=0.0, phi=0.0, dgd_sym=0.0,
                 dgd_axis=22.5, ppm=0.0, jitter_ui=0.0, sj_ui=0.0, sj_period=0.0,
                 phase=0.3, backoff=12.0, disp=0.0, cfo=0.0, linewidth=0.0, rolloff=0.1,
                 carrier_deg=0.0):
    """ADC codes (words, 4, P) of a periodic DP-16QAM block.

    Sample j is taken at ((j + phase) / SPS) (1 + ppm 1e-6) symbol periods plus
    white jitter of jitter_ui RMS and a sinusoidal jitter of sj_ui amplitude
    and sj_period samples. Everything else follows the channel generator.
    """
    rng = np.random.default_rng(seed)
    p = n // 2
    samples = words * p
    span = samples / SPS * (1 + abs(ppm) * 1e-6) + 4
    count = 2 * (int(math.ceil(span)) // 2 + 8)
    bits = channel.random_bits(rng, count)
    points = channel.qam16_gray(bits)

    # Shaping, dispersion and DGD on a fine periodic grid
    over = channel.FINE_OVERSAMPLING
    bins = count * over
    f_norm = np.fft.fftfreq(bins) * over
    spectrum = np.fft.fft(points.T, axis=1)[:, np.arange(bins) % count]
    shaped = spectrum * channel.rrc_response(f_norm, rolloff) * channel.cd_response(f_norm * BAUD, disp)
    mixed = np.einsum("fik,kf->if", dgd_jones(f_norm, dgd_sym, theta, phi, dgd_axis), shaped)
    fine = np.fft.ifft(mixed, axis=1) * over

    j = np.arange(samples)
    times = (j + phase) / SPS * (1 + ppm * 1e-6)
    if jitter_ui > 0:
        times = times + rng.normal(0.0, jitter_ui, samples)
    if sj_ui > 0 and sj_period > 0:
        times = times + sj_ui * np.sin(2 * np.pi * j / sj_period)
    rx = channel.sample_periodic(fine, times)
    rx = rx * channel.carrier(samples, cfo, linewidth, rng) * np.exp(1j * np.deg2rad(carrier_deg))
    rx = channel.add_noise(rx, snr, rng)
    lanes = np.stack([rx[0].real, rx[0].imag, rx[1].real, rx[1].imag])
    codes, scale = channel.quantize(lanes, backoff)
    adc = codes.reshape(4, words, p).transpose(1, 0, 2)
    params = dict(n=n, words=words, seed=seed, snr=snr, theta=theta, phi=phi, dgd_sym=dgd_sym,
                  dgd_axis=dgd_axis, ppm=ppm, jitter_ui=jitter_ui, sj_ui=sj_ui, sj_period=sj_period,
                  phase=phase, backoff=backoff, disp=disp, cfo=cfo, linewidth=linewidth)
    return dict(adc=adc, bits=bits, points=points, count=count, scale=scale, params=params)


def adc_stream(adc):
    """ADC words (words, 4, P) to complex streams (NPOL, words P)."""
    lanes = adc.transpose(1, 0, 2).reshape(4, -1).astype(float)
    return np.stack([lanes[0] + 1j * lanes[1], lanes[2] + 1j * lanes[3]])


# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
@dataclass
class LoopConfig:
    n: int = 64
    eq_taps: int = 15
    # Timing: register shifts, and the words from a block to its NCO update
    tr_freeze: bool = False
    kp: int = 4
    ki: int = 10
    tr_delay: int = 9
    bin_lo: int = 0
    bin_hi: int = None
    # Equalizer: register fields
    eq_freeze: bool = False
    mode: int = 0
    mu_cma: int = 10
    mu_rde: int = 12
    leak: int = 0
    switch_words: int = 256
    switch_err: float = 1.0
    cma_r2: float = CMA_R2
    rde_r2: tuple = RDE_R2
    sing_k: int = 6
    sing_thr: float = 0.5
    lms_delay: int = 11
    # Step gear from the input power, and the signal power that the switch
    # on the error power needs (R1 - R1 / 4)
    step_gear: bool = True
    sig_floor: float = 7.5
    # Frequency loop: off, or the CFO_CTRL fields (AVG below the build's
    # floor acts as the floor) with the gear after the load
    cfo_loop: bool = False
    cfo_avg: int = 4
    cfo_gain: int = 4
    cfo_gear: bool = True

    @property
    def p(self):
        return self.n // 2

    @property
    def s(self):
        return 7 * self.p // 8

    @property
    def lanes(self):
        return self.s // 7

    @property
    def step_unit(self):
        """Tap step per lane in level units at MU = 0: 2^-6 at N = 64 and
        2^(14 - SHIFT_LMS) times that at the larger sizes, with
        SHIFT_LMS = 13 + ceil(ceil(log2(G_LMS)) / 2)."""
        shift_lms = 13 + math.ceil(math.ceil(math.log2(self.lanes)) / 2)
        return 2.0 ** (-6 + 14 - shift_lms)


# -----------------------------------------------------------------------------
# Timing loop
# -----------------------------------------------------------------------------
def block_tones(x, n, bin_lo=0, bin_hi=None):
    """Clock tone of every overlap-save block (previous and current word)."""
    p = n // 2
    words = x.shape[1] // p
    w = x[:, :words * p].reshape(NPOL, words, p)
    prev = np.concatenate([np.zeros((NPOL, 1, p), complex), w[:, :-1]], axis=1)
    spec = np.fft.fft(np.concatenate([prev, w], axis=2), axis=2)
    k = np.arange(n)
    hi = n - 1 if bin_hi is None else bin_hi
    sel = (k >= bin_lo) & (k <= hi)
    prod = spec[:, :, k] * np.conj(spec[:, :, (k + n // 8) % n])
    return np.sum(prod[:, :, sel], axis=(0, 2))


_TONE_OFFSET = {}


def tone_offset(n):
    """Tone phase, in symbols, of a block whose symbol grid starts on sample 0.

    Measured once per N on a clean channel with a known grid, so the loop
    compares like with like.
    """
    if n not in _TONE_OFFSET:
        p = n // 2
        rng = np.random.default_rng(99)
        points = channel.qam16_gray(channel.random_bits(rng, 2048)).T
        fine = channel.shape_fine(points, 0.1, 0.0)
        x = channel.sample_periodic(fine, np.arange(64 * p) / SPS)
        z = block_tones(x, n)[2:]
        # the grid of block m starts at -(m - 1) P samples, in symbols mod 1
        m = np.arange(2, 64)
        grid = np.mod(-(m - 1) * p / SPS, 1.0)
        measured = -np.angle(z) / (2 * np.pi)
        diff = np.angle(np.mean(np.exp(2j * np.pi * (measured - grid)))) / (2 * np.pi)
        _TONE_OFFSET[n] = diff
    return _TONE_OFFSET[n]


def wrap(v):
    return (v + 0.5) % 1.0 - 0.5


def timing_loop(x, cfg, start_phase=0.0):
    """NCO over the words of x (NPOL, samples).

    The error of block m is the tone phase less the phase that the NCO
    predicts for that block, in symbols. It reaches the NCO tr_delay words
    later, as e 2^-KP on the phase and e 2^-KI into the integrator, which
    holds the drift in symbols per word. Returns the on-time instants of
    every symbol in samples and the per-word traces.
    """
    n, p = cfg.n, cfg.p
    words = x.shape[1] // p
    t0 = SPS
    tones = block_tones(x, n, cfg.bin_lo, cfg.bin_hi)
    offset = tone_offset(n)
    kp = 0.0 if cfg.tr_freeze else 2.0 ** -cfg.kp
    ki = 0.0 if cfg.tr_freeze else 2.0 ** -cfg.ki
    u = start_phase
    integ = 0.0
    pending = [0.0] * cfg.tr_delay
    instants = []
    errors = np.zeros(words)
    drift = np.zeros(words)
    for m in range(words):
        e_in = pending.pop(0) if cfg.tr_delay else None
        # symbols of this word
        period = t0 * (1 + integ / cfg.s)
        while u < (m + 1) * p:
            instants.append(u)
            u += period
        block_start = (m - 1) * p
        predicted = np.mod((u - block_start) / period, 1.0)
        measured = np.mod(-np.angle(tones[m]) / (2 * np.pi) - offset, 1.0)
        e = wrap(measured - predicted) if abs(tones[m]) > 0 else 0.0
        errors[m] = e
        pending.append(e)
        if cfg.tr_delay == 0:
            e_in = pending.pop(0)
        u += kp * e_in * period
        integ += ki * e_in
        drift[m] = integ
    return np.array(instants), dict(error=errors, drift=drift)


def sinc_interpolate(x, positions, half=SINC_HALF, beta=8.6):
    """Kaiser-windowed sinc value of x (NPOL, L) at positions, in chunks."""
    out = np.zeros((x.shape[0], len(positions)), complex)
    offsets = np.arange(-half + 1, half + 1)
    for a in range(0, len(positions), 4096):
        pos = positions[a:a + 4096]
        base = np.floor(pos).astype(np.int64)
        frac = pos - base
        index = base[:, None] + offsets[None, :]
        arg = offsets[None, :] - frac[:, None]
        window = np.i0(beta * np.sqrt(np.clip(1 - (arg / half) ** 2, 0, None))) / np.i0(beta)
        kernel = np.sinc(arg) * window
        ok = (index >= 0) & (index < x.shape[-1])
        samples = np.where(ok[None], x[:, np.clip(index, 0, x.shape[-1] - 1)], 0)
        out[:, a:a + 4096] = np.sum(samples * kernel[None], axis=-1)
    return out


# -----------------------------------------------------------------------------
# Equalizer
# -----------------------------------------------------------------------------
def spike(eq_taps):
    w = np.zeros((4, eq_taps), complex)
    w[0, (eq_taps - 1) // 2] = 1.0
    w[3, (eq_taps - 1) // 2] = 1.0
    return w


def orthogonal_row(w):
    """Y row from the X row: time-reversed conjugate orthogonal."""
    out = w.copy()
    out[2] = -np.conj(w[1, ::-1])
    out[3] = np.conj(w[0, ::-1])
    return out


def row_correlation(w):
    """Largest squared normalized cross-correlation of the X and Y tap rows
    over the lags -L to L, L = (EQ_TAPS - 1) / 2, so that a Y row copying the
    X row some taps later is found as well."""
    taps = w.shape[1]
    half = (taps - 1) // 2
    ex = np.vdot(w[0], w[0]).real + np.vdot(w[1], w[1]).real
    ey = np.vdot(w[2], w[2]).real + np.vdot(w[3], w[3]).real
    best = 0.0
    for lag in range(-half, half + 1):
        x = slice(max(0, -lag), taps - max(0, lag))
        y = slice(max(0, lag), taps - max(0, -lag))
        cross = np.vdot(w[2, y], w[0, x]) + np.vdot(w[3, y], w[1, x])
        best = max(best, abs(cross) ** 2)
    return best / max(ex * ey, 1e-30)


def radius_error(y, r2):
    r2 = np.asarray(r2)
    mag = np.abs(y) ** 2
    target = r2[np.argmin(np.abs(mag[..., None] - r2), axis=-1)]
    return mag - target


def equalizer(u, cfg, taps=None, words=None):
    """Adaptive butterfly on half-symbol streams u (NPOL, 2J), J symbols.

    Output symbol s of word k is stream symbol S k + s - D, formed with the
    tap alignment of the equalizer datapath. Each word, lanes
    (k mod 7) + 7 i, i < G, give the gradient, and the gradient of word k
    moves the taps that filter word k + lms_delay on. The step is
    2^-MU step_unit per lane, leakage takes 2^-LEAK of every tap with each
    update while LEAK is not zero, and the error power follows the unit's
    average of dR^2 / 4 over four lanes with a 1/16 recursion, one per
    polarization. The switch on the error power also needs the signal power
    of both outputs at sig_floor, and the step is raised by the gear of the
    input power, the mean of the first 16 words and then a 1/16 recursion.
    """
    s, t_count = cfg.s, cfg.eq_taps
    c = (t_count - 1) // 2
    d = (t_count - 1) // 4
    total = u.shape[1] // 2
    words = total // s if words is None else words
    pad = 2 * t_count + 2 * s
    up = np.concatenate([np.zeros((NPOL, pad), complex), u], axis=1)
    w = spike(t_count) if taps is None else np.array(taps, complex)
    lanes = cfg.lanes
    state = 1
    queue = []
    err_pow = np.zeros(NPOL)
    sig_pow = np.zeros(NPOL)
    in_pow = 0.0
    age = 0
    cma_words = 0
    y_all = np.zeros((NPOL, words * s), complex)
    trace = dict(mode=np.zeros(words, int), err_pow=np.zeros(words), energy=np.zeros(words),
                 corr=np.zeros(words), gear=np.zeros(words, int), singular=[], cma_met=-1)
    tap_index = np.arange(t_count)
    for k in range(words):
        # Update by the gradient of word k - lms_delay, before word k is filtered
        if len(queue) >= max(cfg.lms_delay, 1):
            step = queue.pop(0)
            updates = not cfg.eq_freeze
            if updates:
                w = w - step
                if cfg.leak:
                    w = w * (1 - 2.0 ** -cfg.leak)
            age = min(age + 1, 64)
            if updates and state == 1:
                cma_words += 1
            met = age == 64 and err_pow.max() < cfg.switch_err and sig_pow.min() >= cfg.sig_floor
            if state == 1 and (met or cma_words >= cfg.switch_words):
                state = 2
                trace["cma_met"] = k
        mode = cfg.mode if cfg.mode in (1, 2) else state

        # Singularity check on the taps that filter this word; the recovery
        # drops the gradients in flight, as the unit discards their words
        rho2 = row_correlation(w)
        trace["corr"][k] = rho2
        if not cfg.eq_freeze and (k + 1) % (1 << cfg.sing_k) == 0 and rho2 > cfg.sing_thr ** 2:
            w = orthogonal_row(w)
            queue = []
            trace["singular"].append(k)
        trace["energy"][k] = float(np.sum(np.abs(w) ** 2))

        n = s * k + np.arange(s) - d
        idx = 2 * n[:, None] + c - tap_index[None, :] + pad          # (S, T)
        ux = up[0, idx]
        uy = up[1, idx]
        y = np.stack([ux @ w[0] + uy @ w[1], ux @ w[2] + uy @ w[3]])  # (2, S)
        y_all[:, k * s:(k + 1) * s] = y

        # Gradient lanes and error
        lane = (k % 7) + 7 * np.arange(lanes)
        yl = y[:, lane]
        if mode == 1:
            err = (np.abs(yl) ** 2 - cfg.cma_r2)
        else:
            err = radius_error(yl, cfg.rde_r2)
        # one average per polarization, and the switch needs both below ERR
        x_err = np.mean(radius_error(yl[:, :4], cfg.rde_r2) ** 2, axis=-1) / 4
        err_pow = err_pow + (x_err - err_pow) / 16
        sig_pow = sig_pow + (np.mean(np.abs(yl[:, :4]) ** 2, axis=-1) - sig_pow) / 16
        trace["err_pow"][k] = err_pow.max()

        # Step gear from the input power of the earlier words, 0 for the first 16
        gear = 0
        if cfg.step_gear and k >= 16:
            gear = 0 if in_pow >= 6.0 else 1 if in_pow >= 3.0 else 2
        trace["gear"][k] = gear
        x_in = np.mean(np.abs(up[:, 2 * n[lane[:4]] + pad]) ** 2)
        in_pow = in_pow + (x_in - in_pow) / min(k + 1, 16)
        trace["mode"][k] = mode
        e = yl * err                                                   # (2, G)
        grad = np.zeros_like(w)
        for o in range(NPOL):
            grad[2 * o] = e[o] @ np.conj(ux[lane])
            grad[2 * o + 1] = e[o] @ np.conj(uy[lane])
        mu = 2.0 ** (gear - (cfg.mu_cma if mode == 1 else cfg.mu_rde)) * cfg.step_unit
        queue.append(mu * grad)
    trace["taps"] = w
    return y_all, trace


# -----------------------------------------------------------------------------
# Phase search and measures
# -----------------------------------------------------------------------------
def slice16(z):
    def dim(v):
        return np.clip(2 * np.floor(v / 2) + 1, -3, 3)
    return dim(z.real) + 1j * dim(z.imag)


def blind_phase(z, window=32, phases=64):
    """Float blind phase search over a quarter circle, centred window."""
    test = np.arange(phases) / phases * (np.pi / 2)
    rot = z[None, :] * np.exp(-1j * test)[:, None]
    dist = np.abs(rot - slice16(rot)) ** 2
    kernel = np.ones(window)
    sums = np.stack([np.convolve(d, kernel, mode="same") for d in dist])
    best = np.argmin(sums, axis=0)
    # unwrap the quarter-circle estimates
    est = np.unwrap(test[best] * 4) / 4
    return z * np.exp(-1j * est)


def frequency_loop(y, cfg, start_word):
    """Feed-forward frequency loop on the equalizer output, word by word.

    From start_word on, the fourth power of the differential product of
    adjacent symbols is summed over intervals of 2^AVG words, and a quarter of
    its angle is the estimate. The first estimate is loaded at gain 1 and the
    later ones are tracked with the shift GAIN, or during the gear with the
    bit length of the update count, each applied from the second interval
    after it was formed. Returns the derotated stream and the frequency of
    every word in turns per symbol.
    """
    s = cfg.s
    words = y.shape[1] // s
    avg = cfg.cfo_avg
    while avg < 5 or s * 2**avg < 6144:
        avg += 1
    length = 2**avg
    out = y.copy()
    freqs = np.zeros(words)
    freq = 0.0
    phase = 0.0
    mode = "hold"
    acc = 0.0
    position = 0
    ready = None
    target = None
    count = None
    k_sym = np.arange(s)
    for k in range(words):
        part = slice(k * s, (k + 1) * s)
        if k == start_word:
            mode, acc, position, ready, target, count = "load", 0.0, 0, None, None, None
        if position == 0 and target is not None:
            freq = target(freq)
            target = None
        out[:, part] = y[:, part] * np.exp(-2j * np.pi * (phase + freq * k_sym))
        phase = (phase + freq * s) % 1.0
        freqs[k] = freq
        if mode == "hold":
            continue
        seg = y[:, part]
        acc += np.sum((seg[:, 1:] * np.conj(seg[:, :-1])) ** 4)
        position += 1
        if position < length:
            continue
        if ready is not None and mode == "load":
            target = (lambda value: lambda f: value)(ready)
            mode = "track"
            count = 0 if cfg.cfo_gear and cfg.cfo_gain >= 2 else None
        elif ready is not None:
            shift = cfg.cfo_gain
            if count is not None:
                count += 1
                shift = min(count.bit_length(), cfg.cfo_gain)
                if shift >= cfg.cfo_gain:
                    count = None
            target = (lambda step: lambda f: f + step)((ready - freq) / 2**shift)
        ready = np.angle(acc) / (2 * np.pi) / 4
        acc = 0.0
        position = 0
    return out, freqs


def normalize_gain(z):
    """Scale a stream so that its mean power is that of 16-QAM."""
    return z * np.sqrt(ES_16QAM / max(np.mean(np.abs(z) ** 2), 1e-30))


def dd_snr(z):
    """Decision-directed Es/N0 of symbols in level units, dB."""
    err = np.abs(z - slice16(z)) ** 2
    return 10 * np.log10(ES_16QAM / max(np.mean(err), 1e-30))


def windowed_snr(z, s, window_words):
    """Decision-directed SNR per window of window_words words, both pols."""
    span = s * window_words
    count = z.shape[1] // span
    out = np.zeros(count)
    for i in range(count):
        seg = z[:, i * span:(i + 1) * span]
        err = np.mean(np.abs(seg - slice16(seg)) ** 2)
        out[i] = 10 * np.log10(ES_16QAM / max(err, 1e-30))
    return out


def convergence(trace_db, window_words, margin_db=0.5, tail=0.25):
    """First word at which two windows in a row are within margin of the final SNR.

    The final SNR is the mean of the last quarter of the windows. Two windows
    in a row, rather than every later window, keep a single window dipped by
    jitter or noise from moving the result.
    """
    count = len(trace_db)
    final = float(np.mean(trace_db[int(count * (1 - tail)):]))
    ok = trace_db >= final - margin_db
    for i in range(count - 1):
        if ok[i] and ok[i + 1]:
            return final, i * window_words
    return final, count * window_words


# -----------------------------------------------------------------------------
# Chain
# -----------------------------------------------------------------------------
def run(x, cfg, window_words=32, start_phase=0.0, timing=True, input_power=ES_16QAM, taps=None):
    """Timing loop, equalizer and phase search on streams x (NPOL, samples).

    input_power is the mean squared magnitude of the equalizer input in
    squared level units (64 per level on the unit's input scale), which sets
    the effective step of the equalizer. taps (4, EQ_TAPS) complex, 1.0 per
    Q2.14 unit, replace the centre spike as the starting taps.
    """
    x = x * np.sqrt(input_power / np.mean(np.abs(x) ** 2))
    if timing:
        instants, tr = timing_loop(x, cfg, start_phase)
    else:
        count = int(x.shape[1] / SPS) - 2
        instants, tr = start_phase + np.arange(count) * SPS, {}
    instants = instants[instants + SPS / 2 < x.shape[1] - SINC_HALF]
    pos = np.stack([instants, instants + SPS / 2], axis=-1).reshape(-1)
    u = sinc_interpolate(x, pos)
    y, eq = equalizer(u, cfg, taps=taps)
    freqs = None
    if cfg.cfo_loop:
        # The averaging starts with separated outputs, taken at the switch
        start = eq["cma_met"] if eq["cma_met"] >= 0 else y.shape[1] // cfg.s
        y, freqs = frequency_loop(y, cfg, start)
    z = np.stack([blind_phase(normalize_gain(y[p])) for p in range(NPOL)])
    snr_trace = windowed_snr(z, cfg.s, window_words)
    final, words = convergence(snr_trace, window_words)
    return dict(z=z, y=y, tr=tr, eq=eq, snr_trace=snr_trace, snr_final=final,
                converge_words=words, instants=instants, freqs=freqs)


def summary(result, s=28):
    eq = result["eq"]
    out = dict(snr_final_db=round(result["snr_final"], 2), converge_words=int(result["converge_words"]),
               singular=len(eq["singular"]), final_corr=round(float(eq["corr"][-1]), 4),
               tap_energy=round(float(eq["energy"][-1]), 3))
    if result.get("freqs") is not None:
        out["cfo_final_hz"] = round(float(result["freqs"][-1]) * BAUD)
    if result["tr"]:
        out["tr_drift_ppm"] = round(float(result["tr"]["drift"][-1]) / s * 1e6, 1)
        out["tr_error_rms"] = round(float(np.sqrt(np.mean(result["tr"]["error"][-200:] ** 2))), 4)
    return out


# -----------------------------------------------------------------------------
# Study
# -----------------------------------------------------------------------------
STUDY_CASES = [
    dict(theta=0.0, phi=0.0),
    dict(theta=30.0, phi=20.0),
    dict(theta=45.0, phi=45.0),
    dict(theta=60.0, phi=-30.0),
    dict(theta=90.0, phi=0.0),
    dict(theta=30.0, phi=20.0, dgd_sym=1.0),
    dict(theta=30.0, phi=10.0, ppm=100.0, jitter_ui=0.01),
    dict(theta=30.0, phi=10.0, ppm=-100.0, jitter_ui=0.01),
]


def study(out, n=64, words=3000, snr=20.0, settings=None):
    """Float chain over the case grid, at the register defaults and at the
    settings of the top-level tests, one table row per case."""
    rows = []
    configs = settings or dict(
        defaults=LoopConfig(n=n),
        tests=LoopConfig(n=n, bin_lo=25, bin_hi=31, mu_cma=9, mu_rde=11, switch_err=0.0))
    for case in STUDY_CASES:
        chan = make_channel(n=n, words=words, seed=1, snr=snr, phase=0.3, **case)
        x = adc_stream(chan["adc"])
        for name, cfg in configs.items():
            r = summary(run(x, cfg), cfg.s)
            rows.append(dict(case=case, settings=name, **r))
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "loop_study.json").write_text(json.dumps(rows, indent=2))
    with open(out / "loop_study.txt", "w") as f:
        f.write(f"{'case':44s} {'settings':9s} {'SNR dB':>7s} {'words':>6s} {'sing':>5s} {'drift ppm':>9s}\n")
        for r in rows:
            case = " ".join(f"{k}={v}" for k, v in r["case"].items())
            f.write(f"{case:44s} {r['settings']:9s} {r['snr_final_db']:7.2f} {r['converge_words']:6d} "
                    f"{r['singular']:5d} {r.get('tr_drift_ppm', 0.0):9.1f}\n")
    print((out / "loop_study.txt").read_text())


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main(argv=None):
    parser = argparse.ArgumentParser(description="float timing and equalizer loops")
    parser.add_argument("--study", help="run the case grid and write its table to this folder")
    parser.add_argument("--n", type=int, default=64)
    parser.add_argument("--words", type=int, default=1500)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--snr", type=float, default=20.0)
    parser.add_argument("--theta", type=float, default=0.0)
    parser.add_argument("--phi", type=float, default=0.0)
    parser.add_argument("--dgd", type=float, default=0.0, help="DGD, symbol periods")
    parser.add_argument("--ppm", type=float, default=0.0)
    parser.add_argument("--jitter", type=float, default=0.0, help="white jitter, UI RMS")
    parser.add_argument("--phase", type=float, default=0.3)
    parser.add_argument("--set", nargs="*", default=[], help="integer LoopConfig fields, NAME=VALUE")
    parser.add_argument("--json", help="write the summary here")
    args = parser.parse_args(argv)
    if args.study:
        study(args.study, n=args.n, words=max(args.words, 3000), snr=args.snr)
        return
    cfg = LoopConfig(n=args.n)
    for item in args.set:
        key, value = item.split("=", 1)
        setattr(cfg, key, int(value))
    chan = make_channel(n=args.n, words=args.words, seed=args.seed, snr=args.snr, theta=args.theta,
                        phi=args.phi, dgd_sym=args.dgd, ppm=args.ppm, jitter_ui=args.jitter,
                        phase=args.phase)
    result = run(adc_stream(chan["adc"]), cfg)
    out = summary(result, cfg.s)
    print(json.dumps(out))
    if args.json:
        Path(args.json).write_text(json.dumps(dict(params=chan["params"], config=asdict(cfg), result=out),
                                              indent=2, default=str))


if __name__ == "__main__":
    main()
