#!/usr/bin/env python3
# =============================================================================
# lock_study.py : lock detector noise, false fails and early locks per build
# =============================================================================
"""Window noise after the bias correction, and the settle check's rates.

Usage: lock_study.py CALIBRATION_JSON...

The calibration records of snr_calibration.py give the uncorrected value of
every window through the chain. Each is corrected with the bias curve of the
demapper specification (section 4.4), and the standard deviation of the
corrected windows is interpolated at demapper-input SNRs of 13 and 20 dB.
The settle check of the interface specification (section 3.4) is then run
on Gaussian window estimates with that noise, on a settled estimate (false
fail) and on an estimate whose last block is 0.5 dB short of its final value
and closes with the time constant of the slowest loop (early lock). The
chance of a lock 1 dB below the threshold within ten times the lock-time
target is bounded from the noise at 11 dB.
"""

import json
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "demap_common"))
import snr_model  # noqa: E402

TAU_WORDS = 58.0
WINDOW_WORDS = 16
SHORT_DB = 0.5
CHECKS = 400000
# Reset values of the register map: N -> (WINDOWS, RISE in 1/256 dB)
RESET = {64: (16, 192), 256: (10, 115), 448: (8, 90)}
POINTS_DB = (13.0, 20.0)
BELOW_DB = 1.0
BELOW_AT_DB = 11.0
TARGET_WORDS = {64: 4681, 256: 1170, 448: 669}


def correction(estimate):
    xs, cs = snr_model._curve()
    return np.maximum(np.interp(estimate, xs, cs), 0.0)


def window_noise(rows, points=POINTS_DB):
    truth = []
    sd = []
    for row in rows:
        w = np.array(row["windows"])
        truth.append(row["truth"])
        sd.append(np.std(w - correction(w)))
    order = np.argsort(truth)
    return [float(np.interp(p, np.array(truth)[order], np.array(sd)[order])) for p in points]


def pass_rate(rng, sigma, half, rise_db, short_db):
    """Share of settle checks passed, the last block short_db below final."""
    centre = (np.arange(2 * half) + 0.5) * WINDOW_WORDS
    shape = np.exp(-(centre - centre[half:].mean()) / TAU_WORDS)
    shape /= shape[half:].mean()
    estimate = -short_db * shape + rng.normal(0.0, sigma, (CHECKS, 2 * half))
    rise = estimate[:, half:].sum(axis=1) - estimate[:, :half].sum(axis=1)
    return float(np.mean(rise < half * rise_db))


def main():
    rng = np.random.default_rng(17)
    for path in sys.argv[1:]:
        n = int(Path(path).stem.split("_n")[-1])
        rows = json.loads(Path(path).read_text())
        windows, rise = RESET[n]
        half = windows // 2
        block = half * WINDOW_WORDS
        noise = window_noise(rows)
        rise_short = SHORT_DB * (np.exp(block / TAU_WORDS) - 1)
        line = [f"N = {n}: block {block} words, RISE {rise / 256:.3f} dB, rise at {SHORT_DB} dB short "
                f"{rise_short:.2f} dB"]
        for point, sigma in zip(POINTS_DB, noise):
            difference = sigma * np.sqrt(2.0 / half)
            false_fail = 1 - pass_rate(rng, sigma, half, rise / 256, 0.0)
            early = pass_rate(rng, sigma, half, rise / 256, SHORT_DB)
            line.append(f"  {point:.0f} dB: window sd {sigma:.3f} dB, difference sd {difference:.3f} dB, "
                        f"false fail {false_fail:.1e}, early lock {early:.1e} in {CHECKS} checks")
        # A run of WINDOWS windows above, at BELOW_DB under the threshold,
        # anywhere in ten times the target: at most the number of windows
        # times the chance of one run
        sigma = window_noise(rows, (BELOW_AT_DB,))[0]
        above = 0.5 * math.erfc(BELOW_DB / sigma / math.sqrt(2))
        chance = 10 * TARGET_WORDS[n] / WINDOW_WORDS * above ** windows
        line.append(f"  {BELOW_DB} dB below the threshold, window sd {sigma:.3f} dB at {BELOW_AT_DB:.0f} dB: "
                    f"lock in ten targets at most {chance:.1e}")
        print("\n".join(line))


if __name__ == "__main__":
    main()
