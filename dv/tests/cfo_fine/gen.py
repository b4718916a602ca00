#!/usr/bin/env python3
# =============================================================================
# gen.py : phase-search frequency term, step and ramp of the offset
# =============================================================================
"""Write the stimulus and channel checks of the phase-search term.

Usage: gen.py [--n N] [--seed S] BUILD_DIR

The frequency unit and the phase search run as in the chain, the phase
reports of the phase search closing the loop. The channel is
dual-polarization 16-QAM on the symbol grid with AWGN, laser phase noise
and an offset that takes a step and a ramp. A commit of CFO_FREQ with
PRESET set, 200 MHz off the offset, follows, which must leave the tracking
loop as it is. After the gain-1 load the NCO frequency
of chosen words is checked against the carrier model, which closes the
same loop with an ideal phase measurement, the loop delay of the unit
specification and the estimator on the channel words. The tolerance is four
standard deviations of the tracked error that the measurement noise of the
phase search leaves, with a floor. The offset from the channel is reported.
"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import ib_carrier_model as cm  # noqa: E402

NPOL = 2
W_SYM = cm.sm.W_SYM
UNIT = cm.sm.SYM_UNIT
FULL = 1 << (W_SYM - 1)
BAUD = 60e9
LEVELS = np.array([-3, -1, 1, 3]) * UNIT

# Settings of the case, AVG at N = 64 (the load of a 32-word interval is too
# coarse there for a repeatable start) and at the larger sizes
AVG_BY_N = {64: 9, 256: 5, 448: 5}
GAIN = 8
FINE = 6
SNR_DB = 20.0
LINEWIDTH = 100e3

# Offset schedule, in words from the first valid word, and the word of the
# commit
START_HZ = 1.0e9
STEP_WORD = 1800
STEP_HZ = 60e6
RAMP_START = 2500
RAMP_END = 3700
RAMP_HZ = 60e6
COMMIT_WORD = 4210
COMMIT_OFF_HZ = 200e6
TOTAL_WORDS = 4400
CMA_WORD = 4

# Loop delay of the unit specification at full duty, and the noise of one
# word's phase advance (both polarizations) at 20 dB, from the phase search
# model over static records
LOOP_DELAY = 37
ADVANCE_NOISE_HZ = 6e6

# Tolerance: four standard deviations of the tracked error, and a floor for
# the gain of the phase search, which is below one near its tracking limit
TOLERANCE_FLOOR_HZ = 3e6


def offset_hz(word):
    f = START_HZ
    if word >= STEP_WORD:
        f += STEP_HZ
    if word >= RAMP_END:
        f += RAMP_HZ
    elif word >= RAMP_START:
        f += RAMP_HZ * (word - RAMP_START) / (RAMP_END - RAMP_START)
    return f


def channel(s, rng):
    """Symbols of every word, (words, NPOL, S) complex integers."""
    count = TOTAL_WORDS * s
    freq = np.repeat([offset_hz(w) for w in range(TOTAL_WORDS)], s) / BAUD
    phase = 2 * np.pi * np.cumsum(freq)
    walk = rng.normal(0.0, math.sqrt(2 * math.pi * LINEWIDTH / BAUD), count)
    phase = phase + np.cumsum(walk) + 0.7
    sigma = math.sqrt(10 * UNIT**2 / 10 ** (SNR_DB / 10) / 2)
    y = np.zeros((NPOL, count), dtype=complex)
    for p in range(NPOL):
        a = rng.choice(LEVELS, count) + 1j * rng.choice(LEVELS, count)
        noise = sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        y[p] = a * np.exp(1j * (phase + 1.1 * p)) + noise
    y = np.clip(np.round(y.real), -FULL, FULL - 1) + 1j * np.clip(np.round(y.imag), -FULL, FULL - 1)
    return y.reshape(NPOL, TOTAL_WORDS, s).transpose(1, 0, 2)


def model(words, s, avg):
    """Model frequency of every word, turns per symbol."""
    loop = cm.FrequencyLoop(avg=avg, gain=GAIN, fine=FINE, s=s)
    used = []
    reports = {}
    for w in range(TOTAL_WORDS):
        if w == CMA_WORD + 1:
            loop.restart()
        if w == COMMIT_WORD:
            loop.commit(True, commit_freq())
        for source in [k for k in reports if k + LOOP_DELAY <= w]:
            loop.phase_report(source, reports.pop(source))
        f = loop.word(words[w])
        used.append(f)
        truth = offset_hz(w) / BAUD
        reports[w] = s * (truth - f)
    return np.array(used)


def commit_freq():
    """CFO_FREQ of the commit, turns per symbol as the register holds it."""
    code = cm.q32(cm.turns(offset_hz(COMMIT_WORD) + COMMIT_OFF_HZ))
    return (code - (1 << 32) if code >> 31 else code) / 2**32


def loop_noise_hz():
    """Standard deviation of the tracked frequency from the report noise."""
    g = 2.0**-FINE
    return ADVANCE_NOISE_HZ * math.sqrt(g / (2 - g))


def schedule(avg):
    """Words and labels of the channel checks."""
    load = CMA_WORD + 1 + 2 * 2**avg
    return [
        (load + 400, "pull-in after the gain-1 load"),
        (STEP_WORD - 1, "before the step"),
        (STEP_WORD + 150, "150 words after the step"),
        (STEP_WORD + 400, "400 words after the step"),
        (RAMP_START + 600, "mid-ramp"),
        (RAMP_END - 1, "end of the ramp"),
        (RAMP_END + 400, "400 words after the ramp"),
        (COMMIT_WORD + 60, "60 words after a commit of CFO_FREQ with PRESET set"),
        (TOTAL_WORDS - 1, "last word"),
    ]


def write(out, s, avg, words, checks):
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    digits = (NPOL * s * 2 * W_SYM + 3) // 4
    with open(out / "data.hex", "w") as f:
        for y in words:
            word = 0
            for p in range(NPOL):
                for k in range(s):
                    for i, v in enumerate((y[p, k].real, y[p, k].imag)):
                        word |= (int(v) & ((1 << W_SYM) - 1)) << (((p * s + k) * 2 + i) * W_SYM)
            f.write(f"{word:0{digits}x}\n")
    with open(out / "check.hex", "w") as f:
        for word, expected, offset, tolerance in checks:
            f.write(f"{word << 96 | expected << 64 | offset << 32 | tolerance:032x}\n")
    with open(out / "sizes.txt", "w") as f:
        f.write(f"{len(words)} {len(checks)} {CMA_WORD} {avg} {GAIN} {FINE} {COMMIT_WORD} "
                f"{cm.q32(commit_freq())}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--n", type=int, default=64)
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("out")
    args = parser.parse_args()

    s = 7 * (args.n // 2) // 8
    avg = AVG_BY_N[args.n]
    rng = np.random.default_rng(args.seed)
    words = channel(s, rng)
    used = model(words, s, avg)
    sigma = loop_noise_hz()

    checks = []
    for word, label in schedule(avg):
        truth = offset_hz(word)
        error = cm.hz(used[word]) - truth
        tolerance = max(4 * sigma, TOLERANCE_FLOOR_HZ)
        if abs(error) > 10e6:
            raise SystemExit(f"model does not track: {label}, error {error / 1e6:.1f} MHz")
        checks.append((word, cm.q32(used[word]), cm.q32(cm.turns(truth)), cm.q32(cm.turns(tolerance))))
        print(f"{label}: word {word}, model error {error / 1e6:+.2f} MHz, tolerance {tolerance / 1e6:.2f} MHz")
    load = CMA_WORD + 1 + 2 * 2**avg
    print(f"model error at the load: {(cm.hz(used[load]) - offset_hz(load)) / 1e6:+.1f} MHz")
    write(args.out, s, avg, words, checks)


if __name__ == "__main__":
    main()
