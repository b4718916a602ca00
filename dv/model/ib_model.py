# =============================================================================
# ib_model.py : reference model of the front end and CDC
# =============================================================================
"""Front end, CDC and coefficient generator, word by word.

Complex integers are kept as pairs of int64 arrays with the sample or bin
index last. The exact variant of a CDC stage divides instead of rounding and
uses real constants, which gives the double-precision filter with the same
coefficients.
"""

import math
import re
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

# -----------------------------------------------------------------------------
# Build parameters
# -----------------------------------------------------------------------------
W_ADC = 6
WE = 10
NPOL = 2
NLANE = 4
W_SATWORD = 16
SKEW_MAX = 15
G_COEF = 16
LAT_CDC_LIMIT = 96
PKG_PATH = Path(__file__).resolve().parents[2] / "rtl" / "common" / "ib_pkg.sv"


def package_cd_limits():
    """Dispersion limit per N, read from the build package."""
    text = PKG_PATH.read_text()
    body = text.split("CD_LIMIT_PSNM", 1)[1].split(";", 1)[0]
    limits = {int(n): int(v) for n, v in re.findall(r"N\s*==\s*(\d+)\)\s*\?\s*(\d+)", body)}
    if not limits:
        raise RuntimeError("no dispersion limit found in the build package")
    return limits


CD_LIMIT = package_cd_limits()
TWIDDLE_GRID = 256


