#!/usr/bin/env python3
# =============================================================================
# cfo_load_study.py : spread and tail of the gain-1 CFO load
# =============================================================================
"""Print the spread and the tail of the combined estimate of one interval.

Usage: cfo_load_study.py [--n N] [--words W] [--trials T] [--snr DB,DB,...]

The channel and the integer estimator are those of cfo_accuracy.py. The
tail is the fraction of intervals whose estimate is more than 160 MHz and
more than 300 MHz off the offset.
"""

import argparse

import numpy as np

from cfo_accuracy import BAUD, estimate_errors


def errors(n, words, snr_db, trials, rng):
    return estimate_errors(n, words, snr_db, trials, rng) * BAUD / 1e6


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--n", type=int, default=448)
    parser.add_argument("--words", type=int, default=32)
    parser.add_argument("--trials", type=int, default=400)
    parser.add_argument("--snr", default="13,16")
    args = parser.parse_args()
    rng = np.random.default_rng(5)
    for snr in (float(x) for x in args.snr.split(",")):
        e = errors(args.n, args.words, snr, args.trials, rng)
        print(f"N = {args.n}, {args.words} words, {snr:4.1f} dB: sigma {e.std():5.0f} MHz, "
              f"beyond 160 MHz {np.mean(np.abs(e) > 160):.3f}, beyond 300 MHz {np.mean(np.abs(e) > 300):.3f}, "
              f"largest {np.abs(e).max():5.0f} MHz, {args.trials} intervals", flush=True)


if __name__ == "__main__":
    main()
