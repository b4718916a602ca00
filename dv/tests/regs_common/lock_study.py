#!/usr/bin/env python3
# =============================================================================
# lock_study.py : lock detector noise, false fails and early locks per build
# =============================================================================
"""Window noise after the bias correction, and the settle check's rates.

Usage: lock_study.py CALIBRATION_JSON... [--traces DIR]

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
on Gaussian window estimates with that noise. The early-lock rate is the
share of acquisitions whose lock comes while the mean of the last block is
more than 0.5 dB below the final value, on an approach that starts 3 dB
short and closes with the time constant of the slowest loop still
converging at lock. That loop is the equalizer after its switch to RDE. The
lock delay is counted from the first window at which the block mean of the
noiseless approach is within 0.5 dB. On a settled estimate the share of
failed checks and the lock word after the start of the run are given. The
chance of a lock 1 dB below the threshold within ten times the lock-time
target is bounded from the noise at 11 dB.

With --traces DIR, the detector is also run on recorded window estimates:
one text file per acquisition and polarization pair, a line per window with
the word count, the X and Y estimates (Q8.8), the valid bit and the hold
bit, and a first comment line holding the build N.
"""

import argparse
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
TAU_WORDS = {64: 1000.0, 256: 330.0, 448: 180.0}
WINDOW_WORDS = 16
SHORT_DB = 0.5
START_DB = 3.0
APPROACHES = 20000
FLAT_RUNS = 20000
# Reset values of the register map: N -> (WINDOWS, RISE in 1/256 dB)
RESET = {64: (48, 77), 256: (16, 115), 448: (8, 90)}
POINTS_DB = (13.0, 20.0)
BELOW_DB = 1.0
BELOW_AT_DB = 11.0
TARGET_WORDS = {64: 4681, 256: 1170, 448: 669}
THRESHOLD_Q88 = 0x0C00
# Settle check per build: sub-blocks per block and the distance of the two
# compared blocks, in blocks
BLOCK_SUBS = {64: 4, 256: 4, 448: 1}
LAG_BLOCKS = {64: 2, 256: 2, 448: 1}
# Windows averaged for the final value of a trace, from its end
TRACE_FINAL_WORDS = {64: 1500, 256: 1000, 448: 700}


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


