# =============================================================================
# cfo_model.py : frequency estimator, CORDIC and loop model
# =============================================================================
"""Integer model of the CFO estimator, its CORDIC and the loop, written from
the CFO unit specification (sections 3 and 4)."""

import math

import numpy as np

W_SYM = 10
LOG2_SYM_UNIT = W_SYM - 4
# Puts the pair product at 64 per squared grid unit for any symbol width
Z_SHIFT = 2 * LOG2_SYM_UNIT - 6
W_ACC = 42
ITER = 15
ATAN = [math.floor(2.0 ** 24 * math.atan(2.0 ** -i) / (2 * math.pi) + 0.5) for i in range(ITER)]
MASK32 = (1 << 32) - 1
GUARD_WAIT = 8
GUARD_SCALE = (1 << 42) * 53 // 60
GUARD_FRAC = 20
AVG_FLOOR = 5
PAIR_FLOOR = 6144


def round_shift(x, n):
    return (x + (1 << (n - 1))) >> n


def saturate(x, n):
    hi = (1 << (n - 1)) - 1
    return np.clip(x, -hi - 1, hi)


def signed32(x):
    x &= MASK32
    return x - (1 << 32) if x >> 31 else x


# -----------------------------------------------------------------------------
# Estimator
# -----------------------------------------------------------------------------
def word_sum(y):
    """y: complex integer array [S] of one polarization -> (sum qr, sum qi)."""
    u = y[1::2]
    v = y[0::2]
    ur = u.real.astype(np.int64)
    ui = u.imag.astype(np.int64)
    vr = v.real.astype(np.int64)
    vi = v.imag.astype(np.int64)
    zr = saturate(round_shift(ur * vr + ui * vi, Z_SHIFT), 14)
    zi = saturate(round_shift(ui * vr - ur * vi, Z_SHIFT), 14)
    wr = saturate(round_shift(zr * zr - zi * zi, 10), 16)
    wi = saturate(round_shift(2 * zr * zi, 10), 16)
    qr = saturate(round_shift(wr * wr - wi * wi, 10), 20)
    qi = saturate(round_shift(2 * wr * wi, 10), 20)
    return int(qr.sum()), int(qi.sum())


def cordic(ar, ai):
    """Angle of (ar, ai) as a signed 24-bit value in turns."""
    m = max(abs(ar), abs(ai))
    if m == 0:
        return 0
    s = m.bit_length() - 16
    if s > 0:
        x, y = ar >> s, ai >> s
    else:
        x, y = ar << -s, ai << -s
    theta = 0
    if x < 0:
        x, y, theta = -x, -y, -(1 << 23)
    x <<= 3
    y <<= 3
    for i in range(ITER):
        if y >= 0:
            x, y, theta = x + (y >> i), y - (x >> i), theta + ATAN[i]
        else:
            x, y, theta = x - (y >> i), y + (x >> i), theta - ATAN[i]
        assert -(1 << 21) <= x < (1 << 21) and -(1 << 21) <= y < (1 << 21)
    theta &= (1 << 24) - 1
    return theta - (1 << 24) if theta >> 23 else theta


def avg_min(s):
    """AVG_MIN of a build: the smallest AVG of 5 or more whose interval holds
    PAIR_FLOOR pairs over both polarizations."""
    avg = AVG_FLOOR
    while s << avg < PAIR_FLOOR:
        avg += 1
    return avg


def avg_used(avg, s):
    """AVG of an interval, AVG_MIN when the setting is below it."""
    return max(avg, avg_min(s))


def guard_limit(pairs, avg):
    """Largest agreement of the two polarization estimates for a load, Q0.32,
    for an interval of 2^avg words (avg at AVG_MIN at least)."""
    return GUARD_SCALE // math.isqrt(pairs << (avg + GUARD_FRAC))


def guard_gap(ex, ey):
    """Difference of two estimates modulo 1/4 turn per symbol, Q0.32."""
    d = (ex - ey) & ((1 << 30) - 1)
    return d - (1 << 30) if d >> 29 else d