@dataclass
class Build:
    n: int = 64
    wd: int = 11
    wt: int = 9
    wf: int = 6

    def __post_init__(self):
        self.n7 = 7 if self.n % 7 == 0 else 1
        self.n2 = self.n // self.n7
        self.m = int(round(math.log(self.n2, 4)))
        self.p = self.n // 2
        self.s = 7 * self.p // 8
        self.log2n = int(math.ceil(math.log2(self.n)))
        self.cd_taps_max = self.n - self.p + 1
        self.cd_limit = CD_LIMIT.get(self.n, self.n * 45 // 4)
        assert self.n7 * 4**self.m == self.n and self.m >= 2
        assert 9 <= self.wd <= 14 and 6 <= self.wt <= 12 and 4 <= self.wf <= 8


# -----------------------------------------------------------------------------
# Fixed point
# -----------------------------------------------------------------------------
def round_shift(x, k):
    """Round half up, then arithmetic shift right by k."""
    x = np.asarray(x, dtype=np.int64)
    if k <= 0:
        return x
    return (x + (np.int64(1) << (k - 1))) >> k


def saturate(x, w):
    """Clip to the w-bit two's complement range; also return the clip mask."""
    x = np.asarray(x, dtype=np.int64)
    hi = (1 << (w - 1)) - 1
    lo = -(1 << (w - 1))
    return np.clip(x, lo, hi), (x > hi) | (x < lo)


def requantize(re, im, shift, width, exact=False):
    """Round both parts by shift bits and clip to width; count clipped parts."""
    if exact:
        scale = float(2**shift)
        return re / scale, im / scale, np.zeros(np.shape(re)[:-1], dtype=np.int64)
    re, re_hit = saturate(round_shift(re, shift), width)
    im, im_hit = saturate(round_shift(im, shift), width)
    count = re_hit.sum(axis=-1) + im_hit.sum(axis=-1)
    return re, im, count.astype(np.int64)


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# -----------------------------------------------------------------------------
# Index maps
# -----------------------------------------------------------------------------
def pfa_in_index(p, n, n7):
    n2len = n // n7
    return (n2len * (p % n7) + n7 * (p // n7)) % n


def digit_rev4(k, m):
    r = 0
    for _ in range(m):
        r = (r << 2) | (k & 3)
        k >>= 2
    return r


def fft_drop(n7, inverse, stage):
    if stage == 0:
        return 0 if n7 == 1 else (1 if inverse else 2)
    return 1


# -----------------------------------------------------------------------------
# FFT constants
# -----------------------------------------------------------------------------
def quantize_constant(v, wt):
    u = 2 ** (wt - 1)
    return min(max(math.floor(v * u + 0.5), -u), u - 1)


def twiddle_tables(wt, exact=False):
    e = np.arange(TWIDDLE_GRID)
    cos = np.cos(2 * np.pi * e / TWIDDLE_GRID)
    sin = np.sin(2 * np.pi * e / TWIDDLE_GRID)
    if exact:
        u = 2 ** (wt - 1)
        return cos * u, sin * u
    tc = np.array([quantize_constant(v, wt) for v in cos], dtype=np.int64)
    ts = np.array([quantize_constant(v, wt) for v in sin], dtype=np.int64)
    return tc, ts


def dft7_constants(wt, exact=False):
    m = np.arange(4)
    cos = np.cos(2 * np.pi * m / 7)
    sin = np.sin(2 * np.pi * m / 7)
    if exact:
        u = 2 ** (wt - 1)
        return cos * u, sin * u
    c7 = np.array([quantize_constant(v, wt) for v in cos], dtype=np.int64)
    s7 = np.array([quantize_constant(v, wt) for v in sin], dtype=np.int64)
    return c7, s7


# -----------------------------------------------------------------------------
# FFT
# -----------------------------------------------------------------------------
class Fft:
    """ib_fft of the FFT unit document. Input in input order, output natural."""

    def __init__(self, build, inverse=False, exact=False):
        self.b = build
        self.inverse = inverse
        self.exact = exact
        self.u = 2 ** (build.wt - 1)
        # Largest magnitude of each stage before saturation, when set to a list
        self.peaks = None
        self.tc, self.ts = twiddle_tables(build.wt, exact)
        self.c7, self.s7 = dft7_constants(build.wt, exact)
        n, n7, n2, m = build.n, build.n7, build.n2, build.m
        # Output port k comes from sub-FFT k mod N7, position digit_rev4(k mod N2)
        self.out_src = np.array(
            [digit_rev4(k % n2, m) * n7 + (k % n7) for k in range(n)], dtype=np.int64)

    def _dft7(self, re, im):
        b = self.b
        wt = b.wt
        d0 = fft_drop(b.n7, self.inverse, 0)
        shape = re.shape[:-1]
        xr = re.reshape(shape + (b.n2, 7))
        xi = im.reshape(shape + (b.n2, 7))
        sr = {m: xr[..., m] + xr[..., 7 - m] for m in (1, 2, 3)}
        si = {m: xi[..., m] + xi[..., 7 - m] for m in (1, 2, 3)}
        dr = {m: xr[..., m] - xr[..., 7 - m] for m in (1, 2, 3)}
        di = {m: xi[..., m] - xi[..., 7 - m] for m in (1, 2, 3)}

        def c(r):
            return min(r % 7, 7 - r % 7)

        def sigma(r):
            return 1 if r % 7 <= 3 else -1

        zr = [None] * 7
        zi = [None] * 7
        u = self.u
        zr[0] = (xr[..., 0] + sr[1] + sr[2] + sr[3]) * u
        zi[0] = (xi[..., 0] + si[1] + si[2] + si[3]) * u
        yr = xr[..., 0] * u
        yi = xi[..., 0] * u
        sign = -1 if self.inverse else 1
        for k in (1, 2, 3):
            ar = sum(sr[m] * self.c7[c(m * k)] for m in (1, 2, 3))
            ai = sum(si[m] * self.c7[c(m * k)] for m in (1, 2, 3))
            br = sum(dr[m] * (sigma(m * k) * self.s7[c(m * k)]) for m in (1, 2, 3))
            bi = sum(di[m] * (sigma(m * k) * self.s7[c(m * k)]) for m in (1, 2, 3))
            # Z(k) = Y + A - jB forward, Y + A + jB inverse
            zr[k] = yr + ar + sign * bi
            zi[k] = yi + ai - sign * br
            zr[7 - k] = yr + ar - sign * bi
            zi[7 - k] = yi + ai + sign * br
        zr = np.stack(zr, axis=-1).reshape(re.shape)
        zi = np.stack(zi, axis=-1).reshape(im.shape)
        return self._stage(zr, zi, wt - 1 + d0)

    def _stage(self, re, im, shift):
        if self.peaks is not None and not self.exact:
            self.peaks.append(int(max(np.abs(round_shift(re, shift)).max(),
                                      np.abs(round_shift(im, shift)).max())))
        return requantize(re, im, shift, self.b.wd, self.exact)

    def _radix4(self, ar, ai):
        """N7 sub-FFTs along the last axis of shape (..., N7, N2)."""
        b = self.b
        u = self.u
        count = np.zeros(ar.shape[:-2], dtype=np.int64)
        for stage in range(1, b.m + 1):
            length = 4 ** (b.m - stage + 1)
            q = length // 4
            shape = ar.shape[:-1] + (b.n2 // length, 4, q)
            vr = ar.reshape(shape)
            vi = ai.reshape(shape)
            u0r, u1r, u2r, u3r = (vr[..., k, :] for k in range(4))
            u0i, u1i, u2i, u3i = (vi[..., k, :] for k in range(4))
            t0r, t0i = u0r + u2r, u0i + u2i
            t1r, t1i = u0r - u2r, u0i - u2i
            t2r, t2i = u1r + u3r, u1i + u3i
            t3r, t3i = u1r - u3r, u1i - u3i
            # -j t3 = t3.im - j t3.re
            if not self.inverse:
                y1r, y1i = t1r + t3i, t1i - t3r
                y3r, y3i = t1r - t3i, t1i + t3r
            else:
                y1r, y1i = t1r - t3i, t1i + t3r
                y3r, y3i = t1r + t3i, t1i - t3r
            ys = [(t0r + t2r, t0i + t2i), (y1r, y1i), (t0r - t2r, t0i - t2i), (y3r, y3i)]
            outr = []
            outi = []
            for r in range(4):
                yr, yi = ys[r]
                pr = np.empty_like(yr)
                pi = np.empty_like(yi)
                for j in range(q):
                    e = (r * j * (TWIDDLE_GRID // length))
                    if e == 0:
                        pr[..., j] = yr[..., j] * u
                        pi[..., j] = yi[..., j] * u
                    elif e == 64:
                        # -j y forward, +j y inverse
                        s = -1 if not self.inverse else 1
                        pr[..., j] = -s * yi[..., j] * u
                        pi[..., j] = s * yr[..., j] * u
                    else:
                        wr = self.tc[e]
                        wi = -self.ts[e] if not self.inverse else self.ts[e]
                        pr[..., j] = yr[..., j] * wr - yi[..., j] * wi
                        pi[..., j] = yr[..., j] * wi + yi[..., j] * wr
                outr.append(pr)
                outi.append(pi)
            pr = np.stack(outr, axis=-2).reshape(ar.shape)
            pi = np.stack(outi, axis=-2).reshape(ai.shape)
            flat_r = pr.reshape(pr.shape[:-2] + (-1,))
            flat_i = pi.reshape(pi.shape[:-2] + (-1,))
            rr, ri, hit = self._stage(flat_r, flat_i, b.wt)
            count = count + hit
            ar = rr.reshape(ar.shape)
            ai = ri.reshape(ai.shape)
        return ar, ai, count

    def __call__(self, re, im):
        """re, im: (..., N) in input order. Returns natural order and clip count."""
        b = self.b
        dtype = float if self.exact else np.int64
        re = np.asarray(re, dtype=dtype)
        im = np.asarray(im, dtype=dtype)
        count = np.zeros(re.shape[:-1], dtype=np.int64)
        if b.n7 == 7:
            re, im, count = self._dft7(re, im)
        # Sub-FFT k1 takes ports n2 N7 + k1
        shape = re.shape[:-1]
        ar = np.swapaxes(re.reshape(shape + (b.n2, b.n7)), -1, -2)
        ai = np.swapaxes(im.reshape(shape + (b.n2, b.n7)), -1, -2)
        ar, ai, hit = self._radix4(np.ascontiguousarray(ar), np.ascontiguousarray(ai))
        count = count + hit
        # Back to port order p = pos N7 + k1, then the output wiring
        flat_r = np.swapaxes(ar, -1, -2).reshape(shape + (b.n,))
        flat_i = np.swapaxes(ai, -1, -2).reshape(shape + (b.n,))
        return flat_r[..., self.out_src], flat_i[..., self.out_src], count


# -----------------------------------------------------------------------------
# Front end settings
# -----------------------------------------------------------------------------
# Fields of fe_cfg_t, most significant first: name, bits, count
FE_CFG_FIELDS = (
    ("skew", 4, NLANE),
    ("dc_freeze", 1, 1),
    ("iq_freeze", 1, 1),
    ("agc_freeze", 1, 1),
    ("dc_preset", 1, 1),
    ("iq_preset", 1, 1),
    ("agc_preset", 1, 1),
    ("dc_mu", 4, 1),
    ("iq_mu", 4, 1),
    ("agc_mu", 4, 1),
    ("agc_target", 16, 1),
    ("dc_init", 16, NLANE),
    ("iq_init", 16, NPOL),
    ("agc_init", 16, NLANE),
)


def agc_target_reset(build=None):
    """FE_AGC_TGT after reset, the same at every build."""
    return 0x2400


def agc_init_reset(build=None):
    """FE_AGC_PRE after reset: the settled gain with the ADC RMS 12 dB below full scale."""
    return agc_target_reset(build) >> 2


@dataclass
class FeConfig:
    skew: list = field(default_factory=lambda: [0] * NLANE)
    dc_freeze: int = 1
    iq_freeze: int = 1
    agc_freeze: int = 1
    dc_preset: int = 1
    iq_preset: int = 1
    agc_preset: int = 1
    dc_mu: int = 6
    iq_mu: int = 6
    agc_mu: int = 6
    agc_target: int = 0x3000
    dc_init: list = field(default_factory=lambda: [0] * NLANE)
    iq_init: list = field(default_factory=lambda: [0] * NPOL)
    agc_init: list = field(default_factory=lambda: [0x1000] * NLANE)

    @classmethod
    def default(cls, build=None):
        """Loops frozen at zero DC, zero rho and unit gain."""
        return cls()

    @classmethod
    def held(cls, build):
        """Loops frozen at zero DC, zero rho and the reset gain preset of the build."""
        return cls(agc_target=agc_target_reset(build), agc_init=[agc_init_reset(build)] * NLANE)

    @classmethod
    def adaptive(cls, build=None, target=None):
        """Every loop preset from block statistics and then tracking.

        The target defaults to the reset value of the build, or to 0x3000
        when no build is given.
        """
        if target is None:
            target = agc_target_reset(build) if build is not None else 0x3000
        return cls(dc_freeze=0, iq_freeze=0, agc_freeze=0, dc_preset=0, iq_preset=0,
                   agc_preset=0, dc_mu=6, iq_mu=6, agc_mu=5, agc_target=target)

    def pack(self, build=None):
        value = 0
        for name, bits, count in FE_CFG_FIELDS:
            items = getattr(self, name)
            if count == 1:
                items = [items]
            # Element i of a packed array sits at bits [i * bits +: bits]
            for item in reversed(list(items)):
                value = (value << bits) | (int(item) & ((1 << bits) - 1))
        return value


# -----------------------------------------------------------------------------
# Front end
# -----------------------------------------------------------------------------
def lg(x):
    return int(x).bit_length() - 1


def shift_left(x, k):
    """x << k for any integer k, a right shift being the floor."""
    return x << k if k >= 0 else x >> (-k)


def fe_tables(p):
    rc = [(1 << 21) // (2 * i + 257) for i in range(128)]
    rq = [0] * 64 + [math.isqrt(((1 << 31) * p) // (2 * i + 1)) for i in range(64, 256)]
    return rc, rq


def rs_int(x, k):
    return (x + (1 << (k - 1))) >> k if k > 0 else x


class Loop:
    """One adaptive state with the common update of the front end document."""

    GEAR_MAX = 15

    def __init__(self, init, lag, first_word):
        self.x = init << 16
        self.lag = lag
        self.first_word = first_word
        self.updates = 0

    def update(self, n, x_used, estimate, freeze, preset, mu):
        if n >= self.first_word + self.lag - 1 and not freeze:
            # Gear shift: s = min(mu, lg(k + 1)) after k applied updates
            gear = min(lg(self.updates + 1), self.GEAR_MAX)
            s = mu if preset else min(mu, gear)
            self.updates += 1
            self.x = x_used - (x_used >> s) + (estimate >> s)
        else:
            self.x = x_used


class FrontEnd:
    """ib_fe for one segment, all words after a datapath reset.

    The epoch bit is held for the whole segment, so no word is a reload word
    and the state used for a word is the state itself.
    """

    def __init__(self, build, cfg):
        self.b = build
        self.cfg = cfg
        self.rc, self.rq = fe_tables(build.p)
        self.cp = ((1 << 31) + build.p) // (2 * build.p)

    def run(self, adc):
        """adc (words, NLANE, P). Returns re, im (words, NPOL, P) and clip counts."""
        b = self.b
        cfg = self.cfg
        p = b.p
        words = adc.shape[0]
        adc = np.asarray(adc, dtype=np.int64)
        dc = [Loop(to_signed(cfg.dc_init[l], 16), 5, 0) for l in range(NLANE)]
        rho = [Loop(to_signed(cfg.iq_init[q], 16), 9, 5) for q in range(NPOL)]
        gain = [Loop(int(cfg.agc_init[l]) & 0xFFFF, 9, 14) for l in range(NLANE)]
        power = [0] * NLANE
        est_dc = {}
        est_rho = {}
        est_gain = {}
        out_re = np.zeros((words, NPOL, p), dtype=np.int64)
        out_im = np.zeros((words, NPOL, p), dtype=np.int64)
        clips = np.zeros(words, dtype=np.int64)
        stream = np.concatenate([np.zeros((NLANE, p), dtype=np.int64)]
                                + [adc[n] for n in range(words)], axis=1)
        lo, hi = -(1 << (b.wd - 1)), (1 << (b.wd - 1)) - 1
        for n in range(words):
            # Skew
            a = np.stack([stream[l, p + n * p - cfg.skew[l]:p + n * p - cfg.skew[l] + p]
                          for l in range(NLANE)])
            d_used = [loop.x for loop in dc]
            r_used = [rho_loop.x for rho_loop in rho]
            g_used = [loop.x for loop in gain]

            # DC removal
            y = np.stack([16 * a[l] - rs_int(d_used[l], 22) for l in range(NLANE)])

            # IQ orthogonalization
            v = y.copy()
            r = [to_signed((r_used[q] >> 16) & 0xFFFF, 16) for q in range(NPOL)]
            for q in range(NPOL):
                w = round_shift(y[2 * q] * r[q], 14)
                v[2 * q + 1] = y[2 * q + 1] - w

            # Gain, rounding and saturation
            z = np.empty_like(v)
            for l in range(NLANE):
                g = (g_used[l] >> 16) & 0xFFFF
                t = round_shift(v[l] * g, 22 - b.wd)
                z[l] = np.clip(t, lo, hi)
                clips[n] += int(np.count_nonzero(z[l] != t))
            out_re[n] = z[0::2]
            out_im[n] = z[1::2]

            # Statistics of word n
            for l in range(NLANE):
                s_x = int(a[l].sum())
                est_dc[(n, l)] = min(max((s_x * self.cp) >> 4, -(1 << 31)), (1 << 31) - 1)
            for q in range(NPOL):
                i_s = [rs_int(int(x), 2) for x in y[2 * q]]
                q_s = [rs_int(int(x), 2) for x in y[2 * q + 1]]
                s_iq = sum(i * j for i, j in zip(i_s, q_s))
                s_ii = sum(i * i for i in i_s)
                c = s_iq - rs_int(r[q] * s_ii, 14)
                h = max(s_ii, 1)
                e = lg(h)
                index = shift_left(h, 7 - e) - 128
                prod = c * self.rc[index]
                est = (r[q] << 16) + shift_left(prod, 17 - e)
                est_rho[(n, q)] = min(max(est, -(1 << 31)), (1 << 31) - 1)
            for l in range(NLANE):
                v_s = [rs_int(int(x), 2) for x in v[l]]
                s_vv = sum(x * x for x in v_s)
                # Power smoothed from the gain loop's first word on, in gears
                if n <= gain[l].first_word:
                    power[l] = s_vv
                else:
                    a = min(3, lg(n - gain[l].first_word + 1))
                    power[l] = power[l] - (power[l] >> a) + (s_vv >> a)
                h = max(power[l], 1)
                f = lg(h) >> 1
                index = shift_left(h, 6 - 2 * f)
                est = shift_left(cfg.agc_target * self.rq[index], 7 - f)
                est_gain[(n, l)] = min(est, (1 << 32) - 1)

            # Loop updates for word n + 1
            for l in range(NLANE):
                j = n - dc[l].lag + 1
                dc[l].update(n, d_used[l], est_dc.get((j, l), 0), cfg.dc_freeze,
                             cfg.dc_preset, cfg.dc_mu)
            for q in range(NPOL):
                j = n - rho[q].lag + 1
                rho[q].update(n, r_used[q], est_rho.get((j, q), 0), cfg.iq_freeze,
                              cfg.iq_preset, cfg.iq_mu)
            for l in range(NLANE):
                j = n - gain[l].lag + 1
                gain[l].update(n, g_used[l], est_gain.get((j, l), 0), cfg.agc_freeze,
                               cfg.agc_preset, cfg.agc_mu)
        self.state = dict(dc=[x.x for x in dc], rho=[x.x for x in rho], gain=[x.x for x in gain])
        return out_re, out_im, clips


# -----------------------------------------------------------------------------
# Commutator, multiply and discard
# -----------------------------------------------------------------------------
def osc_blocks(build, re, im):
    """Words (count, NPOL, P) to blocks (count, NPOL, N) in FFT input order."""
    zero = np.zeros_like(re[:1])
    prev_re = np.concatenate([zero, re[:-1]])
    prev_im = np.concatenate([zero, im[:-1]])
    block_re = np.concatenate([prev_re, re], axis=-1)
    block_im = np.concatenate([prev_im, im], axis=-1)
    perm = np.array([pfa_in_index(p, build.n, build.n7) for p in range(build.n)])
    return block_re[..., perm], block_im[..., perm]


def cmul(build, re, im, coef, exact=False):
    """Bins (count, NPOL, N) times coefficients (count, NPOL, N, 2)."""
    c = coef[..., 0]
    d = coef[..., 1]
    sr = re * c - im * d
    si = re * d + im * c
    yr, yi, count = requantize(sr, si, build.wf - 1, build.wd, exact)
    return yr, yi, count.sum(axis=-1)


def ifo(build, re, im, exact=False):
    """Inverse FFT output (count, NPOL, N) to the output word (count, NPOL, P)."""
    xr = re[..., build.p:]
    xi = im[..., build.p:]
    if build.wd > WE:
        yr, yi, count = requantize(xr, xi, build.wd - WE, WE, exact)
        return yr, yi, count.sum(axis=-1)
    scale = 2 ** (WE - build.wd)
    zero = np.zeros(xr.shape[:-2], dtype=np.int64)
    return xr * scale, xi * scale, zero


def cdc_run(build, re, im, coef, exact=False):
    """ib_cdc on the words of one segment. coef (count, NPOL, N, 2) per word."""
    dtype = float if exact else np.int64
    re = np.asarray(re, dtype=dtype)
    im = np.asarray(im, dtype=dtype)
    coef = np.asarray(coef, dtype=dtype)
    forward = Fft(build, inverse=False, exact=exact)
    inverse = Fft(build, inverse=True, exact=exact)
    perm = np.array([pfa_in_index(p, build.n, build.n7) for p in range(build.n)])

    block_re, block_im = osc_blocks(build, re, im)
    spec_re, spec_im, sat_fft = forward(block_re, block_im)
    wspec_re, wspec_im, sat_cmul = cmul(build, spec_re, spec_im, coef, exact)
    time_re, time_im, sat_ifft = inverse(wspec_re[..., perm], wspec_im[..., perm])
    out_re, out_im, sat_ifo = ifo(build, time_re, time_im, exact)
    sat = np.stack([sat_fft.sum(axis=-1), sat_cmul, sat_ifft.sum(axis=-1),
                    sat_ifo.sum(axis=-1) if sat_ifo.ndim > 1 else sat_ifo], axis=-1)
    return dict(spec_re=spec_re, spec_im=spec_im, wspec_re=wspec_re, wspec_im=wspec_im,
                out_re=out_re, out_im=out_im, sat=sat)


def cdc_gain(build):
    """Gain G of the subsystem document, input to output, for a unit response."""
    d0 = fft_drop(build.n7, False, 0) + fft_drop(build.n7, True, 0)
    return build.n * 2.0 ** (WE - build.wd) / 2.0 ** (2 * build.m + d0)


# -----------------------------------------------------------------------------
# Coefficient banks
# -----------------------------------------------------------------------------
def bank_reset_value(build):
    """Both banks after the chip reset: (bank, pol, bin, re/im)."""
    return np.zeros((2, NPOL, build.n, 2), dtype=np.int64)


def bank_from_response(build, response, scale=1.0):
    """Bins of a complex response (NPOL, N) rounded and clipped to WF bits."""
    u = 2 ** (build.wf - 1)
    values = np.asarray(response) * u * scale
    coef = np.stack([np.floor(values.real + 0.5), np.floor(values.imag + 0.5)], axis=-1)
    return np.clip(coef, -u, u - 1).astype(np.int64)


def bank_from_taps(build, taps, scale=1.0):
    """Causal taps (NPOL, T), T <= N - P + 1, in the multiply convention."""
    taps = np.asarray(taps, dtype=complex)
    assert taps.shape[-1] <= build.cd_taps_max
    return bank_from_response(build, np.fft.fft(taps, n=build.n, axis=-1), scale)


def bank_taps(build, coef):
    """Taps h(n) of a bank (NPOL, N, 2), all N of them, as the subsystem defines."""
    c = coef[..., 0] + 1j * coef[..., 1]
    return np.fft.ifft(c, axis=-1) / 2 ** (build.wf - 1)


def delay_bank(build, gain_code=None):
    """A pure delay of N/4 samples: C(k) = g (-j)^k, exact at any WF."""
    u = 2 ** (build.wf - 1)
    g = u - 1 if gain_code is None else gain_code
    k = np.arange(build.n)
    rot = (-1j) ** (k % 4)
    coef = np.stack([np.round(g * rot.real), np.round(g * rot.imag)], axis=-1)
    return np.broadcast_to(coef, (NPOL, build.n, 2)).astype(np.int64).copy()


# -----------------------------------------------------------------------------
# Dispersion
# -----------------------------------------------------------------------------
SAMPLE_RATE = 60e9 * 8 / 7
WAVELENGTH = 1550e-9
LIGHT_SPEED = 299792458.0


def spread_per_psnm():
    """Group delay spread across the band in samples per ps/nm."""
    return 1e-3 * WAVELENGTH**2 * SAMPLE_RATE**2 / LIGHT_SPEED


def bin_frequency(build):
    k = np.arange(build.n)
    return np.where(k < build.n // 2, k, k - build.n) / build.n


def cd_compensation_taps(build, disp_psnm):
    """Causal compensating taps for a channel of disp_psnm, N - P + 1 of them.

    The ideal response exp(+j theta) is taken on a fine grid, its centred
    impulse response is cut to |n| <= P/2 with a Hann taper at the ends and
    delayed by N/4 so that it is causal.
    """
    fine = 64 * build.n
    f = np.fft.fftfreq(fine)
    theta = np.pi * spread_per_psnm() * disp_psnm * f**2
    centred = np.fft.ifft(np.exp(1j * theta))
    half = build.p // 2
    n = np.arange(-half, half + 1)
    taps = centred[n % fine]
    edge = max(2, half // 8)
    taper = np.ones(len(n))
    ramp = 0.5 - 0.5 * np.cos(np.pi * (np.arange(edge) + 0.5) / edge)
    taper[:edge] = ramp
    taper[-edge:] = ramp[::-1]
    return taps * taper


def cd_bank(build, disp_psnm, scale=0.9):
    """Host bank for a dispersion, both polarizations alike."""
    taps = cd_compensation_taps(build, disp_psnm)
    coef = bank_from_taps(build, np.stack([taps, taps]), scale)
    return coef


# -----------------------------------------------------------------------------
# Measures
# -----------------------------------------------------------------------------
def snr_db(out, ref):
    """SNR of out against ref after the best complex gain, per polarization."""
    out = np.asarray(out)
    ref = np.asarray(ref)
    gain = np.vdot(out, ref) / np.vdot(out, out)
    err = gain * out - ref
    return 10 * np.log10(np.sum(np.abs(ref) ** 2) / np.sum(np.abs(err) ** 2))


# -----------------------------------------------------------------------------
# Coefficient generator
# -----------------------------------------------------------------------------
W_TURN = 36
W_GEN = 18
GEN_Q = 14


def gen_step(n):
    """Phase step S of the generator, Q0.36 turns per ps/nm and bin squared."""
    return int(round(spread_per_psnm() * 2**W_TURN / (2 * n * n)))


def gen_cos_table():
    return [math.floor(2**GEN_Q * math.cos(2 * math.pi * j / 2048) + 0.5) for j in range(513)]


def quadrant_phasor(quarter_table, quarter, e):
    """(re, im) of a unit phasor at e steps of a turn of 4 quarter steps."""
    e %= 4 * quarter
    qd, j = divmod(e, quarter)
    a = quarter_table[j]
    b = quarter_table[quarter - j]
    return ((a, b), (-b, a), (-a, -b), (b, -a))[qd]


class Generator:
    """ib_cdest: one bank from a dispersion value, as the generator document."""

    def __init__(self, build):
        b = build
        self.b = b
        self.limit = b.cd_limit
        self.step = gen_step(b.n)
        self.cos = gen_cos_table()
        self.tw = [math.floor(2**GEN_Q * math.cos(2 * math.pi * j / b.n) + 0.5)
                   for j in range(b.n // 4 + 1)]
        self.radices = [4] * b.m + ([7] if b.n7 == 7 else [])
        self.c7 = [math.floor(2**GEN_Q * math.cos(2 * math.pi * m / 7) + 0.5) for m in range(4)]
        self.s7 = [math.floor(2**GEN_Q * math.sin(2 * math.pi * m / 7) + 0.5) for m in range(4)]
        t_wf = 2 ** (b.wf - 1) - 1
        g_num, g_den = (8, 7) if b.n7 == 7 else (1, 1)
        self.out_gain = (2 * t_wf * 2 ** (GEN_Q - b.wf) * g_num + g_den) // (2 * g_den)

    def clamp(self, disp):
        if abs(disp) <= self.limit:
            return disp, False
        return (self.limit if disp > 0 else -self.limit), True

    def phasors(self, disp):
        n = self.b.n
        out = np.zeros((n, 2), dtype=np.int64)
        for k in range(n):
            kc = k if k < n // 2 else k - n
            phi = (self.step * disp * kc * kc - (k % 4) * 2**34) % 2**W_TURN
            idx = ((phi + 2**24) // 2**25) % 2048
            out[k] = quadrant_phasor(self.cos, 512, idx)
        return out

    def twiddle(self, e, inverse):
        re, im = quadrant_phasor(self.tw, self.b.n // 4, e)
        return (re, im) if inverse else (re, -im)

    def window(self, n_index, on):
        n = self.b.n
        if n_index > n // 2:
            return 0
        if not on:
            return 2**GEN_Q
        e = n // 16
        ramp = [math.floor(2**GEN_Q * (0.5 - math.cos(math.pi * (i + 1) / (e + 1)) / 2) + 0.5)
                for i in range(e)]
        if n_index < e:
            return ramp[n_index]
        if n // 2 - n_index < e:
            return ramp[n // 2 - n_index]
        return 2**GEN_Q

    def dft_small(self, u, r, inverse):
        """v_p = sum u_q w_r^(qp), exact for r = 4, rounded once for r = 7."""
        v = []
        for p in range(r):
            sr = 0
            si = 0
            for q in range(r):
                ur, ui = u[q]
                if r == 4:
                    e = (q * p) % 4
                    # w_4 = +j inverse, -j forward
                    if not inverse:
                        e = (-e) % 4
                    wr, wi = ((1, 0), (0, 1), (-1, 0), (0, -1))[e]
                    sr += ur * wr - ui * wi
                    si += ur * wi + ui * wr
                else:
                    e = (q * p) % 7
                    m = min(e, 7 - e)
                    s = 1 if e <= 3 else -1
                    if not inverse:
                        s = -s
                    wr, wi = self.c7[m], s * self.s7[m]
                    sr += ur * wr - ui * wi
                    si += ur * wi + ui * wr
            if r == 7:
                sr, si = rs_int(sr, GEN_Q), rs_int(si, GEN_Q)
            v.append((sr, si))
        return v

    @staticmethod
    def _mul_round(v, f, shift, width):
        vr, vi = v
        fr, fi = f
        lo, hi = -(1 << (width - 1)), (1 << (width - 1)) - 1
        yr = rs_int(vr * fr - vi * fi, shift)
        yi = rs_int(vr * fi + vi * fr, shift)
        return min(max(yr, lo), hi), min(max(yi, lo), hi)

    def time_index(self):
        """Time index n(pos) after the inverse transform: mixed-radix digit reversal."""
        n = self.b.n
        result = []
        for pos in range(n):
            value = pos
            # Digits of pos, last stage radix least significant
            digits = []
            for r in reversed(self.radices):
                digits.append(value % r)
                value //= r
            # Reversed: the first stage's digit is least significant in time
            index = 0
            weight = 1
            for r, d in zip(self.radices, reversed(digits)):
                index += d * weight
                weight *= r
            result.append(index)
        return result

    def generate(self, disp, window=False):
        """Bank (NPOL, N, 2), the value in use and the clamp flag."""
        b = self.b
        n = b.n
        used, clamped = self.clamp(disp)
        x = [tuple(int(v) for v in row) for row in self.phasors(used)]
        radices = self.radices
        stages = len(radices)
        spans = [int(np.prod(radices[:s])) for s in range(stages)]
        tindex = self.time_index()

        # Inverse transform
        for s in range(stages):
            r = radices[s]
            span = spans[s]
            d = 2 if r == 4 else 3
            y = [None] * n
            for c in range(n // r):
                u = [x[c + q * (n // r)] for q in range(r)]
                v = self.dft_small(u, r, inverse=True)
                for p in range(r):
                    pos = r * c + p
                    if s < stages - 1:
                        f = self.twiddle((c - c % span) * p, inverse=True)
                    else:
                        f = (self.window(tindex[pos], window), 0)
                    y[pos] = self._mul_round(v[p], f, GEN_Q + d, W_GEN)
            x = y
        self.time_response = x

        # Forward transform, stages in reverse order
        for s in reversed(range(stages)):
            r = radices[s]
            y = [None] * n
            for c in range(n // r):
                u = [x[r * c + p] for p in range(r)]
                v = self.dft_small(u, r, inverse=False)
                for q in range(r):
                    pos = c + q * (n // r)
                    if s > 0:
                        c2, p2 = divmod(pos, 4)
                        f = self.twiddle((c2 - c2 % spans[s - 1]) * p2, inverse=False)
                        y[pos] = self._mul_round(v[q], f, GEN_Q, W_GEN)
                    else:
                        y[pos] = self._mul_round(v[q], (self.out_gain, 0), 28 - b.wf, b.wf)
            x = y
        coef = np.array(x, dtype=np.int64)
        return np.stack([coef, coef]), used, clamped

    def duration(self):
        """Clocks from the start to the swap request."""
        n = self.b.n
        return 2 + (n // 32 + 3) + 2 * sum(n // (8 * r) + 6 for r in self.radices) + 2 * n // 16