def sub_windows(n, windows):
    return max(1, windows // (2 * BLOCK_SUBS[n]))


def first_pass(n, estimate, windows, rise_db):
    """Index of the window whose check first passes in each row, -1 if none.

    The run starts at the first window of a row and every window is above."""
    sub = sub_windows(n, windows)
    subs_per_block = BLOCK_SUBS[n]
    rows, count = estimate.shape
    subs = count // sub
    sums = estimate[:, :subs * sub].reshape(rows, subs, sub).sum(axis=2)
    total = np.concatenate([np.zeros((rows, 1)), np.cumsum(sums, axis=1)], axis=1)
    lag = LAG_BLOCKS[n] * subs_per_block
    end = np.arange(lag + subs_per_block - 1, subs)
    newer = total[:, end + 1] - total[:, end + 1 - subs_per_block]
    older = total[:, end + 1 - lag] - total[:, end + 1 - lag - subs_per_block]
    settled = newer - older < subs_per_block * sub * rise_db
    settled &= ((end + 1) * sub >= windows)[None, :]
    found = settled.any(axis=1)
    return np.where(found, (end[np.argmax(settled, axis=1)] + 1) * sub - 1, -1)


def approach_study(rng, n, sigma, windows, rise_db, tau):
    """Early-lock share and lock delay on an exponential approach."""
    count = int(12 * tau / WINDOW_WORDS) + 200
    centre = (np.arange(count) + 0.5) * WINDOW_WORDS
    mean = -START_DB * np.exp(-centre / tau)
    lock = first_pass(n, mean[None, :] + rng.normal(0.0, sigma, (APPROACHES, count)), windows, rise_db)
    block = BLOCK_SUBS[n] * sub_windows(n, windows)
    total = np.concatenate([[0.0], np.cumsum(mean)])
    block_mean = (total[block:] - total[:-block]) / block
    within = int(np.argmax(block_mean >= -SHORT_DB)) + block
    found = lock >= 0
    end = np.where(found, lock, count - 1)
    short = -(total[end + 1] - total[end + 1 - block]) / block
    delay = (end[found] + 1 - within) * WINDOW_WORDS
    return float(np.mean(short[found] > SHORT_DB)), float(np.mean(~found)), delay


def flat_study(rng, n, sigma, windows, rise_db):
    """Failed checks and lock word on a settled estimate, from the run start."""
    sub = sub_windows(n, windows)
    depth = BLOCK_SUBS[n] * (LAG_BLOCKS[n] + 1)
    count = 16 * depth * sub + windows
    estimate = rng.normal(0.0, sigma, (FLAT_RUNS, count))
    lock = first_pass(n, estimate, windows, rise_db)
    first = max(depth * sub, windows)
    checks = np.where(lock >= 0, (lock + 1 - first) // sub, -1)
    failed = checks[checks >= 0].sum() / max(1, (checks[checks >= 0] + 1).sum())
    return float(failed), (lock[lock >= 0] + 1) * WINDOW_WORDS, float(np.mean(lock < 0))


# -----------------------------------------------------------------------------
# Recorded window estimates
# -----------------------------------------------------------------------------
def detector(n, q88, valid, hold, windows, rise):
    """Window-level settle check of one polarization, as section 3.4 gives
    it. Returns the index of the window that takes the lock, or -1."""
    target = max(windows, 1)
    settle_on = rise != 0 and target > 1
    sub = sub_windows(n, target)
    subs_per_block = BLOCK_SUBS[n]
    depth = subs_per_block * (LAG_BLOCKS[n] + 1)
    run = 0
    count = 0
    total = 0
    history = []
    for k, value in enumerate(q88):
        if hold[k]:
            run, count, total, history = 0, 0, 0, []
            continue
        if not valid[k]:
            continue
        if value < THRESHOLD_Q88:
            run, count, total, history = 0, 0, 0, []
            continue
        run += 1
        settled = not settle_on
        if settle_on:
            total += value
            count += 1
            if count == sub:
                history.insert(0, total)
                del history[depth:]
                count, total = 0, 0
                if len(history) == depth:
                    newer = sum(history[:subs_per_block])
                    older = sum(history[-subs_per_block:])
                    settled = newer - older < subs_per_block * sub * rise
        if run >= target and settled:
            return k
        run = min(run, target)
    return -1


def trace_study(folder):
    """Lock word and shortfall at lock on every recorded acquisition."""
    lines = {}
    for path in sorted(Path(folder).glob("*.txt")):
        text = path.read_text().splitlines()
        n = int(text[0].split()[-1])
        table = np.array([[int(v) for v in line.split()] for line in text[1:] if line.strip()])
        word, snr, valid, hold = table[:, 0], table[:, 1:3].T, table[:, 3] > 0, table[:, 4] > 0
        windows, rise = RESET[n]
        block = BLOCK_SUBS[n] * sub_windows(n, windows)
        final = snr[:, word >= word[-1] - TRACE_FINAL_WORDS[n]].mean(axis=1) / 256
        locks = []
        shorts = []
        for p in range(2):
            k = detector(n, snr[p], valid, hold, windows, rise)
            if k < 0:
                locks.append(None)
                continue
            locks.append(int(word[k]))
            shorts.append(float(final[p] - snr[p, k + 1 - block:k + 1].mean() / 256))
        lines.setdefault(n, []).append((path.stem, locks, shorts))
    for n, rows in sorted(lines.items()):
        both = [max(locks) for _, locks, _ in rows if None not in locks]
        shorts = [s for _, _, row in rows for s in row]
        late = [name for name, locks, _ in rows if None in locks or max(locks) > TARGET_WORDS[n]]
        print(f"N = {n}: {len(rows)} recorded acquisitions, both polarizations locked in {len(both)}, "
              f"last lock at word {max(both) if both else '-'}, median {int(np.median(both)) if both else '-'}, "
              f"largest shortfall of the last block {max(shorts):.2f} dB, "
              f"{sum(s > SHORT_DB for s in shorts)} polarizations more than {SHORT_DB} dB short")
        if late:
            print(f"  after word {TARGET_WORDS[n]} or no lock: {', '.join(late)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("calibration", nargs="+")
    parser.add_argument("--traces", help="folder of recorded window estimates")
    args = parser.parse_args()
    rng = np.random.default_rng(17)
    for path in args.calibration:
        n = int(Path(path).stem.split("_n")[-1])
        rows = json.loads(Path(path).read_text())
        checked = check_design(path, rows)
        windows, rise = RESET[n]
        sub = sub_windows(n, windows)
        block = BLOCK_SUBS[n] * sub * WINDOW_WORDS
        lag = LAG_BLOCKS[n] * block
        noise = window_noise(rows)
        tau = TAU_WORDS[n]
        rise_short = SHORT_DB * (np.exp(lag / tau) - 1)
        line = [f"N = {n}: {checked} windows equal to the model, WINDOWS {windows}, sub-block {sub * WINDOW_WORDS} "
                f"words, block {block} words, lag {lag} words, RISE {rise / 256:.3f} dB, tau {tau:.0f} words, "
                f"rise at {SHORT_DB} dB short {rise_short:.2f} dB"]
        for point, sigma in zip(POINTS_DB, noise):
            difference = sigma * np.sqrt(2.0 / (BLOCK_SUBS[n] * sub))
            early, missed, delay = approach_study(rng, n, sigma, windows, rise / 256, tau)
            failed, lock, never = flat_study(rng, n, sigma, windows, rise / 256)
            line.append(f"  {point:.0f} dB: window sd {sigma:.3f} dB, difference sd {difference:.3f} dB, "
                        f"early lock {early:.1e} and no lock {missed:.1e} in {APPROACHES} approaches, lock delay "
                        f"median {np.median(delay):.0f} and 99 % {np.percentile(delay, 99):.0f} words; settled: "
                        f"failed checks {failed:.1e}, lock word median {np.median(lock):.0f} and 99.9 % "
                        f"{np.percentile(lock, 99.9):.0f}, no lock {never:.1e} in {FLAT_RUNS} runs")
        # A run of WINDOWS windows above, at BELOW_DB under the threshold,
        # anywhere in ten times the target: at most the number of windows
        # times the chance of one run
        sigma = window_noise(rows, (BELOW_AT_DB,))[0]
        above = 0.5 * math.erfc(BELOW_DB / sigma / math.sqrt(2))
        chance = 10 * TARGET_WORDS[n] / WINDOW_WORDS * above ** windows
        line.append(f"  {BELOW_DB} dB below the threshold, window sd {sigma:.3f} dB at {BELOW_AT_DB:.0f} dB: "
                    f"lock in ten targets at most {chance:.1e}")
        print("\n".join(line), flush=True)
    if args.traces:
        trace_study(args.traces)


if __name__ == "__main__":
    main()
