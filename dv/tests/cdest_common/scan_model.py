# =============================================================================
# scan_model.py : dispersion scan reference model
# =============================================================================
import math

import numpy as np

LANES = 16
BINS = 8
SETUP_FIRST = 6     # first take after the start clock
GROUP_GAP = 22      # next group after the last chunk read
RESULT = 17         # result after the last chunk read
W_TURN = 24
W_INDEX = 8
Q_SCAN = 8
PROD_BITS = 16
CORR_SHIFT = 10
W_SCORE = 40


def round_shift(x, k):
    return (x + (1 << (k - 1))) >> k


class Scan:
    def __init__(self, n, wd, limit, phase_step):
        self.n = n
        self.wd = wd
        self.limit = limit
        self.window = n // 8
        self.first = 3 * n // 8
        self.chunks = self.window // BINS
        self.slope = phase_step * 7 * n // 4
        self.prod_shift = 2 * wd - 14
        self.table = [int(math.floor(2**Q_SCAN * math.cos(2 * math.pi * j / 2**W_INDEX) + 0.5))
                      for j in range(2 ** (W_INDEX - 2) + 1)]

    # products of the window, both polarizations summed
    def products(self, spec):
        # spec[pol][k] = (re, im) integers, natural bins
        out = []
        for j in range(self.window):
            k = self.first + j
            sr = 0
            si = 0
            for pol in range(2):
                ar, ai = spec[pol][k]
                br, bi = spec[pol][k + self.n // 8]
                sr += ar * br + ai * bi
                si += ai * br - ar * bi
            out.append((round_shift(sr, self.prod_shift), round_shift(si, self.prod_shift)))
        return out

    def candidate(self, base, step, i):
        raw = base + i * step
        if raw > self.limit:
            return self.limit, True
        if raw < -self.limit:
            return -self.limit, True
        return raw, False

    def phasor(self, theta):
        m = ((theta + (1 << (W_TURN - W_INDEX - 1))) >> (W_TURN - W_INDEX)) & ((1 << W_INDEX) - 1)
        h = 1 << (W_INDEX - 2)
        qd = m >> (W_INDEX - 2)
        j = m & (h - 1)
        a = self.table[j]
        b = self.table[h - j]
        return [(a, b), (-b, a), (-a, -b), (b, -a)][qd]

    def energy(self, prods, disp):
        sigma = ((self.slope * disp) >> 12) & ((1 << W_TURN) - 1)
        cr = 0
        ci = 0
        for j, (pr, pi) in enumerate(prods):
            rr, ri = self.phasor((sigma * j) & ((1 << W_TURN) - 1))
            cr += pr * rr - pi * ri
            ci += pr * ri + pi * rr
        assert abs(cr) < 2**29 and abs(ci) < 2**29
        return round_shift(cr, CORR_SHIFT) ** 2 + round_shift(ci, CORR_SHIFT) ** 2

    # clocks at which blocks are taken, relative to the start clock
    def schedule(self, valid, count, blocks):
        count = max(count, 1)
        blocks = max(blocks, 1)
        groups = (count + LANES - 1) // LANES
        earliest = SETUP_FIRST
        takes = []
        last_read = None
        for g in range(groups):
            group_takes = []
            for _ in range(blocks):
                t = earliest
                while not valid(t):
                    t += 1
                group_takes.append(t)
                earliest = t + self.chunks
            last_read = group_takes[-1] + self.chunks
            takes.append(group_takes)
            earliest = last_read + GROUP_GAP
        return takes, last_read + RESULT

    def run(self, base, step, count, blocks, valid, block_at):
        """valid(t) and block_at(t) give the spectrum presented in clock t after the start."""
        takes, result_clock = self.schedule(valid, count, blocks)
        count = max(count, 1)
        best = None
        scores = []
        prod_cache = {}
        for g, group_takes in enumerate(takes):
            for lane in range(LANES):
                i = g * LANES + lane
                if i >= count:
                    break
                disp, over = self.candidate(base, step, i)
                score = 0
                for t in group_takes:
                    key = block_at(t)[0]
                    if key not in prod_cache:
                        prod_cache[key] = self.products(block_at(t)[1])
                    score = min(score + self.energy(prod_cache[key], disp), 2**W_SCORE - 1)
                scores.append(score)
                if best is None or score > best[0]:
                    best = (score, disp, over, i)
        score, disp, over, index = best
        return {
            "disp": disp,
            "over": over,
            "index": index,
            "tone": score >> 8,
            "result_clock": result_clock,
            "takes": takes,
            "scores": scores,
        }


def channel_ramp_turns(n, phase_step, disp, j):
    # phase of X(k) X*(k + N/8) put by a link of dispersion disp, in turns
    return -(phase_step * disp * (7 * n // 4) * j) / 2.0**36


def synthetic_block(rng, scan, phase_step, disp, noise, amplitude=300, wd=11):
    """Spectrum with a clock tone of a link of dispersion disp in the scan window."""
    n = scan.n
    lim = (1 << (wd - 1)) - 1

    def code(x):
        return int(np.clip(np.round(x), -lim, lim))

    spec = [[(int(rng.integers(-lim, lim + 1)), int(rng.integers(-lim, lim + 1))) for _ in range(n)]
            for _ in range(2)]
    offset = rng.uniform(0, 1)
    for pol in range(2):
        for j in range(scan.window):
            k = scan.first + j
            a = amplitude * (0.5 + rng.uniform(0, 1))
            alpha = rng.uniform(0, 2 * np.pi)
            phi = 2 * np.pi * (channel_ramp_turns(n, phase_step, disp, j) + offset)
            low = a * np.exp(1j * alpha) + noise * (rng.normal() + 1j * rng.normal())
            high = a * np.exp(1j * (alpha - phi)) + noise * (rng.normal() + 1j * rng.normal())
            spec[pol][k] = (code(low.real), code(low.imag))
            spec[pol][k + n // 8] = (code(high.real), code(high.imag))
    return spec
