# =============================================================================
# snr_model.py : SNR estimate, LLR scale and plain LLR model
# =============================================================================
"""Integer model of the demapper SNR estimate, its LLR scale and the plain
LLRs, written from the demapper specification (sections 3 to 5).

The bias and scale tables are rebuilt here from the correction points that
the specification lists (section 4.4)."""

import math

import numpy as np

W_SYM = 10
LOG2_UNIT = W_SYM - 4
UNIT = 1 << LOG2_UNIT
WINDOW = 16
W_SUM = 2 * W_SYM + 10
# SNR_EST and the SNR scale: sliding sums over the windows that hold at least
# this many symbols per polarization
AVG_SYMBOLS = 12544
W_LLR = 6

LG = [math.floor(4096 * math.log2(1 + (i + 0.5) / 256) + 0.5) for i in range(256)]
RC = [math.floor(2.0 ** 24 / (256 + i + 0.5) + 0.5) for i in range(256)]

# Bias table: the correction points of the specification, level-adjusted
# estimate and correction in dB
CORR_BASE = 10880
CORR_STEP = 64
CORR_SIZE = 256
BIAS_POINTS = (
    (12.25, 2.978), (12.50, 2.386), (12.75, 1.894), (13.00, 1.462),
    (13.25, 1.115), (13.50, 0.856), (13.75, 0.655), (14.00, 0.539),
    (14.25, 0.435), (14.50, 0.337), (14.75, 0.290), (15.00, 0.243),
    (15.25, 0.195), (15.50, 0.152), (15.75, 0.127), (16.00, 0.099),
    (16.25, 0.081), (16.50, 0.068), (16.75, 0.054), (17.00, 0.044),
    (17.25, 0.032), (17.50, 0.021), (17.75, 0.015), (18.00, 0.012),
    (18.25, 0.009), (18.50, 0.007), (18.75, 0.006), (19.00, 0.005),
    (19.25, 0.003), (19.50, 0.003), (19.75, 0.002), (20.00, 0.000),
)


def _curve():
    xs = np.array([x for x, _ in BIAS_POINTS])
    cs = np.array([c for _, c in BIAS_POINTS])
    return xs, cs


