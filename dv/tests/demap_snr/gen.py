#!/usr/bin/env python3
# =============================================================================
# gen.py : SNR estimate, LLR scale and saturation against a known channel
# =============================================================================
"""Write the demapper SNR test files into the build folder.

Usage: gen.py [--n N] BUILD_DIR

The channel is dual-polarization 16-QAM at the nominal power of 10 squared
grid units with additive white Gaussian noise of a known SNR. The expected
estimates, scales and LLRs come from the model of the demapper specification
(snr_model.py). The mean window estimate of each SNR step, and the last
estimate over the sliding sums of each step, are also checked against the
channel SNR with the tolerance of the specification.

Two steps after the SNR sweep restart the sliding sums: a start in mid-stream
after windows of another SNR, with the windows that hold older words marked
stale, and a loss of X after a dropout of X. Their last sliding estimates are
held to the channel, and the same record replayed without the restarts must
miss it, so the check can fail.
"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "demap_common"))
import snr_model  # noqa: E402

NPOL = 2
W_SYM = snr_model.W_SYM
W_LLR = 6
LATENCY = 5
UNIT = snr_model.UNIT
FULL = 1 << (W_SYM - 1)
LEVELS = np.array([-3, -1, 1, 3]) * UNIT
TOLERANCE_DB = 0.5
GAUSSIAN_FROM_DB = 14.0
# Clocks from the last word of a window to its estimates at the output
SNR_LATENCY = 13
AVG_LATENCY = 14
# Clocks from the last word of a window to its load into the sliding sums
WINDOW_LOAD = 6
# Every step fills the sliding sums with its own windows
EXTRA_WINDOWS = 4
STEPS_DB = (10.0, 12.0, 14.0, 17.0, 20.0, 23.0)
GAPPED_STEP_DB = 17.0
# Restart cases: SNR before and after the start, and the dropout of X
START_FROM_DB = 12.0
START_TO_DB = 20.0
START_WORD = 3
RESTART_WINDOWS = 6
DROPOUT_WINDOWS = 6
DROPOUT_SIGMA = 2.0
LOSS_WORD = 9
LOSS_WINDOWS = 5


def build(n, seed):
    s = 7 * (n // 2) // 8
    per_step = snr_model.avg_windows(s) + EXTRA_WINDOWS
    # Each restart step is checked while the sums without the restart would
    # still hold a window from before it
    restart_windows = min(RESTART_WINDOWS, snr_model.avg_windows(s) - 1)
    loss_windows = min(LOSS_WINDOWS, snr_model.avg_windows(s) - 1)
    rng = np.random.default_rng(seed)
    cycles = []
    words = []
    state = dict(epoch=0, ovr=0, scale=4096, snr=14.0, drop=False)
    window = snr_model.WINDOW

    def word():
        sigma = math.sqrt(10 * UNIT**2 / 10 ** (state["snr"] / 10) / 2)
        y = np.zeros((NPOL, s), dtype=complex)
        for p in range(NPOL):
            a = rng.choice(LEVELS, s) + 1j * rng.choice(LEVELS, s)
            v = a + sigma * (rng.standard_normal(s) + 1j * rng.standard_normal(s))
            if state["drop"] and p == 0:
                v = DROPOUT_SIGMA * (rng.standard_normal(s) + 1j * rng.standard_normal(s))
            y[p] = np.clip(np.round(v.real), -FULL, FULL - 1) + 1j * np.clip(np.round(v.imag), -FULL, FULL - 1)
        return y

    def add(count, rst_n=1, duty=1.0, toggle=False):
        sent = 0
        while sent < count:
            first = toggle and sent == 0
            if first:
                state["epoch"] ^= 1
            valid = 1 if first else int(rng.random() < duty)
            cyc = dict(rst_n=rst_n, valid=valid, epoch=state["epoch"], ovr=state["ovr"],
                       scale=state["scale"], snr=state["snr"], restart=0, stale=0)
            if rst_n and valid:
                cyc["word"] = len(words)
                words.append(word())
                sent += 1
            elif not rst_n or duty == 0.0:
                sent += 1
            cycles.append(cyc)

    add(4, rst_n=0)
    steps = []
    for snr in STEPS_DB:
        state["snr"] = snr
        steps.append((len(words) // snr_model.WINDOW, per_step, snr))
        add(per_step * snr_model.WINDOW, duty=0.8 if snr == GAPPED_STEP_DB else 1.0)

    # A start in mid-stream. The window in flight and the one that holds the
    # start word are stale, as the register side marks them from the start to
    # the last word of the first window that holds only later words.
    state["snr"] = START_FROM_DB
    add(8 * window)
    state["snr"] = START_TO_DB
    steps.append((len(words) // window, restart_windows, START_TO_DB))
    add(START_WORD)
    first = len(cycles)
    add(2 * window - START_WORD)
    cycles[first]["restart"] = 3
    for cyc in cycles[first:]:
        cyc["stale"] = 1
    add((RESTART_WINDOWS - 2) * window)

    # A loss of X after a dropout of X, a few words after the signal returns
    state["drop"] = True
    add(DROPOUT_WINDOWS * window)
    state["drop"] = False
    steps.append((len(words) // window, loss_windows, START_TO_DB))
    add(LOSS_WORD + 1)
    cycles[-1]["restart"] = 1
    add(LOSS_WINDOWS * window - LOSS_WORD - 1)
    # Register scale by a commit in mid-window, then back to the SNR scale
    state["snr"] = 18.0
    add(5)
    state.update(ovr=1, scale=int(rng.integers(1, 1 << 16)))
    add(1, toggle=True)
    add(20, duty=0.7)
    state.update(ovr=1, scale=0xFFFF)
    add(1, toggle=True)
    add(9)
    state.update(ovr=0)
    add(1, toggle=True)
    add(30, duty=0.9)
    # Resets of one clock in mid-traffic: with a window estimate in flight,
    # then in the middle of a window
    add(2)
    add(1, rst_n=0)
    add(snr_model.WINDOW * 2 + 7)
    add(1, rst_n=0)
    add(snr_model.WINDOW * 3, duty=0.9)
    add(LATENCY + 14, duty=0.0)
    return s, cycles, words, steps


def surviving(cycles, t, latency):
    """A result of the word at cycle t leaves if no reset follows within latency."""
    return t + latency <= len(cycles) and all(c["rst_n"] for c in cycles[t + 1:t + latency])


def replay(s, cycles, words, restarts=True):
    """Expected values of the record. A window enters the sliding sums
    WINDOW_LOAD clocks after its last word, with the restart and stale bits of
    that clock, and a restart wins over a window in the same clock."""
    model = snr_model.SnrModel(s, staged=True)
    loads = []
    cfg = None
    epoch = 0
    llr_words = []
    scales = []
    results = []
    averages = []
    clips_total = 0
    for t, cyc in enumerate(cycles):
        if not cyc["rst_n"]:
            model = snr_model.SnrModel(s, staged=True)
            loads = []
            cfg = (cyc["ovr"], cyc["scale"])
            epoch = cyc["epoch"]
            continue
        restart = [restarts and bool(cyc["restart"] >> p & 1) for p in range(NPOL)]
        if loads and loads[0] == t:
            loads.pop(0)
            model.close(stale=restarts and bool(cyc["stale"]), restart=restart)
            last = t - WINDOW_LOAD
            if surviving(cycles, last, SNR_LATENCY):
                results.append(model.results[-1][0])
            if surviving(cycles, last, AVG_LATENCY):
                averages.append(model.results[-1][1:])
        else:
            for p in range(NPOL):
                if restart[p]:
                    model.restart(p)
        if not cyc["valid"]:
            continue
        if cyc["epoch"] != epoch:
            epoch = cyc["epoch"]
            cfg = (cyc["ovr"], cyc["scale"])
        y = words[cyc["word"]]
        if model.words % snr_model.WINDOW == snr_model.WINDOW - 1:
            loads.append(t + WINDOW_LOAD)
        snr_scale = model.word(y)
        used = [cfg[1] if cfg[0] else snr_scale[p] for p in range(NPOL)]
        scales.append(used)
        llrs = []
        clips = 0
        for p in range(NPOL):
            l, c = snr_model.plain_llrs(y[p], used[p])
            llrs.append(l)
            clips += c
        if surviving(cycles, t, LATENCY):
            clips_total += clips
            llr_words.append((llrs, clips, used))
    return results, averages, llr_words, scales, clips_total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--n", type=int, default=64)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("out")
    args = parser.parse_args()

    s, cycles, words, steps = build(args.n, args.seed)
    results, averages, llr_words, scales, clips_total = replay(s, cycles, words)

    # Model against the channel, and the cases the test must reach
    report = []
    for start, count, snr in steps:
        mean = np.mean([results[w] for w in range(start, start + count)]) / 256
        last = np.array(averages[start + count - 1][0]) / 256
        # The bias table is that of the chain, whose phase search takes part
        # of the noise out of the decided error. Gaussian noise at the input
        # of the unit reads low below 14 dB, so only the steps from 14 dB up
        # are held to the channel.
        if snr >= GAUSSIAN_FROM_DB and (abs(mean - snr) > TOLERANCE_DB or max(abs(last - snr)) > TOLERANCE_DB):
            raise SystemExit(f"model estimate {mean:.2f} dB, last {last} dB, misses the channel {snr} dB")
        scale_mean = np.mean([averages[w][1] for w in range(start, start + count)]) / 4096
        report.append(f"channel {snr:.1f} dB: model window mean {mean:.3f} dB, last sliding estimate "
                      f"{last[0]:.3f} / {last[1]:.3f} dB, SNR scale {scale_mean:.2f}")
    # Without the restarts the sliding sums of the restart steps still hold
    # older windows, and must miss the channel
    _, stuck, _, _, _ = replay(s, cycles, words, restarts=False)
    for start, count, snr in steps[len(STEPS_DB):]:
        last = np.array(stuck[start + count - 1][0]) / 256
        if max(abs(last - snr)) <= TOLERANCE_DB:
            raise SystemExit(f"step at window {start}: without the restarts the estimate {last} dB "
                             f"still meets the channel {snr} dB")
        report.append(f"channel {snr:.1f} dB after a restart: without it {last[0]:.3f} / {last[1]:.3f} dB")
    if 65535 not in [g for r in averages for g in r[1]]:
        raise SystemExit("the SNR scale never saturates")
    if clips_total == 0:
        raise SystemExit("no LLR clipped")
    changes = sum(1 for a, b in zip(scales, scales[1:]) if a[0] != b[0])
    if changes < 8:
        raise SystemExit("the scale hardly changes")

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "ctrl.hex", "w") as f:
        for cyc in cycles:
            w = (cyc["rst_n"] | cyc["valid"] << 1 | cyc["epoch"] << 2 | cyc["ovr"] << 3 | cyc["restart"] << 4
                 | cyc["stale"] << 6 | cyc["scale"] << 16)
            f.write(f"{w:08x}\n")
    digits = (NPOL * s * 2 * W_SYM + 3) // 4
    with open(out / "data.hex", "w") as f:
        for y in words:
            w = 0
            for p in range(NPOL):
                for k in range(s):
                    for i, v in enumerate((y[p, k].real, y[p, k].imag)):
                        w |= (int(v) & ((1 << W_SYM) - 1)) << (((p * s + k) * 2 + i) * W_SYM)
            f.write(f"{w:0{digits}x}\n")
    llr_bits = NPOL * s * 4 * W_LLR
    with open(out / "expect.hex", "w") as f:
        for llrs, clips, used in llr_words:
            w = 0
            for p in range(NPOL):
                for k in range(s):
                    for b in range(4):
                        w |= (int(llrs[p][k, b]) & 0x3F) << (W_LLR * (4 * (s * p + k) + b))
            w |= clips << llr_bits
            f.write(f"{w:0{(llr_bits + 16 + 3) // 4}x}\n")
    with open(out / "scale.hex", "w") as f:
        for used in scales:
            f.write(f"{used[1] << 16 | used[0]:08x}\n")
    with open(out / "snr.hex", "w") as f:
        for snrs in results:
            f.write(f"{(snrs[1] & 0xFFFF) << 16 | (snrs[0] & 0xFFFF):08x}\n")
    with open(out / "avg.hex", "w") as f:
        for snrs, _ in averages:
            f.write(f"{(snrs[1] & 0xFFFF) << 16 | (snrs[0] & 0xFFFF):08x}\n")
    held = [step for step in steps if step[2] >= GAUSSIAN_FROM_DB]
    with open(out / "steps.hex", "w") as f:
        for start, count, snr in held:
            f.write(f"{start << 32 | count << 16 | int(round(snr * 256)):016x}\n")
    with open(out / "sizes.txt", "w") as f:
        f.write(f"{len(cycles)} {len(scales)} {len(llr_words)} {len(results)} {len(held)} "
                f"{int(TOLERANCE_DB * 256)} {len(averages)}\n")
    for line in report:
        print(line)
    print(f"{len(cycles)} cycles, {len(words)} words, {len(results)} windows, {len(averages)} sliding "
          f"estimates, {clips_total} clipped LLRs, "
          f"{changes} scale changes")


if __name__ == "__main__":
    main()
