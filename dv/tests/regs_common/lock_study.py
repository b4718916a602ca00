#!/usr/bin/env python3
# =============================================================================
# lock_study.py : lock detector noise, false fails and early locks per build
# =============================================================================
"""Window noise after the bias correction, and the settle check's rates.

Usage: lock_study.py CALIBRATION_JSON...

The calibration records of snr_calibration.py give the integer error,
signal and correlation sums of every window through the chain. Each window
is converted by snr_model.py as the demapper converts it, with the bias table
indexed by the logarithm difference and the level term (demapper
specification, section 4.4), and the standard deviation of the corrected
windows is interpolated at demapper-input SNRs of 13 and 20 dB. Before that,
the bias table of the model must equal the one that the table generator
writes for the RTL, and every converted window must equal, bit for bit, the
window estimate of the integer model run over the record word by word.
The settle check of the interface specification (section 3.4) is then run
on Gaussian window estimates with that noise, on a settled estimate (false
fail) and on an estimate whose last block is 0.5 dB short of its final value
and closes with the time constant of the slowest loop still converging at
lock (early lock). That loop is the equalizer after its switch to RDE, whose
time constants were fitted to the window estimates of acquisitions from
reset through the RTL chain. The
chance of a lock 1 dB below the threshold within ten times the lock-time
target is bounded from the noise at 11 dB.
"""

import json
import math
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "tests" / "demap_common"))
sys.path.insert(0, str(ROOT / "rtl" / "demap"))
import ib_demap_table_gen as table_gen  # noqa: E402
import snr_model  # noqa: E402

# Slowest approach at lock per build, words
TAU_WORDS = {64: 250.0, 256: 103.0, 448: 111.0}
WINDOW_WORDS = 16
SHORT_DB = 0.5
CHECKS = 400000
# Reset values of the register map: N -> (WINDOWS, RISE in 1/256 dB)
RESET = {64: (32, 128), 256: (16, 115), 448: (8, 90)}
POINTS_DB = (13.0, 20.0)
BELOW_DB = 1.0
BELOW_AT_DB = 11.0
TARGET_WORDS = {64: 4681, 256: 1170, 448: 669}


def corrected_q88(row):
    """Bias-corrected window estimates of a record, Q8.8 dB."""
    return [snr_model.snr_db(psum, esum, csum) for esum, psum, csum in row["sums"]]


def check_design(path, rows):
    """Windows and table that differ from the design stop the study."""
    if list(snr_model.CR) != table_gen.bias_table():
        raise SystemExit("the bias table of snr_model.py differs from the generated one")
    windows = 0
    for row in rows:
        mine = corrected_q88(row)
        if len(mine) != len(row["design"]) or not mine:
            raise SystemExit(f"{path}: record {row['record']} of {row['channel']} dB does not give one estimate "
                             f"per window")
        for k, (a, b) in enumerate(zip(mine, row["design"])):
            if a != b:
                raise SystemExit(f"{path}: channel {row['channel']} dB, record {row['record']}, "
                                 f"polarization {row['pol']}, window {k}: {a} against {b} of the model")
        windows += len(mine)
    return windows


def window_noise(rows, points=POINTS_DB):
    truth = []
    sd = []
    for row in rows:
        truth.append(row["truth"])
        sd.append(np.std(np.array(corrected_q88(row)) / 256))
    order = np.argsort(truth)
    return [float(np.interp(p, np.array(truth)[order], np.array(sd)[order])) for p in points]


def pass_rate(rng, sigma, half, rise_db, short_db, tau):
    """Share of settle checks passed, the last block short_db below final."""
    centre = (np.arange(2 * half) + 0.5) * WINDOW_WORDS
    shape = np.exp(-(centre - centre[half:].mean()) / tau)
    shape /= shape[half:].mean()
    estimate = -short_db * shape + rng.normal(0.0, sigma, (CHECKS, 2 * half))
    rise = estimate[:, half:].sum(axis=1) - estimate[:, :half].sum(axis=1)
    return float(np.mean(rise < half * rise_db))


def main():
    rng = np.random.default_rng(17)
    for path in sys.argv[1:]:
        n = int(Path(path).stem.split("_n")[-1])
        rows = json.loads(Path(path).read_text())
        checked = check_design(path, rows)
        windows, rise = RESET[n]
        half = windows // 2
        block = half * WINDOW_WORDS
        noise = window_noise(rows)
        tau = TAU_WORDS[n]
        rise_short = SHORT_DB * (np.exp(block / tau) - 1)
        line = [f"N = {n}: {checked} windows equal to the model, block {block} words, RISE {rise / 256:.3f} dB, "
                f"tau {tau:.0f} words, rise at {SHORT_DB} dB short {rise_short:.2f} dB"]
        for point, sigma in zip(POINTS_DB, noise):
            difference = sigma * np.sqrt(2.0 / half)
            false_fail = 1 - pass_rate(rng, sigma, half, rise / 256, 0.0, tau)
            early = pass_rate(rng, sigma, half, rise / 256, SHORT_DB, tau)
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
