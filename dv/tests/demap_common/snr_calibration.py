#!/usr/bin/env python3
# =============================================================================
# snr_calibration.py : SNR estimate against the demapper input through the chain
# =============================================================================
"""Calibration points of the SNR bias table, and the window noise.

Usage: snr_calibration.py --n N OUT_JSON

For each channel SNR the chain model runs from the ADC codes to the demapper
input with trained taps, and the uncorrected decision-directed value (over
the record and per window of 16 words) is set against the demapper-input SNR
from the transmitted points, as the lock tests compute it.

Each window also keeps the integer error, signal and correlation sums of
snr_model.py, and the window estimate that the integer model of the
demapper gives when it runs over the record word by word from its first
word, so that the bias correction can be taken with the design's index.
"""

import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "tests" / "top_lock_common"))
sys.path.insert(0, str(Path(__file__).resolve().parent))
import gen_acq as acq  # noqa: E402
import snr_model  # noqa: E402

CHANNEL_DB = (10.9, 11.2, 11.5, 11.8, 12.1, 12.4, 12.8, 13.5, 14.5, 16.0, 18.0, 20.0, 22.0, 24.0)
RECORDS = {64: (3, 700), 256: (2, 400), 448: (2, 300)}
SKIP_WINDOWS = 4


def decisions(v):
    return np.where(v >= 2, 3.0, np.where(v >= 0, 1.0, np.where(v >= -2, -1.0, -3.0)))


def uncorrected_db(z):
    d = decisions(z.real) + 1j * decisions(z.imag)
    return 10 * math.log10(np.sum(np.abs(d) ** 2) / np.sum(np.abs(z - d) ** 2))


def design_windows(y, s):
    """Window estimates of the integer model over every word of the record,
    Q8.8 dB per window and polarization."""
    model = snr_model.SnrModel(s)
    for w in range(y.shape[1] // s):
        model.word(y[:, w * s:(w + 1) * s])
    return [windows for windows, _, _ in model.results]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--n", type=int, required=True)
    parser.add_argument("out")
    args = parser.parse_args()
    acq.top.N = args.n
    records, words = RECORDS[args.n]
    out = Path(args.out)
    work = out.parent / f"calibration_n{args.n}"
    work.mkdir(parents=True, exist_ok=True)

    rows = []
    for channel in CHANNEL_DB:
        for record in range(records):
            seed = 1000 + int(channel * 10) * 7 + record
            case = acq.ProfileCase(work, "record", words + 8, seed=seed, snr=channel)
            cpr, _, _ = case.downstream(np.zeros(case.words))
            window = acq.WINDOW * case.b.s
            y = cpr.re + 1j * cpr.im
            z = y / acq.sm.SYM_UNIT
            first = SKIP_WINDOWS * window
            last = cpr.re.shape[1]
            truth = acq.block_truth(case, cpr, first, last)
            design = design_windows(y, case.b.s)
            for p in range(2):
                part = z[p, first:last]
                count = len(part) // window
                windows = [uncorrected_db(part[k * window:(k + 1) * window]) for k in range(count)]
                sums = [snr_model.powers(y[p, first + k * window:first + (k + 1) * window]) for k in range(count)]
                estimates = [int(design[SKIP_WINDOWS + k][p]) for k in range(count)]
                rows.append(dict(channel=channel, record=record, pol=p, truth=truth[p],
                                 estimate=uncorrected_db(part), windows=windows, sums=sums,
                                 design=estimates))
        mine = [r for r in rows if r["channel"] == channel]
        print(f"N = {args.n}, channel {channel:4.1f} dB: estimate "
              f"{np.mean([r['estimate'] for r in mine]):.3f} dB, input "
              f"{np.mean([r['truth'] for r in mine]):.3f} dB, window sd "
              f"{np.mean([np.std(r['windows']) for r in mine]):.3f} dB uncorrected, "
              f"{np.mean([np.std(r['design']) for r in mine]) / 256:.3f} dB corrected", flush=True)
    out.write_text(json.dumps(rows))


if __name__ == "__main__":
    main()
