# =============================================================================
# ib_sym_model.py : symbol path models and the floating-point chain
# =============================================================================
"""Models of ib_tr, ib_eq, ib_cfo, ib_cpr and ib_demap, and of the full chain.

The fixed-point models are bit-exact to their unit specifications for the
functions of this revision, with the loops preset and held:

  ib_tr     NCO load and symbol positions, Farrow arithmetic, gearbox
            emission, overflow drops and clip counts
  ib_eq     butterfly with loaded taps, rounding, saturation, clip counts
  ib_cfo    NCO phase per symbol, sine table, derotation, clip counts
  ib_cpr    coarse and fine search per segment, unwrap, slip candidates,
            derotation, bypass, clip counts
  ib_demap  plain and differential LLRs at the DM_SCALE scale, swap

The timing detector tone, the adaptive updates and the SNR-driven scale are
not modelled. Streams are int64 arrays, one row per polarization and the
symbol index last, counted from the first valid word after the datapath
reset.

The floating-point chain is held to tolerances only. It takes the same front
end output and CDC coefficients, interpolates band-limited at the exact NCO
instants, applies the same equalizer taps and NCO frequency, estimates the
phase from the transmitted symbols over the search window, and forms max-log
LLRs without rounding.
"""

import math
from dataclasses import dataclass, field

import numpy as np

import ib_model

NPOL = 2
WE = 10
W_INTERP = 8
W_SYM = 10
W_LLR = 6
W_TAP = 16
W_TAP_OP = 10

# The grid unit keeps 8.5 dB of headroom above the outer level at any W_SYM
LOG2_SYM_UNIT = W_SYM - 4
SYM_UNIT = 1 << LOG2_SYM_UNIT
LOG2_IN_UNIT = W_INTERP - 4
TAP_ONE = 1 << (W_TAP - 2)

# -----------------------------------------------------------------------------
# Fixed point
# -----------------------------------------------------------------------------
def rs(x, k):
    """round_shift: add 2^(k-1), shift right arithmetically by k."""
    x = np.asarray(x, dtype=np.int64)
    return (x + (np.int64(1) << (k - 1))) >> k if k > 0 else x


def sat(x, width):
    """Clip to the width-bit range, with the mask of clipped values."""
    x = np.asarray(x, dtype=np.int64)
    hi = (1 << (width - 1)) - 1
    lo = -(1 << (width - 1))
    return np.clip(x, lo, hi), (x > hi) | (x < lo)


def round_half_up(v):
    return np.floor(np.asarray(v, dtype=float) + 0.5).astype(np.int64)


# -----------------------------------------------------------------------------
# Timing recovery
# -----------------------------------------------------------------------------
TR_TAPS = 16
TR_MU_BITS = 8
TR_DELAY = 9
TR_COEF_FRAC = 8
TR_FRAC_V = 3
TR_COEF = np.array([
    [-4, 6, -9, 13, -19, 29, -52, 162],
    [0, -1, 1, -3, 5, -11, 34, -323],
    [15, -24, 36, -53, 78, -121, 213, -139],
    [-1, 3, -6, 11, -21, 46, -137, 272],
], dtype=np.int64)
TR_DEFAULT_PERIOD = 0x12492492


def farrow(x, mu):
    """Interpolants of windows x (..., 16) at codes mu (...), W_INTERP-bit, with clip mask.

    The interpolant keeps the range of the WE-bit input and drops its low bits.
    """
    x = np.asarray(x, dtype=np.int64)
    even = x[..., :8] + x[..., 15:7:-1]
    odd = x[..., :8] - x[..., 15:7:-1]
    v = [rs((even if p % 2 == 0 else odd) @ TR_COEF[p], TR_COEF_FRAC - TR_FRAC_V) for p in range(4)]
    m = np.asarray(mu, dtype=np.int64) - 128
    a = v[3]
    for p in (2, 1, 0):
        a = rs(a * m, 8) + v[p]
    return sat(rs(a, TR_FRAC_V + WE - W_INTERP), W_INTERP)


@dataclass
class TimingResult:
    re: np.ndarray          # (NPOL, symbols, 2) on time and half a symbol later
    im: np.ndarray
    source: np.ndarray      # input word that yielded each symbol
    counts: np.ndarray      # symbols per input word
    positions: np.ndarray   # on-time instant of each symbol, in samples of the stream
    clips: np.ndarray       # clipped components per symbol, both polarizations


