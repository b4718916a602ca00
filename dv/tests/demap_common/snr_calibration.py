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
"""

import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "tests" / "top_lock_common"))
import gen_acq as acq  # noqa: E402

CHANNEL_DB = (10.9, 11.2, 11.5, 11.8, 12.1, 12.4, 12.8, 13.5, 14.5, 16.0, 18.0, 20.0, 22.0, 24.0)
RECORDS = {64: (3, 700), 256: (2, 400), 448: (2, 300)}
SKIP_WINDOWS = 4


def decisions(v):
    return np.where(v >= 2, 3.0, np.where(v >= 0, 1.0, np.where(v >= -2, -1.0, -3.0)))


def uncorrected_db(z):
    d = decisions(z.real) + 1j * decisions(z.imag)
    return 10 * math.log10(np.sum(np.abs(d) ** 2) / np.sum(np.abs(z - d) ** 2))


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
            z = (cpr.re + 1j * cpr.im) / acq.sm.SYM_UNIT
            first = SKIP_WINDOWS * window
            last = cpr.re.shape[1]
            truth = acq.block_truth(case, cpr, first, last)
            for p in range(2):
                part = z[p, first:last]
                windows = [uncorrected_db(part[k * window:(k + 1) * window])
                           for k in range(len(part) // window)]
                rows.append(dict(channel=channel, record=record, pol=p, truth=truth[p],
                                 estimate=uncorrected_db(part), windows=windows))
        mine = [r for r in rows if r["channel"] == channel]
        print(f"N = {args.n}, channel {channel:4.1f} dB: estimate "
              f"{np.mean([r['estimate'] for r in mine]):.3f} dB, input "
              f"{np.mean([r['truth'] for r in mine]):.3f} dB, window sd "
              f"{np.mean([np.std(r['windows']) for r in mine]):.3f} dB", flush=True)
    out.write_text(json.dumps(rows))


if __name__ == "__main__":
    main()
