#!/usr/bin/env python3
# =============================================================================
# gen.py : CFO pull-in and tracking schedules from a known channel
# =============================================================================
"""Write the CFO loop test files into the build folder.

Usage: gen.py [--n N] [--case pullin|loop|launch45] BUILD_DIR

The channel is dual-polarization 16-QAM on the symbol grid with a known
offset and additive white Gaussian noise. The expected frequency of every
word and every estimate come from the model of the CFO unit specification
(cfo_model.py). The frequency is also checked against the channel offset
with the tolerance of the specification (four standard deviations).
"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "cfo_common"))
import cfo_model  # noqa: E402

NPOL = 2
W_SYM = cfo_model.W_SYM
UNIT = 1 << cfo_model.LOG2_SYM_UNIT
FULL = 1 << (W_SYM - 1)
BAUD = 60e9
MASK32 = (1 << 32) - 1
LEVELS = np.array([-3, -1, 1, 3]) * UNIT
IDLE_BEFORE_RESET = 40
# Clocks from the last word of an interval to its estimate at the output
EST_LATENCY = 30

# Standard deviation of one estimate, GHz times sqrt(pairs), at 16 dB
SIGMA_16DB = 12.5


def q32(turns):
    return int(round(turns * 2.0 ** 32)) & MASK32


def signed32(x):
    x &= MASK32
    return x - (1 << 32) if x >> 31 else x


class Schedule:
    def __init__(self, n, seed):
        self.s = 7 * (n // 2) // 8
        self.rng = np.random.default_rng(seed)
        self.cycles = []
        self.words = []
        self.checks = []          # (word index, offset Q0.32, tolerance Q0.32, label)
        self.pending_cfg = dict(freeze=0, preset=0, gain=4, avg=4, freq=0)
        self.epoch = 0
        self.symbol = 0
        self.phase = [0.0, 0.0]
        self.offset = 0.0
        self.snr_db = 16.0
        self.run = 1
        self.word_count = 0
        self.mixed = False

    def channel_word(self):
        s = self.s
        k = self.symbol + np.arange(s)
        self.symbol += s
        y = np.zeros((NPOL, s), dtype=complex)
        sigma = math.sqrt(10 * UNIT**2 / 10 ** (self.snr_db / 10) / 2)
        for p in range(NPOL):
            a = self.rng.choice(LEVELS, s) + 1j * self.rng.choice(LEVELS, s)
            rot = np.exp(1j * (2 * np.pi * self.offset * k + self.phase[p]))
            noise = sigma * (self.rng.standard_normal(s) + 1j * self.rng.standard_normal(s))
            v = a * rot + noise
            y[p] = v
        if self.mixed:
            # 45-degree launch with 45 degrees between the polarizations
            phi = np.exp(1j * np.pi / 4)
            y = np.stack([(y[0] + phi * y[1]) / math.sqrt(2), (-np.conj(phi) * y[0] + y[1]) / math.sqrt(2)])
        return np.clip(np.round(y.real), -FULL, FULL - 1) + 1j * np.clip(np.round(y.imag), -FULL, FULL - 1)

    def cycle(self, rst_n=1, valid=0, pulses=(), toggle=False):
        if toggle:
            self.epoch ^= 1
        cyc = dict(rst_n=rst_n, valid=valid, epoch=self.epoch, pending=self.epoch,
                   cfg=dict(self.pending_cfg), run=self.run, pulses=tuple(pulses))
        if rst_n and valid:
            cyc["word"] = len(self.words)
            self.words.append(self.channel_word())
            self.word_count += 1
        self.cycles.append(cyc)

    def reset(self, count=4):
        for _ in range(count):
            self.cycle(rst_n=0)

    def words_for(self, count, duty=1.0, pulses_at=None):
        sent = 0
        while sent < count:
            valid = 1 if duty >= 1.0 else int(self.rng.random() < duty)
            pulses = pulses_at.get(sent, ()) if (pulses_at and valid) else ()
            self.cycle(valid=valid, pulses=pulses)
            sent += valid

    def idle(self, count):
        for _ in range(count):
            self.cycle()

    def check(self, offset_turns, tolerance_turns, label):
        self.checks.append((self.word_count - 1, q32(offset_turns), q32(tolerance_turns), label))


# -----------------------------------------------------------------------------
# Schedules
# -----------------------------------------------------------------------------
def sigma_turns(pairs_per_word, length):
    return SIGMA_16DB * 1e9 / math.sqrt(pairs_per_word * 2 * length) / BAUD


def tracked(sigma, gain, intervals):
    mu = 2.0 ** -gain
    return sigma * math.sqrt(mu / (2 - mu) + (1 - mu) ** (2 * intervals))


def build_pullin(n, seed):
    """Reset, one held interval, restart by cma_met, gain-1 load, tracking."""
    sch = Schedule(n, seed)
    avg, gain, track = (9, 3, 16) if n == 64 else (5, 4, 24)
    length = 1 << cfo_model.avg_used(avg, sch.s)
    pairs = sch.s // 2
    sigma = sigma_turns(pairs, length)
    for index, ghz in enumerate([0.0, 1.0, -1.0, 2.0, -2.0]):
        sch.offset = ghz * 1e9 / BAUD
        sch.phase = list(sch.rng.uniform(0, 2 * np.pi, 2))
        sch.pending_cfg.update(avg=avg, gain=gain, preset=0, freeze=0)
        sch.reset()
        sch.idle(2)
        duty = 0.8 if index == 1 else 1.0
        # Held interval, then the equalizer reports its CMA threshold
        sch.words_for(length + 3, duty=duty)
        sch.check(0.0, 0.0, f"{ghz:+.0f} GHz held at zero before the restart")
        sch.words_for(1, pulses_at={0: ("cma_met",)})
        sch.words_for(length - 3 + 2 * length, duty=duty)
        sch.check(sch.offset, 4 * sigma, f"{ghz:+.0f} GHz gain-1 load")
        sch.words_for(track * length, duty=duty)
        sch.check(sch.offset, 4 * tracked(sigma, gain, track), f"{ghz:+.0f} GHz tracked")
        sch.idle(IDLE_BEFORE_RESET)
    return sch


def build_launch45(n, seed):
    """Mixed polarizations until the equalizer separates them (DR-16)."""
    sch = Schedule(n, seed)
    avg, gain = 9, 3
    length = 1 << cfo_model.avg_used(avg, sch.s)
    sigma = sigma_turns(sch.s // 2, length)
    for ghz in (2.0, -2.0):
        sch.offset = ghz * 1e9 / BAUD
        sch.pending_cfg.update(avg=avg, gain=gain, preset=0, freeze=0)
        sch.reset()
        sch.mixed = True
        sch.words_for(3 * length + 17)
        sch.check(0.0, 0.0, f"{ghz:+.0f} GHz mixed, no load before the threshold")
        sch.mixed = False
        sch.words_for(1, pulses_at={0: ("cma_met",)})
        sch.words_for(2 * length + 3)
        sch.check(sch.offset, 4 * sigma, f"{ghz:+.0f} GHz load after the separation")
        sch.words_for(8 * length)
        sch.check(sch.offset, 4 * tracked(sigma, gain, 8), f"{ghz:+.0f} GHz tracked")
        sch.idle(IDLE_BEFORE_RESET)
    return sch


def build_loop(n, seed):
    """Freeze, run low, singularity restart, sequencer restart and presets."""
    sch = Schedule(n, seed)
    avg, gain = 6, 2
    length = 1 << cfo_model.avg_used(avg, sch.s)
    sch.offset = 1.5e9 / BAUD
    sch.snr_db = 20.0
    preset_freq = q32(-0.5e9 / BAUD)
    sch.pending_cfg.update(avg=avg, gain=gain, preset=1, freq=preset_freq)
    sch.reset()
    # Preset holds until the first load
    sch.words_for(2 * length + 5, duty=0.7)
    sch.check(-0.5e9 / BAUD, 0.0, "preset held before any restart")
    # Sequencer run low: the load waits
    sch.run = 0
    sch.words_for(1, pulses_at={0: ("cma_met",)})
    sch.words_for(3 * length)
    sch.check(-0.5e9 / BAUD, 0.0, "preset held while run is low")
    sch.run = 1
    sch.words_for(2 * length, duty=0.9)
    # Frozen by a commit
    sch.pending_cfg.update(freeze=1, preset=0)
    sch.cycle(valid=1, toggle=True)
    sch.words_for(4 * length)
    frozen_at = sch.word_count - 1
    sch.pending_cfg.update(freeze=0)
    sch.cycle(valid=1, toggle=True)
    sch.words_for(6 * length, duty=0.8)
    # Singularity reinitialization reloads at gain 1
    sch.words_for(7, pulses_at={3: ("singular",)})
    sch.words_for(4 * length)
    # Sequencer restart returns the NCO to its preset, here zero, and waits
    # for the equalizer; a pulse in the same clock does not arm the load
    sch.words_for(1, pulses_at={0: ("acq_restart",)})
    sch.words_for(length + 1)
    sch.check(0.0, 0.0, "sequencer restart back to zero")
    sch.words_for(1, pulses_at={0: ("cma_met", "acq_restart")})
    sch.words_for(4 * length)
    sch.check(0.0, 0.0, "sequencer restart holds without an equalizer pulse")
    sch.words_for(1, pulses_at={0: ("acq_restart",)})
    sch.idle(3)
    sch.cycle(pulses=("cma_met",))
    sch.words_for(2 * length + 2)
    sch.check(sch.offset, 4 * sigma_turns(sch.s // 2, length), "load armed by the equalizer after the restart")
    sch.words_for(4 * length)
    # A commit of PRESET and CFO_FREQ while the loop tracks leaves the NCO and
    # the intervals to the loop, and the next sequencer restart takes it
    sch.pending_cfg.update(preset=1, freq=q32(0.2e9 / BAUD))
    sch.cycle(valid=1, toggle=True)
    sch.words_for(2 * length + 3, duty=0.9)
    sch.check(sch.offset, 4 * sigma_turns(sch.s // 2, length), "commit of PRESET while tracking")
    sch.words_for(1, pulses_at={0: ("acq_restart",)})
    sch.words_for(1)
    sch.check(0.2e9 / BAUD, 0.0, "preset by the sequencer restart after the commit")
    sch.words_for(6 * length)
    sch.idle(IDLE_BEFORE_RESET)
    sch.reset()
    sch.words_for(length)
    sch.check(0.2e9 / BAUD, 0.0, "datapath reset returns to the preset")
    # Resets in mid-traffic: one while an estimate is in flight, one in the
    # middle of an interval, each of a single clock. A reset holds the CFO run
    # level low until the next CMA pulse.
    sch.words_for(1, pulses_at={0: ("cma_met",)})
    sch.words_for(2 * length)
    sch.words_for(10)
    sch.reset(count=1)
    sch.words_for(length + 20)
    sch.reset(count=1)
    sch.words_for(3, pulses_at={1: ("singular", "cma_met")})
    sch.words_for(3 * length + 5, duty=0.9)
    sch.check(sch.offset, 4 * sigma_turns(sch.s // 2, length), "load after resets in mid-traffic")
    # AVG below the minimum runs intervals of AVG_MIN, back to back
    sch.pending_cfg.update(avg=2, preset=0)
    sch.cycle(valid=1, toggle=True)
    sch.words_for(3, pulses_at={1: ("cma_met",)})
    sch.words_for(4 << cfo_model.avg_min(sch.s))
    sch.idle(IDLE_BEFORE_RESET)
    sch.frozen_at = frozen_at
    return sch


# -----------------------------------------------------------------------------
# Model replay
# -----------------------------------------------------------------------------
def replay(sch):
    model = None
    active = None
    epoch = 0
    freqs = []
    last_cycles = []          # cycle of the last word of each interval
    # CFO run level as the testbench drives it in place of the sequencer: high
    # with run from the clock after a CMA pulse, low from the clock after a
    # sequencer restart or a reset
    cma_seen = False
    for t, cyc in enumerate(sch.cycles):
        pulses = cyc["pulses"]
        cfo_run = bool(cyc["run"]) and cma_seen
        cma_seen = (cma_seen or "cma_met" in pulses) and "acq_restart" not in pulses and bool(cyc["rst_n"])
        if not cyc["rst_n"]:
            active = dict(cyc["cfg"])
            epoch = cyc["pending"]
            estimates = model.estimates if model else []
            model = cfo_model.CfoModel(active)
            model.estimates = estimates
            continue
        if cyc["valid"]:
            load = cyc["epoch"] != epoch
            if load:
                active = dict(cyc["cfg"])
                epoch = cyc["epoch"]
            count = len(model.estimates)
            freq = model.word(sch.words[cyc["word"]], active, cfo_run)
            freqs.append(freq)
            if len(model.estimates) > count:
                last_cycles.append(t)
        # the CMA pulse only raises the run level, the unit does not take it
        model.clock([{"acq_restart": "acq"}.get(kind, kind) for kind in pulses if kind != "cma_met"], cfo_run)
    # A datapath reset drops the estimates still in the pipeline
    kept = []
    for estimate, t in zip(model.estimates, last_cycles):
        span = sch.cycles[t + 1:t + EST_LATENCY]
        if all(c["rst_n"] for c in span) and t + EST_LATENCY <= len(sch.cycles):
            kept.append(estimate)
    return freqs, kept


def check_channel(sch, freqs):
    report = []
    for word, offset, tolerance, label in sch.checks:
        error = signed32(freqs[word] - offset)
        if abs(error) > tolerance:
            raise SystemExit(f"model misses the channel: {label}, error {error / 2**32 * BAUD / 1e6:.1f} MHz")
        report.append(f"{label}: error {error / 2**32 * BAUD / 1e6:+.1f} MHz, "
                      f"tolerance {tolerance / 2**32 * BAUD / 1e6:.1f} MHz")
    return report


def write(out, sch, freqs, estimates):
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    s = sch.s
    with open(out / "ctrl.hex", "w") as f:
        for cyc in sch.cycles:
            c = cyc["cfg"]
            pulses = cyc["pulses"]
            word = cyc["rst_n"] | cyc["valid"] << 1 | cyc["epoch"] << 2 | cyc["pending"] << 3
            word |= ("cma_met" in pulses) << 4 | ("singular" in pulses) << 5
            word |= ("acq_restart" in pulses) << 6 | cyc["run"] << 7
            word |= c["freeze"] << 8 | c["preset"] << 9 | c["gain"] << 12 | c["avg"] << 16
            word |= (c["freq"] & MASK32) << 32
            f.write(f"{word:016x}\n")
    digits = (NPOL * s * 2 * W_SYM + 3) // 4
    with open(out / "data.hex", "w") as f:
        for y in sch.words:
            word = 0
            for p in range(NPOL):
                for k in range(s):
                    for i, v in enumerate((y[p, k].real, y[p, k].imag)):
                        word |= (int(v) & ((1 << W_SYM) - 1)) << (((p * s + k) * 2 + i) * W_SYM)
            f.write(f"{word:0{digits}x}\n")
    with open(out / "freq.hex", "w") as f:
        for v in freqs:
            f.write(f"{v & MASK32:08x}\n")
    with open(out / "est.hex", "w") as f:
        for ex, ey, _ in estimates:
            f.write(f"{(ey & MASK32) << 32 | (ex & MASK32):016x}\n")
    with open(out / "check.hex", "w") as f:
        for word, offset, tolerance, _ in sch.checks:
            f.write(f"{word << 64 | offset << 32 | tolerance:024x}\n")
    with open(out / "sizes.txt", "w") as f:
        f.write(f"{len(sch.cycles)} {len(sch.words)} {len(freqs)} {len(estimates)} {len(sch.checks)}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--n", type=int, default=64)
    parser.add_argument("--case", choices=("pullin", "loop", "launch45"), default="pullin")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("out")
    args = parser.parse_args()

    build = {"pullin": build_pullin, "loop": build_loop, "launch45": build_launch45}[args.case]
    sch = build(args.n, args.seed)
    freqs, estimates = replay(sch)
    report = check_channel(sch, freqs)
    if args.case == "loop":
        held = set(freqs[sch.frozen_at - 3 * 64:sch.frozen_at + 1])
        if len(held) != 1:
            raise SystemExit("model frequency moved while frozen")
        if len(set(freqs)) < 8:
            raise SystemExit("the loop case hardly tracks")
    if args.case == "launch45":
        # Estimates of the mixed intervals, which a load at the first estimate would take
        mixed = [signed32(e[2] - q32(2e9 / BAUD)) / 2**32 * BAUD / 1e6 for e in estimates[:3]]
        report.append("mixed-interval estimate errors at +2 GHz: " + ", ".join(f"{m:+.0f} MHz" for m in mixed))
    write(args.out, sch, freqs, estimates)
    for line in report:
        print(line)
    print(f"{len(sch.cycles)} cycles, {len(sch.words)} words, {len(estimates)} estimates")


if __name__ == "__main__":
    main()
