#!/usr/bin/env python3
# =============================================================================
# snr_spread.py : single-read spread of SNR_EST through the chain model
# =============================================================================
"""Share of single SNR_EST reads within 0.5 dB of the demapper-input SNR.

Usage: snr_spread.py --n N OUT_JSON

For each demapper-input SNR of the list the chain model runs from the ADC
codes to the demapper input with trained taps and 100 kHz linewidth. The
integer window sums of snr_model.py are formed for every window of 16 words,
and every window end after the first full average gives one read: the
averaged estimate over the last AVG_WINDOWS windows, with the bias
correction of the design. Each read is set against the demapper-input SNR
of its record. Reads at consecutive window ends share words, so the count of
independent reads is the number of records times the averages per record.
"""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "tests" / "top_lock_common"))
sys.path.insert(0, str(Path(__file__).resolve().parent))
import gen_acq as acq  # noqa: E402
import snr_model  # noqa: E402

INPUT_DB = (10.0, 11.0, 12.0, 14.0, 17.0, 20.0, 24.0)
TOLERANCE_DB = 0.5
SKIP_WINDOWS = 4
# Records and their length in words per build
RECORDS = {64: (8, 2400), 256: (8, 800), 448: (8, 560)}
CHANNEL_MAX_DB = 34.0
# Demapper-input SNR of the trained chain against the channel SNR, per build
# (make snr-calibration)
CHAIN_CHANNEL_DB = (10.9, 11.2, 11.5, 11.8, 12.1, 12.4, 12.8, 13.5, 14.5, 16.0, 18.0, 20.0, 22.0, 24.0)
CHAIN_INPUT_DB = {
    64: (9.423, 10.188, 10.565, 11.234, 11.675, 11.994, 12.587, 13.400, 14.423, 15.773, 17.593, 19.278, 20.850,
         22.296),
    256: (9.406, 10.041, 10.613, 11.076, 11.635, 12.009, 12.613, 13.376, 14.455, 15.855, 17.698, 19.437, 21.068,
          22.542),
    448: (9.386, 9.907, 10.382, 10.898, 11.350, 11.858, 12.466, 13.227, 14.266, 15.597, 17.268, 18.786, 20.175,
          21.348),
}


def channel_for(n, target):
    """Channel SNR that gives about the target input SNR.

    Above the last point the chain is taken to add noise of its own, at the
    level that the last point shows."""
    channel = np.array(CHAIN_CHANNEL_DB)
    truth = np.array(CHAIN_INPUT_DB[n])
    if target <= truth[-1]:
        return float(np.interp(target, truth, channel))
    own = 1 / 10 ** (truth[-1] / 10) - 1 / 10 ** (channel[-1] / 10)
    rest = 1 / 10 ** (target / 10) - own
    if rest <= 0:
        return CHANNEL_MAX_DB
    return float(min(10 * np.log10(1 / rest), CHANNEL_MAX_DB))


def window_sums(cpr, s, first, p):
    """Integer error, signal and correlation sums of each window of 16 words from symbol first."""
    z = cpr.re[p, first:] + 1j * cpr.im[p, first:]
    size = snr_model.WINDOW * s
    sums = []
    for k in range(len(z) // size):
        sums.append(snr_model.powers(z[k * size:(k + 1) * size]))
    return sums


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--n", type=int, required=True)
    parser.add_argument("out")
    args = parser.parse_args()
    acq.top.N = args.n
    records, words = RECORDS[args.n]
    out = Path(args.out)
    work = out.parent / f"spread_n{args.n}"
    work.mkdir(parents=True, exist_ok=True)
    average = snr_model.avg_windows(snr_model.s_of(args.n))

    rows = []
    for target in INPUT_DB:
        channel = channel_for(args.n, target)
        reads, truths, windows, kept = [], [], [], []
        for record in range(records):
            seed = 3000 + int(target * 10) * 7 + record
            case = acq.ProfileCase(work, "record", words + 8, seed=seed, snr=channel)
            cpr, _, _ = case.downstream(np.zeros(case.words))
            s = case.b.s
            first = SKIP_WINDOWS * snr_model.WINDOW * s
            truth = acq.block_truth(case, cpr, first, cpr.re.shape[1])
            for p in range(2):
                sums = window_sums(cpr, s, first, p)
                truths.append(truth[p])
                kept.append(dict(truth=truth[p], sums=sums))
                for k in range(len(sums)):
                    esum, psum, csum = sums[k]
                    windows.append(snr_model.snr_db(psum, esum, csum) / 256 - truth[p])
                for k in range(average - 1, len(sums)):
                    esum, psum, csum = (sum(w[j] for w in sums[k - average + 1:k + 1]) for j in range(3))
                    reads.append(snr_model.snr_db(psum, esum, csum) / 256 - truth[p])
        reads = np.array(reads)
        windows = np.array(windows)
        row = dict(target=target, channel=round(channel, 2), input=float(np.mean(truths)),
                   reads=int(len(reads)), independent=int(records * 2 * ((words // snr_model.WINDOW
                                                                            - SKIP_WINDOWS) // average)),
                   inside=float(np.mean(np.abs(reads) <= TOLERANCE_DB)), bias=float(np.mean(reads)),
                   sd=float(np.std(reads)), worst=float(np.max(np.abs(reads))),
                   window_inside=float(np.mean(np.abs(windows) <= TOLERANCE_DB)),
                   window_sd=float(np.std(windows)), records=kept)
        rows.append(row)
        print(f"N = {args.n}, input {row['input']:5.2f} dB (channel {channel:5.2f}): {row['reads']} reads, "
              f"{100 * row['inside']:5.1f} % within {TOLERANCE_DB} dB, bias {row['bias']:+.3f} dB, "
              f"sd {row['sd']:.3f} dB, worst {row['worst']:.2f} dB; one window "
              f"{100 * row['window_inside']:5.1f} %, sd {row['window_sd']:.3f} dB", flush=True)
    out.write_text(json.dumps(dict(n=args.n, average_windows=average, rows=rows)))


if __name__ == "__main__":
    main()
