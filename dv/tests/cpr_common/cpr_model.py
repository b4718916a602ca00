# =============================================================================
# cpr_model.py : bit-exact model of the carrier phase recovery
# =============================================================================
"""Bit-exact model of the carrier phase recovery, written from its
specification. Symbols are integer arrays per polarization; settings are
given per input word as the pending values with the word's epoch bit."""

import numpy as np

W_SYM = 10
WINDOW = 32
HALF = 16
COARSE = 16
FINE = 8
SYM_UNIT = 1 << (W_SYM - 4)
MS = int(np.log2(SYM_UNIT)) - 6
LEVEL = SYM_UNIT >> MS
TURN = 2048
QUARTER = 512
FINE_STEP_DEG = 10 * 360.0 / TURN

# Phasor units and the clipped distance
TEST_UNIT = 64
TEST_SHIFT = int(np.log2(TEST_UNIT)) + MS
DIST_BITS = 5
DIST_SHIFT = int(np.log2(LEVEL)) - DIST_BITS
D_MAX = (1 << DIST_BITS) - 1
DEROT_UNIT = 64
DEROT_SHIFT = int(np.log2(DEROT_UNIT))


def rs(v, k):
    return (v + (1 << (k - 1))) >> k


def sat(v, w=W_SYM):
    lo, hi = -(1 << (w - 1)), (1 << (w - 1)) - 1
    return np.clip(v, lo, hi), (v < lo) | (v > hi)


def phasor(a, unit):
    ang = 2.0 * np.pi * np.asarray(a, dtype=np.float64) / TURN
    return (np.floor(unit * np.cos(ang) + 0.5).astype(np.int64),
            np.floor(unit * np.sin(ang) + 0.5).astype(np.int64))


def metric(xr, xi, a):
    """Metric of symbols (xr, xi) at test phases a; broadcasting."""
    c, s = phasor(a, TEST_UNIT)
    vr = rs(xr * c + xi * s, TEST_SHIFT)
    vi = rs(xi * c - xr * s, TEST_SHIFT)

    def dist(v):
        u = np.abs(v)
        e = np.where(u < 2 * LEVEL, np.abs(u - LEVEL), np.abs(u - 3 * LEVEL))
        return np.minimum(e >> DIST_SHIFT, D_MAX)

    dr, di = dist(vr), dist(vi)
    return dr * dr + di * di


class Settings:
    def __init__(self, bypass=0, slip_thr=0, phase=0):
        self.bypass = int(bypass)
        self.slip_thr = int(slip_thr)
        self.phase = int(phase)


def active_settings(pending, epochs, reset_cfg, reset_epoch):
    """Active settings per word by the epoch rule."""
    act, ep = reset_cfg, reset_epoch
    out = []
    for cfg, e in zip(pending, epochs):
        if e != ep:
            act, ep = cfg, e
        out.append(act)
    return out


def run_pol(xr, xi, s_word, active):
    """One polarization. xr, xi: int arrays of nwords * S symbols."""
    nwords = len(xr) // s_word
    nseg = -(-s_word // WINDOW)
    seg = s_word // nseg
    assert nseg * seg == s_word
    pad = 2 * WINDOW
    pr = np.concatenate([np.zeros(pad, np.int64), np.asarray(xr, np.int64)])
    pi = np.concatenate([np.zeros(pad, np.int64), np.asarray(xi, np.int64)])

    def sym(t):  # padded index of symbol t (t may be negative)
        return np.asarray(t) + pad

    coarse_ph = 32 * np.arange(COARSE)
    centres = np.arange(nwords * s_word) - HALF
    raw = np.zeros(len(centres), np.int64)
    coarse_win = np.zeros(len(centres), np.int64)
    fine_win = np.zeros(len(centres), np.int64)
    for w in range(nwords):
        for i in range(nseg):
            t0 = w * s_word - HALF + i * seg
            cw = sym(np.arange(t0 + seg // 2 - 15, t0 + seg // 2 + 17))
            sc = metric(pr[cw][:, None], pi[cw][:, None], coarse_ph[None, :]).sum(axis=0)
            k = int(np.argmin(sc))
            af = 32 * k + 10 * np.arange(FINE) - 35
            span = sym(np.arange(t0 - 15, t0 + seg + 16))
            mf = metric(pr[span][:, None], pi[span][:, None], af[None, :])
            csum = np.concatenate([np.zeros((1, FINE), np.int64), np.cumsum(mf, axis=0)])
            for l in range(seg):
                sf = csum[l + WINDOW] - csum[l]
                j = int(np.argmin(sf))
                c = w * s_word + i * seg + l
                raw[c] = af[j] % QUARTER
                coarse_win[c] = k
                fine_win[c] = j

    # unwrap
    phi = np.zeros(len(centres), np.int64)
    slip = np.zeros(len(centres), bool)
    step = np.zeros(len(centres), np.int64)
    prev_r, quad = 0, 0
    for c in range(len(centres)):
        d = int(raw[c]) - prev_r
        q = 1 if d < -256 else (-1 if d > 256 else 0)
        quad = (quad + q) % 4
        thr = active[c // s_word].slip_thr
        slip[c] = 256 < abs(d) <= 256 + thr
        step[c] = q
        phi[c] = (512 * quad + raw[c]) % TURN
        prev_r = int(raw[c])

    # derotation
    bypass = np.array([active[c // s_word].bypass for c in range(len(centres))], bool)
    pb = np.array([((active[c // s_word].phase + 16) >> 5) % TURN for c in range(len(centres))])
    use = np.where(bypass, pb, phi)
    cc, ss = phasor(use, DEROT_UNIT)
    xcr, xci = pr[sym(centres)], pi[sym(centres)]
    yr, clr = sat(rs(xcr * cc + xci * ss, DEROT_SHIFT))
    yi, cli = sat(rs(xci * cc - xcr * ss, DEROT_SHIFT))
    slip &= ~bypass
    return dict(yr=yr, yi=yi, clip=clr.astype(int) + cli.astype(int), slip=slip,
                phi=phi, raw=raw, step=step, coarse=coarse_win, fine=fine_win,
                centre_r=xcr, centre_i=xci)


def run(x, s_word, pending, epochs, reset_cfg, reset_epoch=0):
    """x: array [npol][2][nsym] of ints (re, im). Returns per-pol results and
    per-word sat counts and slip bits."""
    active = active_settings(pending, epochs, reset_cfg, reset_epoch)
    res = [run_pol(x[p][0], x[p][1], s_word, active) for p in range(len(x))]
    nwords = len(x[0][0]) // s_word
    satw = np.zeros(nwords, np.int64)
    slipw = np.zeros((len(x), nwords), np.int64)
    for p, r in enumerate(res):
        satw += r["clip"].reshape(nwords, s_word).sum(axis=1)
        slipw[p] = r["slip"].reshape(nwords, s_word).any(axis=1)
    return res, satw, slipw
