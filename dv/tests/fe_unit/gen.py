#!/usr/bin/env python3
# =============================================================================
# gen.py : front-end unit test stimulus and expected values
# =============================================================================
"""Write the phases of the front-end unit test into the build folder.

A phase is checked in one of two ways. In an exact phase every loop is
frozen at its register value for the words that are compared, so each output
word follows directly from the skewed input and the fixed DC, rho and gain,
and the expected words are computed here. In a repeat phase the loops adapt;
the testbench plays the stimulus twice with different gap patterns and
requires the same output words, and the property checks (zero mean, rho equal
to the injected quadrature skew, RMS at the target) come from the injected
channel alone.
"""

import argparse
import math
import os

import numpy as np

FIELDS = ["dc_freeze", "iq_freeze", "agc_freeze", "dc_preset", "iq_preset",
          "agc_preset", "dc_mu", "iq_mu", "agc_mu", "agc_target"]
SKIP = None


def settings(**changes):
    cfg = {
        "skew": [0, 0, 0, 0],
        "dc_freeze": 1, "iq_freeze": 1, "agc_freeze": 1,
        "dc_preset": 1, "iq_preset": 1, "agc_preset": 1,
        "dc_mu": 4, "iq_mu": 4, "agc_mu": 4,
        "agc_target": 0x4000,
        "dc_init": [0, 0, 0, 0],
        "iq_init": [0, 0],
        "agc_init": [0x1000] * 4,
    }
    cfg.update(changes)
    return cfg


def settings_line(cfg):
    values = list(cfg["skew"]) + [cfg[f] for f in FIELDS]
    values += [x & 0xFFFF for x in cfg["dc_init"]]
    values += [x & 0xFFFF for x in cfg["iq_init"]]
    values += [x & 0xFFFF for x in cfg["agc_init"]]
    return " ".join(str(int(x)) for x in values)


def adc_line(word, p):
    value = 0
    for lane in range(4):
        for k in range(p):
            value |= (int(word[lane, k]) & 0x3F) << (6 * (p * lane + k))
    return f"{value:0{(24 * p + 3) // 4}x}"


def out_line(expected, p, wd):
    if expected is SKIP:
        return "skip 0"
    z, clipped = expected
    value = 0
    mask = (1 << wd) - 1
    for pol in range(2):
        for k in range(p):
            base = (pol * p + k) * 2 * wd
            value |= (int(z[2 * pol, k]) & mask) << base
            value |= (int(z[2 * pol + 1, k]) & mask) << (base + wd)
    return f"{value:0{(4 * p * wd + 3) // 4}x} {clipped}"


def skewed(words, skews_per_word, p):
    """Skewed samples by direct indexing into the valid-sample stream."""
    stream = words.transpose(1, 0, 2).reshape(4, -1)
    out = np.zeros_like(words)
    for n in range(words.shape[0]):
        for lane in range(4):
            d = skews_per_word[n][lane]
            for k in range(p):
                m = n * p + k - d
                out[n, lane, k] = stream[lane, m] if m >= 0 else 0
    return out


def signed16(x):
    x &= 0xFFFF
    return x - 0x10000 if x & 0x8000 else x


def fixed_word(a, cfg, wd):
    """One output word with DC, rho and gain held at their register values."""
    def rs(x, k):
        return (x + (1 << (k - 1))) >> k

    y = np.stack([16 * a[lane] - rs(signed16(cfg["dc_init"][lane]) << 16, 22) for lane in range(4)])
    v = y.copy()
    for pol in range(2):
        v[2 * pol + 1] = y[2 * pol + 1] - rs(y[2 * pol] * signed16(cfg["iq_init"][pol]), 14)
    t = np.stack([rs(v[lane] * (cfg["agc_init"][lane] & 0xFFFF), 22 - wd) for lane in range(4)])
    z = np.clip(t, -(1 << (wd - 1)), (1 << (wd - 1)) - 1)
    return z, int((z != t).sum())