def estimate(ar, ai):
    """Estimate in turns per symbol, signed Q0.32, from an accumulated vector."""
    return cordic(ar, ai) << 6


# -----------------------------------------------------------------------------
# Unit
# -----------------------------------------------------------------------------
class CfoModel:
    """Estimator and loop, one call per valid word (sections 2.3, 3.2 and 4).

    cfg is the active copy of the settings after the word has loaded it, a
    dict with freeze, preset, gain, avg and freq. The gear and the keep
    decision are not modelled, so the unit must run with GEAR and FINE at 0.
    """

    HOLD, LOAD, TRACK = 0, 1, 2

    def __init__(self, cfg):
        self.reset(cfg)
        self.estimates = []       # (est_x, est_y, est) per complete interval

    def reset(self, cfg):
        self.freq = cfg["freq"] & MASK32 if cfg["preset"] else 0
        self.mode = self.HOLD
        self.pending_acq = False
        self.armed = True
        self._restart()

    def _restart(self):
        self.index = 0
        self.length = 1 << 5
        self.length_log2 = 5
        self.has_previous = False
        self.acc = [[0, 0], [0, 0]]
        self.last = None
        self.target = None
        self.refused = 0

    def clock(self, kinds, cfo_run):
        """End of one clock, after its word: the pulses of the clock
        ('singular', 'acq') and its CFO run level.

        A pulse or a low run level arms the start from the next clock. A
        sequencer restart also returns the NCO to its preset at the next word.
        """
        if "acq" in kinds:
            self.pending_acq = True
        if kinds or not cfo_run:
            self.armed = True

    def word(self, y, cfg, cfo_run):
        """y: complex integer array [2][S]. Returns the frequency of the word.

        The preset of cfg is taken only by the word of a sequencer restart. A
        word of a new epoch changes cfg and nothing else.
        """
        acq = self.pending_acq
        self.pending_acq = False
        start = self.armed and bool(cfo_run)
        if start:
            self.armed = False
        restart = acq or start
        if restart:
            self._restart()
            if acq:
                self.mode = self.HOLD
            if start:
                self.mode = self.LOAD
        # frequency of this word, highest priority first
        if acq:
            self.freq = cfg["freq"] & MASK32 if cfg["preset"] else 0
        elif self.target is not None and self.index == 0:
            self.freq = self.target
        self.target = None
        first = self.index == 0
        if first:
            self.length_log2 = avg_used(cfg["avg"], len(y[0]))
            self.length = 1 << self.length_log2
        hi = (1 << (W_ACC - 1)) - 1
        for p in range(2):
            sr, si = word_sum(y[p])
            if first:
                self.acc[p] = [0, 0]
            self.acc[p][0] = max(-hi - 1, min(hi, self.acc[p][0] + sr))
            self.acc[p][1] = max(-hi - 1, min(hi, self.acc[p][1] + si))
        if not first and self.index == self.length - 1:
            if self.has_previous:
                held = cfg["freeze"] or not cfo_run
                est = self.last[2]
                f = signed32(self.freq)
                if held or self.mode == self.HOLD:
                    pass
                elif self.mode == self.LOAD:
                    limit = guard_limit(len(y[0]) // 2, self.length_log2)
                    if abs(guard_gap(self.last[0], self.last[1])) <= limit or self.refused == GUARD_WAIT:
                        self.target = est & MASK32
                        self.mode = self.TRACK
                    else:
                        self.refused += 1
                else:
                    self.target = (f + ((est - f) >> cfg["gain"])) & MASK32
            ex = estimate(*self.acc[0])
            ey = estimate(*self.acc[1])
            e = estimate(self.acc[0][0] + self.acc[1][0], self.acc[0][1] + self.acc[1][1])
            self.last = (ex, ey, e)
            self.estimates.append(self.last)
            self.has_previous = True
            self.index = 0
        else:
            self.index += 1
        return self.freq
