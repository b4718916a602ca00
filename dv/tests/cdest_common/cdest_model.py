# =============================================================================
# cdest_model.py : coefficient generator reference model
# =============================================================================
import numpy as np

FS = 60e9 * 8 / 7
LAMBDA = 1550e-9
C_LIGHT = 299792458.0
SPREAD = 1e-3 * LAMBDA**2 * FS**2 / C_LIGHT   # samples per ps/nm

W_PHASE = 36
W_INDEX = 11
W_GEN = 18
Q = 14
G = 4


def limit_psnm(n):
    return {64: 600, 256: 3000, 448: 5300}.get(n, n * 45 // 4)


def round_shift(x, k):
    x = np.asarray(x, dtype=object)
    return (x + (1 << (k - 1))) >> k if k > 0 else x


def sat(x, w):
    hi = (1 << (w - 1)) - 1
    lo = -(1 << (w - 1))
    return np.minimum(np.maximum(x, lo), hi)


def rq(re, im, k, w):
    return sat(round_shift(re, k), w), sat(round_shift(im, k), w)


class Build:
    def __init__(self, n, wf, limit=None):
        self.n = n
        self.wf = wf
        self.n7 = 7 if n % 7 == 0 else 1
        self.m = int(round(np.log(n // self.n7) / np.log(4)))
        self.limit = limit_psnm(n) if limit is None else limit
        self.kph = int(np.round(SPREAD * 2.0**W_PHASE / (2 * n * n)))
        self.edge = n // 16
        self.phase_table = [int(np.round(2**Q * np.cos(2 * np.pi * j / 2**W_INDEX))) for j in range(2**(W_INDEX - 2) + 1)]
        self.twiddle_table = [int(np.round(2**Q * np.cos(2 * np.pi * j / n))) for j in range(n // 4 + 1)]
        self.c7 = [int(np.round(2**Q * np.cos(2 * np.pi * m / 7))) for m in range(4)]
        self.s7 = [int(np.round(2**Q * np.sin(2 * np.pi * m / 7))) for m in range(4)]
        self.ramp = [int(np.round(2**Q * (0.5 - 0.5 * np.cos(np.pi * (i + 1) / (self.edge + 1))))) for i in range(self.edge)]
        t = (1 << (wf - 1)) - 1
        num, den = (8, 7) if self.n7 == 7 else (1, 1)
        self.out_shift = 28 - wf
        self.out_gain = (2 * t * (1 << (14 - wf)) * num + den) // (2 * den)
        # radices of the inverse transform, in order
        self.radix = [4] * self.m + ([7] if self.n7 == 7 else [])
        self.span = []
        r = 1
        for x in self.radix:
            self.span.append(r)
            r *= x

    # quarter-wave lookups
    def phasor(self, idx):
        h = 1 << (W_INDEX - 2)
        qd = idx >> (W_INDEX - 2)
        j = idx & (h - 1)
        a = self.phase_table[j]
        b = self.phase_table[h - j]
        return [(a, b), (-b, a), (-a, -b), (b, -a)][qd]

    def twiddle(self, e, inverse):
        q = self.n // 4
        qd = e // q
        j = e - qd * q
        a = self.twiddle_table[j]
        b = self.twiddle_table[q - j]
        c, s = [(a, b), (-b, a), (-a, -b), (b, -a)][qd]
        return (c, s) if inverse else (c, -s)

    def clamp(self, disp):
        if disp > self.limit:
            return self.limit, True
        if disp < -self.limit:
            return -self.limit, True
        return disp, False

    def spectrum(self, disp):
        n = self.n
        a = self.kph * disp
        re = np.zeros(n, dtype=object)
        im = np.zeros(n, dtype=object)
        mask = (1 << W_PHASE) - 1
        for k in range(n):
            kc = k if k < n // 2 else k - n
            ph = (a * kc * kc - (k % 4) * (1 << (W_PHASE - 2))) & mask
            idx = ((ph + (1 << (W_PHASE - W_INDEX - 1))) >> (W_PHASE - W_INDEX)) & ((1 << W_INDEX) - 1)
            re[k], im[k] = self.phasor(idx)
        return re, im

    def window(self, t, window_on):
        n = self.n
        if t > n // 2:
            return 0
        if window_on:
            if t < self.edge:
                return self.ramp[t]
            if n // 2 - t < self.edge:
                return self.ramp[n // 2 - t]
        return 1 << Q

    def dft(self, ur, ui, r, inverse):
        # ur, ui: lists of r arrays, returns lists of r arrays (exact for radix 4)
        vr, vi = [], []
        for p in range(r):
            sr = 0
            si = 0
            for q in range(r):
                e = (q * p) % r
                if r == 4:
                    # multiply by (+j)^e inverse, (-j)^e forward
                    k = e if inverse else (4 - e) % 4
                    cr, ci = [(ur[q], ui[q]), (-ui[q], ur[q]), (-ur[q], -ui[q]), (ui[q], -ur[q])][k]
                    sr = sr + cr
                    si = si + ci
                else:
                    m = min(e, 7 - e)
                    c = self.c7[m]
                    s = self.s7[m] * (1 if e <= 3 else -1)
                    if not inverse:
                        s = -s
                    sr = sr + ur[q] * c - ui[q] * s
                    si = si + ur[q] * s + ui[q] * c
            if r == 7:
                sr = round_shift(sr, Q)
                si = round_shift(si, Q)
            vr.append(sr)
            vi.append(si)
        return vr, vi

    def digits_to_time(self, pos):
        # time index held at position pos after the inverse transform
        rad = self.radix
        d = []
        x = pos
        for r in reversed(rad):
            d.append(x % r)
            x //= r
        # d[0] is the last stage digit, d[-1] the first stage digit
        n = 0
        w = 1
        for i, r in enumerate(rad):
            n += d[len(rad) - 1 - i] * w
            w *= r
        return n

    def generate(self, disp, window_on, trace=None):
        n = self.n
        used, clamped = self.clamp(disp)
        xr, xi = self.spectrum(used)
        rad = self.radix
        ns = len(rad)
        stages = [('dif', i) for i in range(ns)] + [('dit', i) for i in reversed(range(ns))]
        peak = 0
        for si, (kind, s) in enumerate(stages):
            r = rad[s]
            span = self.span[s]
            nb = n // r
            yr = np.zeros(n, dtype=object)
            yi = np.zeros(n, dtype=object)
            last = si == len(stages) - 1
            for c in range(nb):
                if kind == 'dif':
                    ur = [xr[c + q * nb] for q in range(r)]
                    ui = [xi[c + q * nb] for q in range(r)]
                    out = [r * c + p for p in range(r)]
                else:
                    ur = [xr[r * c + p] for p in range(r)]
                    ui = [xi[r * c + p] for p in range(r)]
                    out = [c + q * nb for q in range(r)]
                vr, vi = self.dft(ur, ui, r, kind == 'dif')
                for p in range(r):
                    pos = out[p]
                    if kind == 'dif':
                        if s == ns - 1:
                            mr, mi = self.window(self.digits_to_time(pos), window_on), 0
                        else:
                            mr, mi = self.twiddle(((c - c % span) * p) % n, True)
                        drop = 2 if r == 4 else 3
                        sh, w = Q + drop, W_GEN
                    elif last:
                        mr, mi = self.out_gain, 0
                        sh, w = self.out_shift, self.wf
                    else:
                        # pre-twiddle of the next inverse-order stage
                        nr = rad[s - 1]
                        nspan = self.span[s - 1]
                        cn, pn = pos // nr, pos % nr
                        mr, mi = self.twiddle(((cn - cn % nspan) * pn) % n, False)
                        sh, w = Q, W_GEN
                    pr = vr[p] * mr - vi[p] * mi
                    pi = vr[p] * mi + vi[p] * mr
                    yr[pos], yi[pos] = rq(pr, pi, sh, w)
            xr, xi = yr, yi
            peak = max(peak, max(abs(int(v)) for v in np.r_[xr, xi]))
            if trace is not None:
                trace.append((kind, r, np.array(xr, dtype=np.int64) + 1j * np.array(xi, dtype=np.int64)))
        return np.array(xr, dtype=np.int64), np.array(xi, dtype=np.int64), used, clamped, peak