def init_status(cfg):
    return [x & 0xFFFF for x in cfg["dc_init"] + cfg["iq_init"] + cfg["agc_init"]]


class Phase:
    def __init__(self, name, p, wd, folder):
        self.name, self.p, self.wd, self.folder = name, p, wd, folder

    def write(self, mode, cfg_a, cfg_b, switch, gaps, segments, reset_at=-1, checks=(),
              status=None):
        path = os.path.join(self.folder, f"{self.name}_")
        with open(path + "cfg.txt", "w") as f:
            f.write(f"{mode} {switch} {reset_at} {gaps}\n")
            f.write(settings_line(cfg_a) + "\n")
            f.write(settings_line(cfg_b) + "\n")
        for index, (words, expected) in enumerate(segments):
            with open(path + f"adc{index}.hex", "w") as f:
                for word in words:
                    f.write(adc_line(word, self.p) + "\n")
            with open(path + f"exp{index}.txt", "w") as f:
                for n in range(len(words)):
                    f.write(out_line(expected[n] if expected else SKIP, self.p, self.wd) + "\n")
        with open(path + "checks.txt", "w") as f:
            for check in checks:
                f.write(" ".join(str(x) for x in check) + "\n")
        with open(path + "sts.txt", "w") as f:
            f.write(("none" if status is None else " ".join(str(x) for x in status)) + "\n")


