# =============================================================================
# tr_model.py : bit-exact model of the timing recovery unit
# =============================================================================
"""Cycle model of ib_tr written from its specification.

Integers throughout. Positions are in units of 2^-32 sample. Complex samples
are held as pairs of int64 arrays (re, im). The interpolator coefficients
come from the generator's fit, which is the formula of the specification.
"""

import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "rtl" / "tr"))
import ib_tr_coef_gen as coef_gen  # noqa: E402

# -----------------------------------------------------------------------------
# Constants of the specification
# -----------------------------------------------------------------------------
WE = 10
W_INTERP = 8
WD_DEFAULT = 11
TAPS = 16
HALF = 8
DELAY = HALF + 1
MU_BITS = 8
COEF_FRAC = coef_gen.COEF_FRAC
EXTRA = 3
ONE = 1 << 32
MU_HALF_LSB = 1 << (32 - MU_BITS - 1)
LAT_ARRIVE = 8
LAT_OUT = 11
TONE_BITS = 13


def build(n):
    p = n // 2
    s = 7 * p // 8
    lanes = s + 2
    backlog = s + 3
    pmin = -(-p * (1 << 28) // lanes)
    pmax = (p * (1 << 28)) // (s - 2)
    return dict(N=n, P=p, S=s, LANES=lanes, BACKLOG=backlog, QUEUE=backlog + s,
                PERIOD_MIN=pmin, PERIOD_MAX=pmax)


def ted_latency(n):
    levels = int(np.ceil(np.log2(2 * n)))
    return 4 + -(-levels // 3)


def round_shift(x, k):
    return (x + (1 << (k - 1))) >> k


def sat(x, w):
    hi = (1 << (w - 1)) - 1
    lo = -(1 << (w - 1))
    return np.clip(x, lo, hi), (x > hi) | (x < lo)


COEF = coef_gen.quantized()


def interpolate(taps, mu):
    """taps int64 [..., 16] real, mu code [...] -> (value, clipped)."""
    first = taps[..., :HALF]
    second = taps[..., ::-1][..., :HALF]
    even = first + second
    odd = first - second
    v = []
    for p in range(4):
        u = even if p % 2 == 0 else odd
        v.append(round_shift((u * COEF[p]).sum(axis=-1), COEF_FRAC - EXTRA))
    m = np.asarray(mu, dtype=np.int64) - (1 << (MU_BITS - 1))
    acc = v[3]
    for p in (2, 1, 0):
        acc = round_shift(acc * m, MU_BITS) + v[p]
    return sat(round_shift(acc, EXTRA + WE - W_INTERP), W_INTERP)


# -----------------------------------------------------------------------------
# Unit model
# -----------------------------------------------------------------------------
class TrModel:
    def __init__(self, n, wd=WD_DEFAULT):
        self.b = build(n)
        self.wd = wd
        self.ted_lat = ted_latency(n)
        self.reset_state(None, 0)

    def reset_state(self, cfg, epoch):
        b = self.b
        self.prev = np.zeros((2, 2, b["P"]), dtype=np.int64)   # [pol][re/im][sample]
        self.cur = np.zeros((2, 2, b["P"]), dtype=np.int64)
        self.backlog = []
        self.pipe = []          # (cycle at the gearbox, symbols, word index)
        self.ted_pipe = []
        self.tone = 0
        if cfg is not None:
            self.cfg = dict(cfg)
            self.epoch = epoch
            self.period = self.clamp(cfg["period"])
            self.pos = cfg["phase"] + MU_HALF_LSB

    def clamp(self, period):
        return min(max(period, self.b["PERIOD_MIN"]), self.b["PERIOD_MAX"])

    # Symbols of one valid word, each (pol x interp x re/im values, clips)
    def word(self, data, side, cfg, index):
        b = self.b
        if side["epoch"] != self.epoch:
            self.cfg = dict(cfg)
            self.epoch = side["epoch"]
            if cfg["preset"]:
                self.period = self.clamp(cfg["period"])
                self.pos = cfg["phase"] + MU_HALF_LSB
        self.prev = self.cur
        self.cur = data
        hist = np.concatenate([self.prev, self.cur], axis=2)
        step = self.period * 16
        symbols = []
        i = 0
        while True:
            r = self.pos + i * step - b["P"] * ONE
            if r >= 0:
                self.pos = r
                break
            values = np.zeros((2, 2, 2), dtype=np.int64)   # [pol][interp][re/im]
            clips = 0
            for interp, rr in enumerate((r, r + self.period * 8)):
                n = (rr >> 32) + b["P"]
                mu = (rr >> (32 - MU_BITS)) & ((1 << MU_BITS) - 1)
                base = n + b["P"] - DELAY - (HALF - 1)
                taps = hist[:, :, base:base + TAPS]
                y, c = interpolate(taps, mu)
                values[:, interp, :] = y
                clips += int(c.sum())
            symbols.append(dict(values=values, clips=clips, side=dict(side), word=index))
            i += 1
        return symbols

    def ted(self, spec):
        """spec int64 [pol][re/im][bin] -> packed tone."""
        n = self.b["N"]
        lo, hi = self.cfg["bin_lo"], self.cfg["bin_hi"]
        total_re = 0
        total_im = 0
        for k in range(n):
            if not (lo <= k <= hi):
                continue
            kk = (k + n // 8) % n
            for p in range(2):
                ar, ai = int(spec[p, 0, k]), int(spec[p, 1, k])
                br, bi = int(spec[p, 0, kk]), int(spec[p, 1, kk])
                total_re += ar * br + ai * bi
                total_im += ai * br - ar * bi
        e = 0
        limit = 1 << (TONE_BITS - 1)
        while not (-limit <= (total_re >> e) < limit and -limit <= (total_im >> e) < limit):
            e += 1
        mask = (1 << TONE_BITS) - 1
        return (e << 26) | (((total_im >> e) & mask) << 13) | ((total_re >> e) & mask)

    def run(self, cycles):
        """cycles: list of dicts rst_n, valid, data, side, cfg, epoch, spec_valid, spec.

        Returns output words, drop events, tone checks and period checks.
        """
        b = self.b
        out_words = []
        drops = []
        tones = []
        periods = []
        word_index = 0
        for t, cyc in enumerate(cycles):
            if not cyc["rst_n"]:
                self.reset_state(cyc["cfg"], cyc["epoch"])
                continue

            # Detector sees the settings active before this cycle
            if cyc.get("spec_valid"):
                tones.append((t + self.ted_lat, self.ted(cyc["spec"])))

            if cyc["valid"]:
                syms = self.word(cyc["data"], cyc["side"], cyc["cfg"], word_index)
                periods.append((t + 1, self.period))
                self.pipe.append((t + LAT_ARRIVE, syms))
                word_index += 1

            # Gearbox
            arrival = None
            if self.pipe and self.pipe[0][0] == t:
                arrival = self.pipe.pop(0)[1]
            accepted = []
            if arrival is not None:
                room = b["QUEUE"] - len(self.backlog)
                accepted = arrival[:room]
                if len(arrival) > room:
                    drops.append((t + 1, len(arrival) - room))
            queue = self.backlog + accepted
            if len(queue) >= b["S"]:
                word = queue[:b["S"]]
                self.backlog = queue[b["S"]:]
                newest = word[-1]
                regular = len(queue) - len(accepted) < b["S"]
                out_words.append(dict(cycle=t + 3, symbols=word, side=newest["side"],
                                      sat=sum(s["clips"] for s in word),
                                      newest=newest["word"], regular=regular))
            else:
                self.backlog = queue
        return out_words, drops, tones, periods
