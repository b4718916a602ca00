# =============================================================================
# snr_model.py : SNR estimate, LLR scale and plain LLR model
# =============================================================================
"""Integer model of the demapper SNR estimate, its LLR scale and the plain
LLRs, written from the demapper specification (sections 3 to 5).

The bias and scale tables are rebuilt here from the calibration points that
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

# Bias table: calibration points of the specification, channel SNR and the
# (estimate, demapper-input SNR) pairs of N = 64, 256 and 448
CORR_BASE = 10880
CORR_STEP = 64
CORR_SIZE = 256
POINTS = (
    (10.9, 12.309, 9.423, 12.303, 9.406, 12.275, 9.386),
    (11.2, 12.485, 10.188, 12.472, 10.041, 12.440, 9.907),
    (11.5, 12.633, 10.565, 12.652, 10.613, 12.617, 10.382),
    (11.8, 12.820, 11.234, 12.834, 11.076, 12.782, 10.898),
    (12.1, 13.010, 11.675, 13.010, 11.635, 12.942, 11.350),
    (12.4, 13.187, 11.994, 13.199, 12.009, 13.144, 11.858),
    (12.8, 13.464, 12.587, 13.474, 12.613, 13.387, 12.466),
    (13.5, 13.931, 13.400, 13.944, 13.376, 13.833, 13.227),
    (14.5, 14.692, 14.423, 14.721, 14.455, 14.565, 14.266),
    (16.0, 15.862, 15.773, 15.942, 15.855, 15.702, 15.597),
    (18.0, 17.605, 17.593, 17.707, 17.698, 17.287, 17.268),
    (20.0, 19.278, 19.278, 19.437, 19.437, 18.789, 18.786),
    (22.0, 20.850, 20.850, 21.068, 21.068, 20.175, 20.175),
    (24.0, 22.297, 22.296, 22.542, 22.542, 21.348, 21.348),
)


def _curve():
    xs, cs = [], []
    for row in POINTS:
        est = np.mean(row[1::2])
        truth = np.mean(row[2::2])
        xs.append(est)
        cs.append(est - truth)
    order = np.argsort(xs)
    return np.array(xs)[order], np.array(cs)[order]


def _corr_entry(j, xs, cs):
    m = 10 * math.log10(2) * (CORR_BASE + CORR_STEP * j + CORR_STEP // 2) / 4096
    # np.interp holds the end values outside the points
    return math.floor(256 * max(float(np.interp(m, xs, cs)), 0.0) + 0.5)


# The error power is in squared symbol LSBs, so the bit length at which the
# scale 2 / E needs no shift follows the grid unit
SCALE_POINT = 2 * LOG2_UNIT - 2

CR = [_corr_entry(j, *_curve()) for j in range(CORR_SIZE)]
CF = [math.floor(32768 * 10 ** (-c / 2560) + 0.5) for c in CR]


def decisions(v):
    v = np.asarray(v, dtype=np.int64)
    return np.where(v >= 2 * UNIT, 3 * UNIT, np.where(v >= 0, UNIT, np.where(v >= -2 * UNIT, -UNIT, -3 * UNIT)))


def powers(y):
    """y: complex integer array of one polarization -> (error sum, signal sum)."""
    dr = decisions(y.real)
    di = decisions(y.imag)
    er = y.real.astype(np.int64) - dr
    ei = y.imag.astype(np.int64) - di
    return int(np.sum(er * er + ei * ei)), int(np.sum(dr * dr + di * di))


def normalize(x):
    b = x.bit_length()
    i = (x >> (b - 9)) % 256 if b >= 9 else (x << (9 - b)) % 256
    return b, i


def log2_q12(x):
    b, i = normalize(x)
    return 4096 * (b - 1) + LG[i]


def round_shift(x, n):
    return (x + (1 << (n - 1))) >> n


def step(psum, esum):
    if esum == 0:
        return CORR_SIZE - 1
    d = log2_q12(psum) - log2_q12(esum)
    return min(max((d - CORR_BASE) // CORR_STEP, 0), CORR_SIZE - 1)


def snr_db(psum, esum):
    if esum == 0:
        return 32767
    d = log2_q12(psum) - log2_q12(esum)
    return max(-32768, min(32767, round_shift(12330 * d, 16) - CR[step(psum, esum)]))


def scale(psum, esum, k):
    """Scale from the decided error, times the factor of the estimate's step."""
    if esum == 0:
        g = 65535
    else:
        b, i = normalize(esum)
        x = k * RC[i]
        g = min(round_shift(x, b - SCALE_POINT) if b > SCALE_POINT else x << (SCALE_POINT - b), 65535)
    return round_shift(g * CF[step(psum, esum)], 15)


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
        self.sums = [[0, 0], [0, 0]]
        self.pending = []         # complete windows not yet loaded
        self.history = [[], []]   # per polarization, window sums (error, signal)
        self.results = []         # (window snr_db[2], snr_db[2], scale[2]) per window
        self.scale = [4096, 4096]

    def word(self, y):
        """Returns the SNR scale of this word per polarization."""
        window, index = divmod(self.words, WINDOW)
        if index == 0 and window >= 2:
            self.scale = list(self.results[window - 2][2])
        used = list(self.scale)
        for p in range(2):
            e, s = powers(y[p])
            if index == 0:
                self.sums[p] = [0, 0]
            self.sums[p][0] = min(self.sums[p][0] + e, (1 << W_SUM) - 1)
            self.sums[p][1] = min(self.sums[p][1] + s, (1 << W_SUM) - 1)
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
        windows = [snr_db(sums[p][1], sums[p][0]) for p in range(2)]
        snrs, scales = [], []
        for p in range(2):
            last = self.history[p][-self.m:]
            if not last:
                snrs.append(0)
                scales.append(4096)
                continue
            esum = sum(w[0] for w in last)
            psum = sum(w[1] for w in last)
            snrs.append(snr_db(psum, esum))
            scales.append(scale(psum, esum, len(last) * self.k))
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