def quantize(x):
    return np.clip(np.rint(x), -32, 31).astype(np.int64)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--n", type=int, default=64)
    parser.add_argument("--wd", type=int, default=11)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("folder")
    args = parser.parse_args()
    p, wd = args.n // 2, args.wd
    rng = np.random.default_rng(args.seed)
    unit = 1 << (wd - 6)
    phases = []

    # -------------------------------------------------------------------------
    # Skew 0 and 15 on every lane, changed on a reload word, at unit gain
    # -------------------------------------------------------------------------
    words = rng.integers(-32, 32, size=(60, 4, p))
    cfg_a = settings(skew=[0, 15, 15, 0])
    cfg_b = settings(skew=[15, 0, 7, 15])
    switch = 31
    skews = [cfg_b["skew"] if n >= switch else cfg_a["skew"] for n in range(len(words))]
    expected = [(a * unit, 0) for a in skewed(words, skews, p)]
    phase = Phase("skew", p, wd, args.folder)
    phase.write("exact", cfg_a, cfg_b, switch, "random 700000", [(words, expected)],
                status=init_status(cfg_b))
    phases.append(phase.name)

    # -------------------------------------------------------------------------
    # Reset in mid-traffic: the second segment starts from an empty history
    # -------------------------------------------------------------------------
    cfg_a = settings(skew=[3, 15, 0, 9])
    segments = []
    for count in (40, 30):
        words = rng.integers(-32, 32, size=(count, 4, p))
        expected = [(a * unit, 0) for a in skewed(words, [cfg_a["skew"]] * count, p)]
        segments.append((words, expected))
    phase = Phase("reset", p, wd, args.folder)
    phase.write("exact", cfg_a, cfg_a, 1 << 30, "periodic 22 23", segments, reset_at=25,
                status=init_status(cfg_a))
    phases.append(phase.name)

    # -------------------------------------------------------------------------
    # Full-scale codes: gain 2 clips, gain 1 does not
    # -------------------------------------------------------------------------
    corners = np.array([-32, 31, -32, -31, 31, 30, -1, 0])
    words = np.stack([rng.choice(corners, size=(4, p)) for _ in range(24)])
    words[::3] = np.where(np.arange(p) % 2 == 0, 31, -32)
    lo, hi = -(1 << (wd - 1)), (1 << (wd - 1)) - 1
    cfg_a = settings(agc_init=[0x2000] * 4)
    cfg_b = settings()
    switch = 12
    expected = []
    for n, a in enumerate(skewed(words, [[0] * 4] * len(words), p)):
        scaled = a * unit * (2 if n < switch else 1)
        clipped = np.clip(scaled, lo, hi)
        expected.append((clipped, int((clipped != scaled).sum())))
    phase = Phase("fullscale", p, wd, args.folder)
    phase.write("exact", cfg_a, cfg_b, switch, "none 0", [(words, expected)],
                status=init_status(cfg_b))
    phases.append(phase.name)

    # -------------------------------------------------------------------------
    # Silence: zero words, loops adaptive at step 1, so every output is zero
    # -------------------------------------------------------------------------
    words = np.zeros((48, 4, p), dtype=np.int64)
    cfg_a = settings(dc_freeze=0, dc_preset=0, iq_freeze=0, iq_preset=0,
                     agc_freeze=0, agc_preset=0, dc_mu=0, iq_mu=0, agc_mu=0)
    expected = [(np.zeros((4, p), dtype=np.int64), 0)] * len(words)
    phase = Phase("silence", p, wd, args.folder)
    phase.write("exact", cfg_a, cfg_a, 1 << 30, "random 600000", [(words, expected)])
    phases.append(phase.name)

    # -------------------------------------------------------------------------
    # Register preset on a reload word: adaptive first, then frozen settings
    # with DC, rho and gain from the registers and a new skew
    # -------------------------------------------------------------------------
    count, switch = 80, 50
    base = rng.normal(0, 6, size=(count, 4, p))
    base[:, 1] += 0.3 * base[:, 0]
    words = quantize(base + np.array([2.0, -1.0, 0.5, -3.0])[None, :, None])
    cfg_a = settings(dc_freeze=0, dc_preset=0, dc_mu=2, iq_freeze=0, iq_preset=0,
                     iq_mu=3, agc_freeze=0, agc_preset=0, agc_mu=3, skew=[1, 2, 3, 4])
    cfg_b = settings(skew=[4, 3, 2, 1], dc_init=[0x0800, -0x0400, 0x0123, 0x7FFF],
                     iq_init=[0x0A00, -0x2000], agc_init=[0x1800, 0x0C00, 0xFFFF, 0x0001])
    skews = [cfg_b["skew"] if n >= switch else cfg_a["skew"] for n in range(count)]
    a_all = skewed(words, skews, p)
    expected = [SKIP if n < switch else fixed_word(a_all[n], cfg_b, wd) for n in range(count)]
    phase = Phase("reload", p, wd, args.folder)
    phase.write("exact", cfg_a, cfg_b, switch, "random 500000", [(words, expected)],
                status=init_status(cfg_b))
    phases.append(phase.name)

    # -------------------------------------------------------------------------
    # DC removal: per-lane offsets, loop preset from the first word
    # -------------------------------------------------------------------------
    # With a time constant of 32 words the state settles well before the
    # window, and its window mean has a deviation of about 0.08 LSB at P = 32.
    count = 400
    offsets = [3.3, -2.1, 0.7, -4.5]
    words = quantize(rng.normal(0, 6.0, size=(count, 4, p)) + np.array(offsets)[None, :, None])
    cfg_a = settings(dc_freeze=0, dc_preset=0, dc_mu=5)
    window = (count // 2, count)
    checks = []
    for lane in range(4):
        checks.append(("mean", lane, *window, 0.0, 0.3 * unit))
        checks.append(("dc_sts", lane, *window, offsets[lane], 0.3))
    phase = Phase("dc", p, wd, args.folder)
    phase.write("repeat", cfg_a, cfg_a, 1 << 30, "random 800000", [(words, None)], checks=checks)
    phases.append(phase.name)

    # -------------------------------------------------------------------------
    # IQ orthogonalization: injected quadrature skew per polarization
    # -------------------------------------------------------------------------
    count = 2400
    angles = [math.radians(10.0), math.radians(-6.0)]
    base = rng.normal(0, 7.0, size=(count, 4, p))
    channel = base.copy()
    for pol in range(2):
        channel[:, 2 * pol + 1] = (math.sin(angles[pol]) * base[:, 2 * pol]
                                   + math.cos(angles[pol]) * base[:, 2 * pol + 1])
    channel += np.array([1.5, -0.8, -2.0, 0.6])[None, :, None]
    words = quantize(channel)
    cfg_a = settings(dc_freeze=0, dc_preset=0, dc_mu=5,
                     iq_freeze=0, iq_preset=0, iq_mu=8,
                     agc_freeze=0, agc_preset=1, agc_mu=4, agc_init=[0x0800] * 4)
    window = (count // 2, count)
    checks = []
    for pol in range(2):
        checks.append(("rho_sts", pol, *window, math.sin(angles[pol]), 0.025))
        checks.append(("corr", pol, *window, 0.0, 0.04))

    # The gain loop starts from its register value 0.5 at word 23 and moves
    # towards the target by 1/16 a word, so four words later it is below 0.65
    # of the input RMS scaled to the output, far from the target.
    start = 14 + 9
    checks.append(("rms", 0, start, start + 4, 0.575 * 7.0 * unit, 0.1 * 7.0 * unit))
    phase = Phase("iq", p, wd, args.folder)
    phase.write("repeat", cfg_a, cfg_a, 1 << 30, "random 900000", [(words, None)], checks=checks)
    phases.append(phase.name)

    # -------------------------------------------------------------------------
    # Gain: lanes of different RMS brought to one target
    # -------------------------------------------------------------------------
    count = 300
    sigmas = [3.0, 5.0, 8.0, 11.0]
    target = 0x4000
    words = quantize(rng.normal(0, 1, size=(count, 4, p)) * np.array(sigmas)[None, :, None])
    cfg_a = settings(dc_freeze=0, dc_preset=0, dc_mu=6,
                     iq_freeze=0, iq_preset=1, iq_mu=5, iq_init=[0x0400, -0x0400],
                     agc_freeze=0, agc_preset=0, agc_mu=5, agc_target=target)
    window = (count // 2, count)
    rms_target = target * (1 << (wd - 1)) / 65536.0
    checks = [("rms", lane, *window, rms_target, 0.02 * rms_target) for lane in range(4)]
    phase = Phase("agc", p, wd, args.folder)
    phase.write("repeat", cfg_a, cfg_a, 1 << 30, "periodic 22 23", [(words, None)], checks=checks)
    phases.append(phase.name)

    # -------------------------------------------------------------------------
    # Gear shift: loops preset from statistics at the reset steps
    # -------------------------------------------------------------------------
    # A single word misses the DC by about sigma / sqrt(P) and rho by about
    # 1 / sqrt(P). At steps of 2^-8 such a preset would still be most of that
    # error a hundred words later, while the gear shift has averaged it down
    # by about a factor of ten by then.
    count = 170
    offsets = [1.2, -0.6, 2.4, -1.8]
    angles = [math.radians(8.0), math.radians(-5.0)]
    base = rng.normal(0, 8.0, size=(count, 4, p))
    channel = base.copy()
    for pol in range(2):
        channel[:, 2 * pol + 1] = (math.sin(angles[pol]) * base[:, 2 * pol]
                                   + math.cos(angles[pol]) * base[:, 2 * pol + 1])
    channel += np.array(offsets)[None, :, None]
    words = quantize(channel)
    cfg_a = settings(dc_freeze=0, dc_preset=0, dc_mu=8, iq_freeze=0, iq_preset=0, iq_mu=8,
                     agc_freeze=0, agc_preset=0, agc_mu=6, agc_target=0x3000)
    window = (100, count)
    checks = []
    for lane in range(4):
        checks.append(("dc_sts", lane, *window, offsets[lane], 0.5))
    for pol in range(2):
        checks.append(("rho_sts", pol, *window, math.sin(angles[pol]), 0.06))
    phase = Phase("gear", p, wd, args.folder)
    phase.write("repeat", cfg_a, cfg_a, 1 << 30, "random 900000", [(words, None)], checks=checks)
    phases.append(phase.name)

    with open(os.path.join(args.folder, "phases.txt"), "w") as f:
        f.write("\n".join(phases) + "\n")


if __name__ == "__main__":
    main()
