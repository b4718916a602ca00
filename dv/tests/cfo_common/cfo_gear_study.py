#!/usr/bin/env python3
# =============================================================================
# cfo_gear_study.py : residual after the CFO load with and without the gear
# =============================================================================
"""Print the frequency error at marked words after the start of the CFO unit.

Usage: cfo_gear_study.py [--n N] [--snr DB] [--marks W,W,...] [--runs R]

A float sketch of the loop of the CFO unit specification (sections 4.1 to
4.6) at full duty from a launch at 1.98 GHz: Gaussian estimates with the
standard deviation of section 3.4 per interval of AVG_MIN, the gain-1 load,
the gear, tracking at GAIN 4, and the phase-search term at FINE 6 with a
delay of 38 words. The phase search measures a residual with the gain of
its model (0.9 up to 120 MHz, falling to 0 at 400 MHz). The keep level is
taken as set when the mean residual of a block is below 100 MHz.
"""

import argparse
import math

import numpy as np

LAUNCH_MHZ = 1980.0
GAIN = 4
FINE = 6
DELAY = 38
KEEP_MHZ = 100.0
SIGMA_SQRT_M_GHZ = {12.0: 19.0, 13.0: 15.8, 16.0: 12.5, 20.0: 10.0}


def build(n):
    s = 7 * (n // 2) // 8
    avg = 5
    while (s << avg) < 6144:
        avg += 1
    nseg = -(-s // 32)
    block = 1
    while block * nseg < 64:
        block *= 2
    return s, 1 << avg, block


def measured(error):
    return error * np.interp(abs(error), [0, 120, 160, 220, 300, 400], [0.9, 0.9, 0.7, 0.5, 0.1, 0.0])


def run(sigma, length, block, gear, words, marks, rng):
    estimates = LAUNCH_MHZ + sigma * rng.standard_normal(words // length + 3)
    freq = 0.0
    errors = np.zeros(words)
    mode = "load"
    gear_on = False
    count = 1
    shift = 1
    blank_until = 0
    reports = []
    keep = False
    pending = None
    out = {}
    for w in range(words):
        if pending is not None and w % length == 0:
            kind, value = pending
            pending = None
            if kind == "load":
                freq = value
                blank_until = w + DELAY + 2
                reports = []
                keep = False
            else:
                freq += value
        errors[w] = freq - LAUNCH_MHZ
        if w >= DELAY and w - DELAY >= blank_until:
            seen = errors[w - DELAY]
            if mode == "track":
                freq -= 2.0 ** -FINE * measured(seen)
            reports.append(abs(seen))
            if len(reports) == block:
                keep = np.mean(reports) < KEEP_MHZ
                reports = []
        if w % length == length - 1 and w >= 2 * length - 1:
            k = w // length - 1
            if mode == "load":
                mode = "track"
                if not keep:
                    pending = ("load", estimates[k])
                    gear_on, count, shift = gear, 1, 1
            else:
                use_gear = gear_on and not keep and shift < GAIN
                step_shift = shift if use_gear else GAIN
                pending = ("step", (estimates[k] - freq) / 2 ** step_shift)
                if gear_on:
                    gear_on = use_gear
                    if (count & (count + 1)) == 0:
                        shift += 1
                    count += 1
        if w in marks:
            out[w] = errors[w]
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--n", type=int, default=448)
    parser.add_argument("--snr", type=float, default=16.0)
    parser.add_argument("--marks", default="96,138,192,256,400")
    parser.add_argument("--runs", type=int, default=2000)
    args = parser.parse_args()
    s, length, block = build(args.n)
    sigma = SIGMA_SQRT_M_GHZ[args.snr] * 1e3 / math.sqrt(s * length)
    marks = [int(m) for m in args.marks.split(",")]
    rng = np.random.default_rng(7)
    print(f"N = {args.n}, L = {length}, B = {block}, sigma = {sigma:.0f} MHz, {args.runs} runs")
    for gear in (False, True):
        runs = [run(sigma, length, block, gear, max(marks) + 1, marks, rng) for _ in range(args.runs)]
        for m in marks:
            size = np.abs([r[m] for r in runs])
            print(f"gear {int(gear)}, word {m:5d}: rms {math.sqrt(np.mean(size ** 2)):6.1f} MHz, "
                  f"beyond 83 MHz {np.mean(size > 83):.3f}, 160 MHz {np.mean(size > 160):.3f}, "
                  f"300 MHz {np.mean(size > 300):.3f}")


if __name__ == "__main__":
    main()