class Timing:
    """ib_tr with the NCO preset and held."""

    def __init__(self, build, period=TR_DEFAULT_PERIOD, phase=0):
        self.b = build
        self.lanes = build.s + 2
        self.backlog = build.s + 3
        self.queue = 2 * build.s + 3
        self.period_min = -(-(build.p << 28) // self.lanes)
        self.period_max = (build.p << 28) // (build.s - 2)
        self.period = min(max(int(period), self.period_min), self.period_max)
        self.phase = int(phase) & 0xFFFFFFFF

    def run(self, re, im):
        """CDC output words (words, NPOL, P) to the symbol stream."""
        b = self.b
        p = b.p
        re = np.asarray(re, dtype=np.int64)
        im = np.asarray(im, dtype=np.int64)
        words = re.shape[0]
        u = self.phase + (1 << (31 - TR_MU_BITS))
        step = 16 * self.period
        lane = np.arange(self.lanes + 1, dtype=np.int64)
        out_re, out_im, source, counts, positions, clips = [], [], [], [], [], []
        zero = np.zeros((NPOL, p), dtype=np.int64)
        for m in range(words):
            hist_re = np.concatenate([re[m - 1] if m else zero, re[m]], axis=-1)
            hist_im = np.concatenate([im[m - 1] if m else zero, im[m]], axis=-1)
            r = u + lane * step - (p << 32)
            c = int(np.count_nonzero(r < 0))
            assert np.all(r[:c] < 0) and c <= self.lanes
            counts.append(c)
            u = int(r[c])
            if c == 0:
                continue
            inst = np.stack([r[:c], r[:c] + 8 * self.period], axis=-1)     # (c, 2)
            n = (inst >> 32) + p
            mu = (inst >> (32 - TR_MU_BITS)) & ((1 << TR_MU_BITS) - 1)
            index = n[..., None] + p - TR_DELAY - 7 + np.arange(TR_TAPS)   # (c, 2, 16)
            yr, hr = farrow(hist_re[:, index], mu)
            yi, hi = farrow(hist_im[:, index], mu)
            out_re.append(yr)
            out_im.append(yi)
            clips.append(hr.sum(axis=(0, 2)) + hi.sum(axis=(0, 2)))
            source.extend([m] * c)
            positions.extend(m * p - TR_DELAY + (r[:c] + (p << 32)) / 2.0**32)
        return TimingResult(np.concatenate(out_re, axis=1), np.concatenate(out_im, axis=1),
                            np.array(source), np.array(counts), np.array(positions),
                            np.concatenate(clips))

    def exact_positions(self, count):
        """Instants of the first count symbols at the register phase, unrounded."""
        j = np.arange(count)
        return -TR_DELAY + self.phase / 2.0**32 + j * self.period / 2.0**28

    def gearbox(self, counts, valid=None):
        """Emission per clock. valid is the input pattern per clock, None for full duty.

        Returns the stream index of the symbols kept, the output word per kept
        symbol, the clock of each output word counted from the clock of the
        first word, and the drop total.
        """
        s = self.b.s
        held = 0
        taken = 0
        kept = []
        emit_clock = []
        drops = 0
        word = 0
        clock = 0
        pattern = iter(valid) if valid is not None else None
        while word < len(counts) or held >= s:
            if pattern is None:
                arriving = word < len(counts)
            else:
                arriving = next(pattern, True) and word < len(counts)
            c = int(counts[word]) if arriving else 0
            a = min(c, self.queue - held)
            if arriving:
                kept.extend(range(taken, taken + a))
                drops += c - a
                taken += c
                word += 1
            total = held + a
            if total >= s:
                emit_clock.append(clock)
                held = total - s
            else:
                held = total
            clock += 1
        emitted = len(emit_clock) * s
        return np.array(kept[:emitted], dtype=np.int64), np.array(emit_clock), drops


# -----------------------------------------------------------------------------
# Equalizer
# -----------------------------------------------------------------------------
def spike_taps(eq_taps):
    taps = np.zeros((4, eq_taps, 2), dtype=np.int64)
    c = (eq_taps - 1) // 2
    taps[0, c, 0] = TAP_ONE
    taps[3, c, 0] = TAP_ONE
    return taps


def eq_delay(eq_taps):
    return (eq_taps - 1) // 4


def tap_operand(taps, tap_bits=W_TAP_OP):
    """Stored W_TAP-bit taps to the filter operand of tap_bits bits, range kept."""
    taps = np.asarray(taps, dtype=np.int64)
    drop = W_TAP - tap_bits
    if drop <= 0:
        return taps
    operand, _ = sat(rs(taps, drop), tap_bits)
    return operand


def eq_shift(tap_bits=W_TAP_OP, in_bits=W_INTERP):
    """Output shift of the butterfly sum: operand fraction less the gain to the grid."""
    return (tap_bits - 2) - (LOG2_SYM_UNIT - (in_bits - 4))


def requantize_symbol(acc, shift, w_sym=W_SYM):
    """Round and clip to w_sym bits on the W_SYM-bit symbol scale.

    A narrower symbol keeps the headroom above the grid and drops low bits, so
    its values are multiples of 2^(W_SYM - w_sym) on the usual scale.
    """
    drop = W_SYM - w_sym
    assert drop >= 0
    y, hit = sat(rs(acc, shift + drop), w_sym)
    return y << drop, hit


EQ_SHIFT = eq_shift()


def equalize(re, im, taps, exact=False, shift=EQ_SHIFT, w_sym=W_SYM, tap_bits=W_TAP_OP):
    """Half-symbol stream (NPOL, J, 2) and stored taps (4, T, 2) to symbols (NPOL, J).

    The taps are rounded to a filter operand of tap_bits bits. shift is the
    output shift of the built operand, one more for each bit of a wider
    input, and it follows tap_bits by itself. The exact chain takes the
    stored taps unrounded.
    """
    if exact:
        taps = np.asarray(taps, dtype=float)
        shift = shift + (W_TAP - W_TAP_OP)
    else:
        taps = tap_operand(taps, tap_bits)
        shift = shift + (tap_bits - W_TAP_OP)
    count_taps = taps.shape[1]
    c = (count_taps - 1) // 2
    d = eq_delay(count_taps)
    j = re.shape[1]
    dtype = float if exact else np.int64
    pad = 2 * count_taps
    u_re = np.concatenate([np.zeros((NPOL, pad), dtype), np.asarray(re, dtype).reshape(NPOL, 2 * j)], axis=1)
    u_im = np.concatenate([np.zeros((NPOL, pad), dtype), np.asarray(im, dtype).reshape(NPOL, 2 * j)], axis=1)
    n = np.arange(j) - d
    acc_re = np.zeros((NPOL, j), dtype)
    acc_im = np.zeros((NPOL, j), dtype)
    for out in range(NPOL):
        for inp in range(NPOL):
            w = taps[2 * out + inp]
            for t in range(count_taps):
                index = 2 * n + c - t + pad
                ur = u_re[inp, index]
                ui = u_im[inp, index]
                acc_re[out] += w[t, 0] * ur - w[t, 1] * ui
                acc_im[out] += w[t, 0] * ui + w[t, 1] * ur
    if exact:
        return acc_re / 2.0**shift, acc_im / 2.0**shift, np.zeros(j, dtype=np.int64)
    yr, hr = requantize_symbol(acc_re, shift, w_sym)
    yi, hi = requantize_symbol(acc_im, shift, w_sym)
    return yr, yi, hr.sum(axis=0) + hi.sum(axis=0)


# -----------------------------------------------------------------------------
# Frequency offset
# -----------------------------------------------------------------------------
# The 12-bit quarter-wave sine rounded again to the 8-bit phasor, whose unit
# 2^CFO_SHIFT is 1.0
CFO_SHIFT = 6
CFO_TABLE = rs(round_half_up(2048 * np.sin(np.pi * np.arange(257) / 512)), 11 - CFO_SHIFT)


def cfo_phase(count, freq):
    """NCO phase of each stream symbol, Q0.32 turns."""
    w = int(freq) & 0xFFFFFFFF
    return (np.arange(count, dtype=np.int64) * w) & 0xFFFFFFFF


def cfo_derotate(re, im, freq, exact=False, w_sym=W_SYM):
    phi = cfo_phase(re.shape[-1], freq)
    if exact:
        rot = np.exp(-2j * np.pi * phi / 2.0**32)
        z = (re + 1j * im) * rot
        return z.real, z.imag, np.zeros(re.shape[-1], dtype=np.int64)
    m = ((phi + (1 << 21)) >> 22) & 1023
    q = m >> 8
    a = m & 255
    t_a = CFO_TABLE[a]
    t_b = CFO_TABLE[256 - a]
    cos = np.select([q == 0, q == 1, q == 2, q == 3], [t_b, -t_a, -t_b, t_a])
    sin = np.select([q == 0, q == 1, q == 2, q == 3], [t_a, t_b, -t_a, -t_b])
    yr, hr = requantize_symbol(re * cos + im * sin, CFO_SHIFT, w_sym)
    yi, hi = requantize_symbol(im * cos - re * sin, CFO_SHIFT, w_sym)
    return yr, yi, hr.sum(axis=0) + hi.sum(axis=0)


# -----------------------------------------------------------------------------
# Carrier phase
# -----------------------------------------------------------------------------
CPR_W = 32
CPR_H = 16
CPR_NC = 16
CPR_NF = 8
CPR_MS = int(math.log2(SYM_UNIT)) - 6
CPR_L = SYM_UNIT >> CPR_MS


def cpr_phasor(a, scale):
    a = np.asarray(a, dtype=float)
    return (round_half_up(scale * np.cos(2 * np.pi * a / 2048)),
            round_half_up(scale * np.sin(2 * np.pi * a / 2048)))


CPR_PHASOR_BITS = 8
CPR_DIST_BITS = 5
CPR_DEROT_BITS = 8


def cpr_metric(xr, xi, a, phasor_bits=CPR_PHASOR_BITS, dist_bits=CPR_DIST_BITS):
    """Distance metric of symbols (...) at test phases a, broadcast.

    phasor_bits is the signed test phasor width (scale 2^(phasor_bits - 2)),
    dist_bits the clipped distance width (LSB 2^(6 - dist_bits) after the
    metric shift).
    """
    ct, st = cpr_phasor(a, 1 << (phasor_bits - 2))
    shift = phasor_bits - 2 + CPR_MS
    drop = 6 - dist_bits
    d_max = (1 << dist_bits) - 1
    out = []
    for v in (rs(xr * ct + xi * st, shift), rs(xi * ct - xr * st, shift)):
        u = np.abs(v)
        e = np.where(u < 2 * CPR_L, np.abs(u - CPR_L), np.abs(u - 3 * CPR_L))
        d = e >> drop if drop >= 0 else e << -drop
        out.append(np.minimum(d, d_max))
    return out[0] ** 2 + out[1] ** 2


@dataclass
class CprResult:
    re: np.ndarray
    im: np.ndarray
    clips: np.ndarray
    raw: np.ndarray         # raw estimate per centre (NPOL, J)
    step: np.ndarray        # quadrant step per centre
    phase: np.ndarray       # unwrapped phase per centre
    slip: np.ndarray        # slip candidate per centre


def cpr_run(re, im, s, slip_thr=16, bypass=False, fixed_phase=0, w_sym=W_SYM,
            phasor_bits=CPR_PHASOR_BITS, dist_bits=CPR_DIST_BITS, derot_bits=CPR_DEROT_BITS):
    """ib_cpr on symbol streams (NPOL, J). Output stream index m is centre m - H."""
    j = re.shape[-1]
    words = j // s
    nseg = -(-s // CPR_W)
    seg = s // nseg
    pad = 64
    out = dict(re=[], im=[], clips=[], raw=[], step=[], phase=[], slip=[])
    for pol in range(NPOL):
        xr = np.concatenate([np.zeros(pad, np.int64), re[pol]])
        xi = np.concatenate([np.zeros(pad, np.int64), im[pol]])
        coarse = cpr_metric(xr[None, :], xi[None, :], (32 * np.arange(CPR_NC))[:, None],
                            phasor_bits, dist_bits)
        raw = np.zeros(words * s, dtype=np.int64)
        for w in range(words):
            for i in range(nseg):
                t0 = w * s - CPR_H + i * seg
                mid = t0 + seg // 2
                window = slice(mid - 15 + pad, mid + 17 + pad)
                best = int(np.argmin(coarse[:, window].sum(axis=1)))
                fine_phase = 32 * best + 10 * np.arange(CPR_NF) - 35
                span = np.arange(t0 - 15, t0 + seg + 16) + pad
                metric = cpr_metric(xr[span][None, :], xi[span][None, :], fine_phase[:, None],
                                    phasor_bits, dist_bits)
                prefix = np.concatenate([np.zeros((CPR_NF, 1), np.int64), np.cumsum(metric, axis=1)], axis=1)
                sums = prefix[:, CPR_W:CPR_W + seg] - prefix[:, :seg]
                winner = np.argmin(sums, axis=0)
                centre = w * s + i * seg
                raw[centre:centre + seg] = fine_phase[winner] % 512
        prev = np.concatenate([[0], raw[:-1]])
        diff = raw - prev
        step = np.where(diff < -256, 1, np.where(diff > 256, -1, 0))
        quadrant = np.cumsum(step) % 4
        phase = (512 * quadrant + raw) % 2048
        slip = (np.abs(diff) > 256) & (np.abs(diff) <= 256 + slip_thr)
        if bypass:
            phase = np.full_like(phase, ((fixed_phase + 16) >> 5) % 2048)
            slip = np.zeros_like(slip)
        cos, sin = cpr_phasor(phase, 1 << (derot_bits - 2))
        centre_index = np.arange(words * s) - CPR_H + pad
        sr = xr[centre_index]
        si = xi[centre_index]
        yr, hr = requantize_symbol(sr * cos + si * sin, derot_bits - 2, w_sym)
        yi, hi = requantize_symbol(si * cos - sr * sin, derot_bits - 2, w_sym)
        for key, value in (("re", yr), ("im", yi), ("clips", hr.astype(np.int64) + hi),
                           ("raw", raw), ("step", step), ("phase", phase), ("slip", slip)):
            out[key].append(value)
    return CprResult(*(np.stack(out[k]) for k in ("re", "im", "clips", "raw", "step", "phase", "slip")))


# -----------------------------------------------------------------------------
# Demapper
# -----------------------------------------------------------------------------
def sign_metric(v):
    u = SYM_UNIT
    return np.where(v > 2 * u, -8 * (v - u), np.where(v < -2 * u, -8 * (v + u), -4 * v))


def inner_metric(v):
    return 4 * (np.abs(v) - 2 * SYM_UNIT)


QUADRANT_SIGNS = np.array([(-1, -1), (1, -1), (1, 1), (-1, 1)], dtype=np.int64)

# Scale register and multiplier operand
SCALE_FRAC = 12
SCALE_OP_FRAC = 2
SCALE_INT = 4
LLR_SHIFT = SCALE_FRAC + int(math.log2(SYM_UNIT))


def scale_operand(scale, frac=SCALE_OP_FRAC):
    """Q4.12 scale rounded half up to frac fraction bits and saturated."""
    top = (1 << (SCALE_INT + frac)) - 1
    return min(int(rs(int(scale), SCALE_FRAC - frac)), top)


def demap(re, im, scale=0x1000, diff=False, pol_swap=False, w_llr=W_LLR, llr_shift=LLR_SHIFT,
          scale_frac=SCALE_OP_FRAC):
    """Symbol streams (NPOL, J) to LLRs (NPOL, J, 4) and clip counts per symbol.

    scale is the selected Q4.12 scale, which the multiply takes rounded to
    scale_frac fraction bits (12 keeps every bit). w_llr and llr_shift give
    another LLR width and LSB, the shift counted for the Q4.12 scale. The
    port uses the defaults.
    """
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    operand = scale_operand(scale, scale_frac)
    shift = llr_shift - (SCALE_FRAC - scale_frac)
    metrics = [sign_metric(re), inner_metric(re), sign_metric(im), inner_metric(im)]
    plain, hits = zip(*(sat(rs(m * operand, shift), w_llr) for m in metrics))
    plain = np.stack(plain, axis=-1)
    clips = np.stack(hits, axis=-1).sum(axis=(0, 2))
    llr = plain.copy()
    if diff:
        l0 = plain[..., 0]
        l2 = plain[..., 2]
        m2 = QUADRANT_SIGNS[:, 0][:, None, None] * l0 + QUADRANT_SIGNS[:, 1][:, None, None] * l2  # (4, NPOL, J)
        prev = np.concatenate([np.zeros((4, NPOL, 1), np.int64), m2[:, :, :-1]], axis=2)
        best = np.stack([np.max(np.stack([prev[p] + m2[(p + d) % 4] for p in range(4)]), axis=0)
                         for d in range(4)])
        u0, h0 = sat(rs(np.maximum(best[0], best[1]) - np.maximum(best[2], best[3]), 1), w_llr)
        u2, h2 = sat(rs(np.maximum(best[0], best[3]) - np.maximum(best[1], best[2]), 1), w_llr)
        same = (re >= 0) == (im >= 0)
        llr[..., 0] = u0
        llr[..., 2] = u2
        llr[..., 1] = np.where(same, plain[..., 1], plain[..., 3])
        llr[..., 3] = np.where(same, plain[..., 3], plain[..., 1])
        clips = clips + h0.sum(axis=0) + h2.sum(axis=0)
    if pol_swap:
        llr = llr[::-1]
    return llr, clips


def pack_llr_words(llr, s):
    """LLRs (NPOL, J, 4) to integer words of s symbols, LSB first per the port."""
    words = llr.shape[1] // s
    mask = (1 << W_LLR) - 1
    out = []
    for w in range(words):
        value = 0
        for p in range(NPOL):
            for k in range(s):
                for b in range(4):
                    value |= (int(llr[p, w * s + k, b]) & mask) << (W_LLR * (4 * (s * p + k) + b))
        out.append(value)
    return out


# -----------------------------------------------------------------------------
# Chain settings
# -----------------------------------------------------------------------------
@dataclass
class ChainConfig:
    period: int = TR_DEFAULT_PERIOD
    phase: int = 0
    taps: np.ndarray = None
    cfo_freq: int = 0
    slip_thr: int = 16
    cpr_bypass: bool = False
    cpr_phase: int = 0
    scale: int = 0x1000
    diff: bool = False
    pol_swap: bool = False
    fe: ib_model.FeConfig = field(default_factory=ib_model.FeConfig)


# -----------------------------------------------------------------------------
# Fixed-point chain
# -----------------------------------------------------------------------------
def run_fixed(build, adc, coef, cfg, valid=None, eq_taps=15):
    """ADC words (words, NLANE, P) to LLR words, one datapath reset segment."""
    taps = spike_taps(eq_taps) if cfg.taps is None else np.asarray(cfg.taps, dtype=np.int64)
    fe_re, fe_im, fe_clips = ib_model.FrontEnd(build, cfg.fe).run(adc)
    words = fe_re.shape[0]
    coef_words = np.broadcast_to(coef, (words,) + coef.shape)
    cdc = ib_model.cdc_run(build, fe_re, fe_im, coef_words)
    timing = Timing(build, cfg.period, cfg.phase)
    tr = timing.run(cdc["out_re"], cdc["out_im"])
    kept, emit_clock, drops = timing.gearbox(tr.counts, valid)
    j = len(kept)
    sym_re = tr.re[:, kept]
    sym_im = tr.im[:, kept]
    eq_re, eq_im, eq_clips = equalize(sym_re, sym_im, taps)
    cfo_re, cfo_im, cfo_clips = cfo_derotate(eq_re, eq_im, cfg.cfo_freq)
    cpr = cpr_run(cfo_re, cfo_im, build.s, cfg.slip_thr, cfg.cpr_bypass, cfg.cpr_phase)
    llr, dm_clips = demap(cpr.re, cpr.im, cfg.scale, cfg.diff, cfg.pol_swap)
    sat_counts = np.zeros(10, dtype=np.int64)
    sat_counts[0] = int(np.sum(fe_clips))
    sat_counts[1:5] = cdc["sat"].sum(axis=0)
    sat_counts[5] = int(tr.clips[kept].sum())
    sat_counts[6] = int(eq_clips.sum())
    sat_counts[7] = int(cfo_clips.sum())
    sat_counts[8] = int(cpr.clips.sum())
    sat_counts[9] = int(dm_clips.sum())
    return dict(fe_re=fe_re, fe_im=fe_im, cdc=cdc, tr=tr, kept=kept, emit_clock=emit_clock,
                drops=drops, eq_re=eq_re, eq_im=eq_im, cfo_re=cfo_re, cfo_im=cfo_im, cpr=cpr,
                llr=llr, words=pack_llr_words(llr, build.s), sat=sat_counts, taps=taps,
                source=tr.source[kept])


# -----------------------------------------------------------------------------
# Floating-point chain
# -----------------------------------------------------------------------------
def sinc_interpolate(x, positions, half=48, beta=8.6):
    """Band-limited value of x (NPOL, L) at positions, Kaiser-windowed sinc."""
    base = np.floor(positions).astype(np.int64)
    frac = positions - base
    offsets = np.arange(-half + 1, half + 1)
    index = base[:, None] + offsets[None, :]
    arg = offsets[None, :] - frac[:, None]
    window = np.i0(beta * np.sqrt(np.clip(1 - (arg / half) ** 2, 0, None))) / np.i0(beta)
    kernel = np.sinc(arg) * window
    valid = (index >= 0) & (index < x.shape[-1])
    samples = np.where(valid[None], x[:, np.clip(index, 0, x.shape[-1] - 1)], 0)
    return np.sum(samples * kernel[None], axis=-1)


def run_float(build, fe_re, fe_im, coef, cfg, count, reference, eq_taps=15):
    """Float chain over count symbols; reference (NPOL, count) aligned transmitted points.

    Returns the derotated symbols on the output stream index, in units of the
    symbol scale (SYM_UNIT per level).
    """
    taps = spike_taps(eq_taps) if cfg.taps is None else np.asarray(cfg.taps)
    words = fe_re.shape[0]
    coef_words = np.broadcast_to(coef, (words,) + coef.shape)
    cdc = ib_model.cdc_run(build, fe_re, fe_im, coef_words, exact=True)
    x = (cdc["out_re"] + 1j * cdc["out_im"]).transpose(1, 0, 2).reshape(NPOL, -1)
    timing = Timing(build, cfg.period, cfg.phase)
    on_time = timing.exact_positions(count)
    half = on_time + timing.period / 2.0**29
    pos = np.stack([on_time, half], axis=-1).reshape(-1)
    y = sinc_interpolate(x, pos).reshape(NPOL, count, 2)
    eq_re, eq_im, _ = equalize(y.real, y.imag, taps.astype(float), exact=True)
    cfo_re, cfo_im, _ = cfo_derotate(eq_re, eq_im, cfg.cfo_freq, exact=True)
    z = cfo_re + 1j * cfo_im
    # Data-aided phase over the search window, centred
    corr = z * np.conj(reference)
    kernel = np.ones(CPR_W)
    smooth = np.stack([np.convolve(corr[p], kernel, mode="same") for p in range(NPOL)])
    z = z * np.exp(-1j * np.angle(smooth))
    out = np.zeros((NPOL, count + CPR_H), dtype=complex)
    out[:, CPR_H:] = z
    return out[:, :count]


def float_llr(z, scale):
    """Max-log LLRs without rounding or saturation, (NPOL, J, 4)."""
    g = scale / 2.0 ** (12 + LOG2_SYM_UNIT)
    return np.stack([sign_metric(z.real) * g, inner_metric(z.real) * g,
                     sign_metric(z.imag) * g, inner_metric(z.imag) * g], axis=-1)


def sign_llr_snr(llr, reference_llr):
    """SNR of the sign-bit LLRs (b0, b2) against noiseless values, dB."""
    got = llr[..., [0, 2]].astype(float)
    ref = reference_llr[..., [0, 2]].astype(float)
    return 10 * np.log10(np.sum(ref**2) / np.sum((got - ref) ** 2))


def symbol_snr(z, reference):
    """Es/N0 of symbols in units of SYM_UNIT against grid points, dB."""
    err = z / SYM_UNIT - reference
    return 10 * np.log10(np.mean(np.abs(reference) ** 2) / np.mean(np.abs(err) ** 2))


# -----------------------------------------------------------------------------
# Bits and points
# -----------------------------------------------------------------------------
GRAY = {-3: (0, 0), -1: (0, 1), 1: (1, 1), 3: (1, 0)}


def point_bits(point):
    """Gray bits b0..b3 of a grid point."""
    return GRAY[int(point.real)] + GRAY[int(point.imag)]


def reference_llr(points, scale):
    """Plain LLRs of noiseless grid points (NPOL, J) at the scale, (NPOL, J, 4)."""
    re = np.round(points.real).astype(np.int64) * SYM_UNIT
    im = np.round(points.imag).astype(np.int64) * SYM_UNIT
    llr, _ = demap(re, im, scale)
    return llr


def differential_points(bits):
    """Quadrant-differential mapping of bits (count, NPOL, 4) in transmit order."""
    step = {(0, 0): 0, (0, 1): 1, (1, 1): 2, (1, 0): 3}
    count = bits.shape[0]
    points = np.zeros((count, NPOL), dtype=complex)
    for pol in range(NPOL):
        q = 0
        for k in range(count):
            u0, u1, u2, u3 = (int(v) for v in bits[k, pol])
            q = (q + step[(u0, u2)]) % 4
            a = 1 if u1 else 3
            b = 1 if u3 else 3
            points[k, pol] = (a + 1j * b) * (1j ** q)
    return points
