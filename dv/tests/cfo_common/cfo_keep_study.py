#!/usr/bin/env python3
# =============================================================================
# cfo_keep_study.py : keep decision of the CFO unit against residual offset
# =============================================================================
"""Print how often the keep decision holds against the residual offset.

Usage: cfo_keep_study.py [--n N] [--words W]

Each polarization carries 16-QAM on the symbol grid with a residual carrier
offset, a random phase and additive white Gaussian noise, and runs through
the bit-exact phase search model. The segment-end phases of its reports are
judged by the block rule of the CFO unit specification (section 4.6).
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cpr_common"))

import cpr_model  # noqa: E402

BAUD = 60e9
TURN = 2048
LIMIT = 96
CLIP = 511
RESIDUALS_MHZ = (0, 20, 50, 83, 120, 160, 220, 300, 400, 600, 1000, 2000)


def block_words(nseg):
    words = 1
    while words * nseg < 64:
        words *= 2
    return words


def segment_diffs(f_hz, snr_db, s, words, rng):
    diffs = []
    for _ in range(2):
        n = s * words
        levels = np.array([-1, 1, -3, 3])
        x = levels[rng.integers(0, 4, n)] + 1j * levels[rng.integers(0, 4, n)]
        x = x * np.exp(2j * np.pi * (f_hz / BAUD * np.arange(n) + rng.random()))
        x = x + np.sqrt(10 * 10 ** (-snr_db / 10) / 2) * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
        xr = np.round(cpr_model.SYM_UNIT * x.real).astype(np.int64)
        xi = np.round(cpr_model.SYM_UNIT * x.imag).astype(np.int64)
        res = cpr_model.run_pol(xr, xi, s, [cpr_model.Settings()] * words)
        nseg = -(-s // cpr_model.WINDOW)
        ends = res["phi"].reshape(words, nseg, s // nseg)[:, :, -1].reshape(-1)
        diffs.append(((np.diff(ends) + TURN // 2) % TURN) - TURN // 2)
    return np.array(diffs), nseg


def keep_rate(f_mhz, snr_db, s, words, rng):
    d, nseg = segment_diffs(f_mhz * 1e6, snr_db, s, words, rng)
    d = d[:, 4 * nseg:]
    second = np.minimum(np.abs(((np.diff(d, axis=1) + TURN // 2) % TURN) - TURN // 2), CLIP)
    d = d[:, 1:]
    size = block_words(nseg) * nseg
    blocks = d.shape[1] // size
    used = blocks * size
    spread = second[:, :used].reshape(2, blocks, size).sum(axis=(0, 2))
    advance = d[:, :used].reshape(2, blocks, size).sum(axis=(0, 2))
    limit = LIMIT * 2 * size
    keep = (spread <= limit) & (np.abs(advance) <= limit)
    return keep.mean(), blocks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--n", type=int, default=448)
    parser.add_argument("--words", type=int, default=480)
    args = parser.parse_args()
    s = 7 * (args.n // 2) // 8
    rng = np.random.default_rng(3)
    print(f"N = {args.n}, S = {s}, {block_words(-(-s // cpr_model.WINDOW))} words per block")
    for snr in (12.0, 14.0, 16.0, 20.0):
        rates = []
        for f in RESIDUALS_MHZ:
            rate, blocks = keep_rate(f, snr, s, args.words, rng)
            rates.append(f"{f}:{rate:.2f}")
        print(f"{snr:4.1f} dB, {blocks} blocks per residual: " + " ".join(rates), flush=True)


if __name__ == "__main__":
    main()
