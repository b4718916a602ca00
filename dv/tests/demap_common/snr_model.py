# =============================================================================
# snr_model.py : SNR estimate, LLR scale and plain LLR model
# =============================================================================
"""Integer model of the demapper SNR estimate, its LLR scale and the plain
LLRs, written from the demapper specification (sections 3 to 5).

The bias table is computed here in closed form from the Gaussian partial
moments, apart from the quadrature of the table generator."""

import math

import numpy as np

UNIT = 256
WINDOW = 16
W_SUM = 34
W_LLR = 6

LG = [math.floor(4096 * math.log2(1 + (i + 0.5) / 256) + 0.5) for i in range(256)]
RC = [math.floor(2.0 ** 24 / (256 + i + 0.5) + 0.5) for i in range(256)]

# Bias table of the decision-directed estimate
CORR_BASE = 10880
CORR_STEP = 64
CORR_SIZE = 256
PAM4 = (-3, -1, 1, 3)
REGIONS = ((-math.inf, -2, -3), (-2, 0, -1), (0, 2, 1), (2, math.inf, 3))


def _phi(z):
    return 0.0 if math.isinf(z) else math.exp(-0.5 * z * z) / math.sqrt(2 * math.pi)


def _cdf(z):
    return 0.5 * math.erfc(-z / math.sqrt(2))


def _zphi(z):
    return 0.0 if math.isinf(z) else z * _phi(z)


def dd_estimate_db(snr_db):
    """Decision-directed estimate of 16-QAM with Gaussian noise, in dB.

    Per dimension and level a, over each decision region [lo, hi) with
    decision d, E[(a + n - d)^2] and E[d^2] follow from the moments of the
    standard normal between (lo - a) / sigma and (hi - a) / sigma.
    """
    sigma = math.sqrt(10 / 10 ** (snr_db / 10) / 2)
    error = 0.0
    power = 0.0
    for a in PAM4:
        for lo, hi, d in REGIONS:
            za, zb = (lo - a) / sigma, (hi - a) / sigma
            m0 = _cdf(zb) - _cdf(za)
            m1 = _phi(za) - _phi(zb)
            m2 = m0 + _zphi(za) - _zphi(zb)
            c = a - d
            error += (sigma * sigma * m2 + 2 * c * sigma * m1 + c * c * m0) / 4
            power += d * d * m0 / 4
    return 10 * math.log10(power / error)


def _channel_db(estimate):
    lo, hi = -5.0, 40.0
    for _ in range(60):
        mid = 0.5 * (lo + hi)
        if dd_estimate_db(mid) < estimate:
            lo = mid
        else:
            hi = mid
    return 0.5 * (lo + hi)


def _corr_entry(j):
    m = 10 * math.log10(2) * (CORR_BASE + CORR_STEP * j + CORR_STEP // 2) / 4096
    return math.floor(256 * (m - _channel_db(m)) + 0.5)


CR = [_corr_entry(j) for j in range(CORR_SIZE)]


def decisions(v):
    v = np.asarray(v, dtype=np.int64)
    return np.where(v >= 512, 768, np.where(v >= 0, 256, np.where(v >= -512, -256, -768)))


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


def snr_db(psum, esum):
    if esum == 0:
        return 32767
    d = log2_q12(psum) - log2_q12(esum)
    j = min(max((d - CORR_BASE) // CORR_STEP, 0), CORR_SIZE - 1)
    return max(-32768, min(32767, round_shift(12330 * d, 16) - CR[j]))


def scale(esum, k):
    if esum == 0:
        return 65535
    b, i = normalize(esum)
    x = k * RC[i]
    g = round_shift(x, b - 14) if b > 14 else x << (14 - b)
    return min(g, 65535)


class SnrModel:
    """Windows of 16 words from reset; G(n) applies from window n + 2."""

    def __init__(self, s):
        self.s = s
        self.k = WINDOW * s
        self.words = 0
        self.sums = [[0, 0], [0, 0]]
        self.results = []         # (snr_db[2], scale[2]) per window
        self.scale = [4096, 4096]

    def word(self, y):
        """Returns the SNR scale of this word per polarization."""
        window, index = divmod(self.words, WINDOW)
        if index == 0 and window >= 2:
            self.scale = list(self.results[window - 2][1])
        used = list(self.scale)
        for p in range(2):
            e, s = powers(y[p])
            if index == 0:
                self.sums[p] = [0, 0]
            self.sums[p][0] = min(self.sums[p][0] + e, (1 << W_SUM) - 1)
            self.sums[p][1] = min(self.sums[p][1] + s, (1 << W_SUM) - 1)
        if index == WINDOW - 1:
            snrs = [snr_db(self.sums[p][1], self.sums[p][0]) for p in range(2)]
            scales = [scale(self.sums[p][0], self.k) for p in range(2)]
            self.results.append((snrs, scales))
        self.words += 1
        return used


def plain_llrs(y, g):
    """y: complex integer array [S], g: scale -> LLRs [S][4] and clip count."""
    out = np.zeros((len(y), 4), dtype=np.int64)
    clips = 0
    for d, comp in enumerate((y.real, y.imag)):
        v = np.asarray(comp, dtype=np.int64)
        sign = np.where(v > 2 * UNIT, -8 * (v - UNIT), np.where(v < -2 * UNIT, -8 * (v + UNIT), -4 * v))
        inner = 4 * (np.abs(v) - 2 * UNIT)
        for b, m in enumerate((sign, inner)):
            x = (m * g + (1 << 19)) >> 20
            lo, hi = -(1 << (W_LLR - 1)), (1 << (W_LLR - 1)) - 1
            clips += int(np.count_nonzero((x < lo) | (x > hi)))
            out[:, 2 * d + b] = np.clip(x, lo, hi)
    return out, clips