def _corr_entry(j, xs, cs):
    m = 10 * math.log10(2) * (CORR_BASE + CORR_STEP * j + CORR_STEP // 2) / 4096
    # np.interp holds the end values outside the points
    return math.floor(256 * max(float(np.interp(m, xs, cs)), 0.0) + 0.5)


# The error power is in squared symbol LSBs, so the bit length at which the
# scale 2 / E needs no shift follows the grid unit
SCALE_POINT = 2 * LOG2_UNIT - 2

CR = [_corr_entry(j, *_curve()) for j in range(CORR_SIZE)]
CF = [math.floor(32768 * 10 ** (-c / 2560) + 0.5) for c in CR]


# Level term of the table index: the symbol power level against the grid in
# Q.12 log2, less the reference level, and the shift of a level below it
LEVEL_REF = -177
LEVEL_LOW_SHIFT = 2


def decisions(v):
    v = np.asarray(v, dtype=np.int64)
    return np.where(v >= 2 * UNIT, 3 * UNIT, np.where(v >= 0, UNIT, np.where(v >= -2 * UNIT, -UNIT, -3 * UNIT)))


def powers(y):
    """y: complex integer array of one polarization -> (error sum, signal sum,
    correlation sum). The correlation is Re(y conj(d)) in units of the grid
    unit."""
    dr = decisions(y.real)
    di = decisions(y.imag)
    er = y.real.astype(np.int64) - dr
    ei = y.imag.astype(np.int64) - di
    cr = np.abs(y.real.astype(np.int64)) * (np.abs(dr) // UNIT)
    ci = np.abs(y.imag.astype(np.int64)) * (np.abs(di) // UNIT)
    return int(np.sum(er * er + ei * ei)), int(np.sum(dr * dr + di * di)), int(np.sum(cr + ci))


def normalize(x):
    b = x.bit_length()
    i = (x >> (b - 9)) % 256 if b >= 9 else (x << (9 - b)) % 256
    return b, i


def log2_q12(x):
    b, i = normalize(x)
    return 4096 * (b - 1) + LG[i]


def round_shift(x, n):
    return (x + (1 << (n - 1))) >> n


def level(psum, csum):
    """Power level of the symbols against the grid, (C / P)^2 in grid units,
    less the reference, Q.12 log2."""
    return 2 * (log2_q12(csum) + 4096 * LOG2_UNIT - log2_q12(psum)) - LEVEL_REF


def index_value(psum, esum, csum):
    """Logarithm difference D with the level term, Q.12 log2."""
    d = log2_q12(psum) - log2_q12(esum)
    g = level(psum, csum)
    return d + (g if g >= 0 else g >> LEVEL_LOW_SHIFT)


def step(psum, esum, csum):
    if esum == 0:
        return CORR_SIZE - 1
    u = index_value(psum, esum, csum)
    return min(max((u - CORR_BASE) // CORR_STEP, 0), CORR_SIZE - 1)


def snr_db(psum, esum, csum):
    if esum == 0:
        return 32767
    d = log2_q12(psum) - log2_q12(esum)
    return max(-32768, min(32767, round_shift(12330 * d, 16) - CR[step(psum, esum, csum)]))


def scale(psum, esum, csum, k):
    """Scale from the decided error, times the factor of the estimate's step."""
    if esum == 0:
        g = 65535
    else:
        b, i = normalize(esum)
        x = k * RC[i]
        g = min(round_shift(x, b - SCALE_POINT) if b > SCALE_POINT else x << (SCALE_POINT - b), 65535)
    return round_shift(g * CF[step(psum, esum, csum)], 15)


def s_of(n):
    """Symbols per word and polarization of the N-point build."""
    return 7 * n // 16


def avg_windows(s):
    """Windows in the sliding sums: 28, 7 and 4 at N = 64, 256 and 448."""
    k = WINDOW * s
    return (AVG_SYMBOLS + k - 1) // k


class SnrModel:
    """Windows of 16 words from reset, and sliding sums over the last windows.

    results holds, per window, the window estimate (for lock), the estimate
    over the last avg_windows windows (SNR_EST) and the scale from it. The
    scale of window n applies from window n + 2.

    A window enters the sliding sums when close() is called for it, in the
    clock of its load, unless it is stale. restart() empties the sums of one
    polarization. Sums that hold no window read 0 dB and give the scale 1.0.
    Unless staged, every window is closed at its last word."""

    def __init__(self, s, staged=False):
        self.s = s
        self.k = WINDOW * s
        self.m = avg_windows(s)
        self.staged = staged
        self.words = 0
        self.sums = [[0, 0, 0], [0, 0, 0]]
        self.pending = []         # complete windows not yet loaded
        self.history = [[], []]   # per polarization, window sums (error, signal, correlation)
        self.results = []         # (window snr_db[2], snr_db[2], scale[2]) per window
        self.scale = [4096, 4096]

    def word(self, y):
        """Returns the SNR scale of this word per polarization."""
        window, index = divmod(self.words, WINDOW)
        if index == 0 and window >= 2:
            self.scale = list(self.results[window - 2][2])
        used = list(self.scale)
        for p in range(2):
            if index == 0:
                self.sums[p] = [0, 0, 0]
            for k, v in enumerate(powers(y[p])):
                self.sums[p][k] = min(self.sums[p][k] + v, (1 << W_SUM) - 1)
        if index == WINDOW - 1:
            self.pending.append([tuple(self.sums[p]) for p in range(2)])
            if not self.staged:
                self.close()
        self.words += 1
        return used

    def restart(self, p):
        self.history[p] = []

    def close(self, stale=False, restart=(False, False)):
        """Load the oldest pending window, and form its estimates."""
        sums = self.pending.pop(0)
        for p in range(2):
            if restart[p]:
                self.history[p] = []
            elif not stale:
                self.history[p].append(sums[p])
        windows = [snr_db(sums[p][1], sums[p][0], sums[p][2]) for p in range(2)]
        snrs, scales = [], []
        for p in range(2):
            last = self.history[p][-self.m:]
            if not last:
                snrs.append(0)
                scales.append(4096)
                continue
            esum, psum, csum = (sum(w[k] for w in last) for k in range(3))
            snrs.append(snr_db(psum, esum, csum))
            scales.append(scale(psum, esum, csum, len(last) * self.k))
        self.results.append((windows, snrs, scales))


# Q4.12 scale to the Q4.3 multiplier operand
SCALE_FRAC = 12
OPERAND_FRAC = 3
OPERAND_MAX = (1 << (4 + OPERAND_FRAC)) - 1
LLR_SHIFT = OPERAND_FRAC + UNIT.bit_length() - 1


def operand(g):
    """Selected scale rounded half up to three fraction bits, saturated to 7 bits."""
    drop = SCALE_FRAC - OPERAND_FRAC
    return min((int(g) + (1 << (drop - 1))) >> drop, OPERAND_MAX)


def plain_llrs(y, g):
    """y: complex integer array [S], g: selected scale -> LLRs [S][4] and clip count."""
    gq = operand(g)
    out = np.zeros((len(y), 4), dtype=np.int64)
    clips = 0
    for d, comp in enumerate((y.real, y.imag)):
        v = np.asarray(comp, dtype=np.int64)
        sign = np.where(v > 2 * UNIT, -8 * (v - UNIT), np.where(v < -2 * UNIT, -8 * (v + UNIT), -4 * v))
        inner = 4 * (np.abs(v) - 2 * UNIT)
        for b, m in enumerate((sign, inner)):
            x = (m * gq + (1 << (LLR_SHIFT - 1))) >> LLR_SHIFT
            lo, hi = -(1 << (W_LLR - 1)), (1 << (W_LLR - 1)) - 1
            clips += int(np.count_nonzero((x < lo) | (x > hi)))
            out[:, 2 * d + b] = np.clip(x, lo, hi)
    return out, clips

