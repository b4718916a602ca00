#!/usr/bin/env python3
# =============================================================================
# cfo_accuracy.py : spread of one CFO estimate against SNR
# =============================================================================
"""Print the standard deviation of the combined estimate of one interval.

Usage: cfo_accuracy.py [--n N] [--words W] [--trials T]

The channel is dual-polarization 16-QAM on the symbol grid with a 1 GHz
offset, a random phase per trial and additive white Gaussian noise. The
estimate is formed by the integer model of the CFO unit specification.
"""

import argparse
import math

import numpy as np

import cfo_model

BAUD = 60e9
UNIT = 1 << cfo_model.LOG2_SYM_UNIT
FULL = 1 << (cfo_model.W_SYM - 1)
LEVELS = np.array([-3, -1, 1, 3]) * UNIT


def estimate_errors(n, words, snr_db, trials, rng):
    """Error of the combined estimate of one interval, in turns per symbol."""
    s = 7 * (n // 2) // 8
    offset = 1e9 / BAUD
    sigma = math.sqrt(10 * UNIT**2 / 10 ** (snr_db / 10) / 2)
    errors = []
    for _ in range(trials):
        acc = [0, 0]
        phase = rng.uniform(0, 2 * np.pi, 2)
        for w in range(words):
            k = w * s + np.arange(s)
            for p in range(2):
                a = rng.choice(LEVELS, s) + 1j * rng.choice(LEVELS, s)
                v = a * np.exp(1j * (2 * np.pi * offset * k + phase[p]))
                v += sigma * (rng.standard_normal(s) + 1j * rng.standard_normal(s))
                y = np.clip(np.round(v.real), -FULL, FULL - 1) + 1j * np.clip(np.round(v.imag), -FULL, FULL - 1)
                sr, si = cfo_model.word_sum(y)
                acc[0] += sr
                acc[1] += si
        errors.append(cfo_model.estimate(*acc) / 2.0 ** 32 - offset)
    return np.array(errors)


def spread(n, words, snr_db, trials, rng):
    return float(np.std(estimate_errors(n, words, snr_db, trials, rng))) * BAUD


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--n", type=int, default=448)
    parser.add_argument("--words", type=int, default=32)
    parser.add_argument("--trials", type=int, default=300)
    args = parser.parse_args()
    rng = np.random.default_rng(1)
    pairs = 7 * (args.n // 2) // 8 * args.words
    for snr in (12.0, 16.0, 20.0, 25.0):
        std = spread(args.n, args.words, snr, args.trials, rng)
        print(f"{snr:4.1f} dB: {std / 1e6:6.1f} MHz, {std * math.sqrt(pairs) / 1e9:5.1f} GHz / sqrt(M), M = {pairs}")


if __name__ == "__main__":
    main()
