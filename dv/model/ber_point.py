#!/usr/bin/env python3
# =============================================================================
# ber_point.py : channel SNR of BER 1e-3 in the float chain
# =============================================================================

import argparse
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import sym_study as study  # noqa: E402

TARGET_BER = 1e-3


def ber_at(snr, seeds):
    result = study.merge([{0: study.float_point((seed, snr))} for seed in seeds])[0]
    return result.errors, result.bits


def main():
    parser = argparse.ArgumentParser(description="channel SNR of the target BER in the float chain")
    parser.add_argument("--seeds", type=int, default=8)
    parser.add_argument("--grid", type=float, nargs="+", default=[16.4, 16.7, 17.0, 17.3])
    args = parser.parse_args()
    seeds = tuple(range(101, 101 + args.seeds))

    # BER on a grid, then log BER interpolated linearly in SNR
    points = []
    for snr in args.grid:
        errors, bits = ber_at(snr, seeds)
        points.append((snr, errors / bits))
        print(f"channel SNR {snr:.2f} dB: {errors} errors in {bits} bits, BER {errors / bits:.3e}",
              flush=True)
    snrs = np.array([p[0] for p in points])
    logs = np.log10([max(p[1], 1e-9) for p in points])
    order = np.argsort(-logs)
    crossing = float(np.interp(math.log10(TARGET_BER), logs[order][::-1], snrs[order][::-1]))
    print(f"BER {TARGET_BER:.0e} at a channel SNR of {crossing:.2f} dB")


if __name__ == "__main__":
    main()
