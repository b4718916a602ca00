#!/usr/bin/env python3
# =============================================================================
# gen.py : gain-1 load guard on the agreement of both polarizations
# =============================================================================
"""Write the load guard test files into the build folder.

Usage: gen.py [--n N] [--seed SEED] BUILD_DIR

The files have the format of the CFO pull-in test and are replayed by its
testbench. Each polarization has its own offset, so the two estimates can be
made to disagree. The expected frequency of every word and every estimate
come from the integer model of the CFO unit specification (cfo_model.py), and
the frequency is checked against the channel at the words where the guard
holds the load and where it takes it.
"""

import argparse
import importlib.util
import math
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "cfo_common"))
import cfo_model  # noqa: E402

spec = importlib.util.spec_from_file_location("pullin", HERE.parent / "cfo_pullin" / "gen.py")
pullin = importlib.util.module_from_spec(spec)
spec.loader.exec_module(pullin)

AVG = 6
AVG_SINGLE = 8
GAIN = 3
SNR_DB = 20.0
# Standard deviation of one polarization's estimate, GHz times sqrt(pairs), at 20 dB
SIGMA_POL_20DB = 10.0


class GuardSchedule(pullin.Schedule):
    """Schedule with an offset and an amplitude per polarization."""

    def __init__(self, n, seed):
        super().__init__(n, seed)
        self.snr_db = SNR_DB
        self.offsets = [0.0, 0.0]
        self.gains = [1.0, 1.0]

    def channel_word(self):
        s = self.s
        k = self.symbol + np.arange(s)
        self.symbol += s
        y = np.zeros((pullin.NPOL, s), dtype=complex)
        sigma = math.sqrt(10 * pullin.UNIT**2 / 10 ** (self.snr_db / 10) / 2)
        for p in range(pullin.NPOL):
            a = self.rng.choice(pullin.LEVELS, s) + 1j * self.rng.choice(pullin.LEVELS, s)
            rot = np.exp(1j * (2 * np.pi * self.offsets[p] * k + self.phase[p]))
            noise = sigma * (self.rng.standard_normal(s) + 1j * self.rng.standard_normal(s))
            y[p] = self.gains[p] * (a * rot + noise)
        return np.clip(np.round(y.real), -pullin.FULL, pullin.FULL - 1) + 1j * np.clip(np.round(y.imag), -pullin.FULL, pullin.FULL - 1)


def ghz(value):
    return value * 1e9 / pullin.BAUD


def build(n, seed):
    sch = GuardSchedule(n, seed)
    avg = cfo_model.avg_used(AVG, sch.s)
    length = 1 << avg
    pairs = sch.s // 2
    sigma_pol = SIGMA_POL_20DB * 1e9 / math.sqrt(pairs * length) / pullin.BAUD
    sigma = sigma_pol / math.sqrt(2)
    limit = cfo_model.guard_limit(pairs, avg) / 2**32
    sch.limit_mhz = limit * pullin.BAUD / 1e6
    sch.pending_cfg.update(avg=AVG, gain=GAIN, preset=0, freeze=0)

    # Disagreement of 4 GHz, far outside the limit, for four intervals after
    # the restart, then both polarizations at +1.5 GHz
    sch.offsets = [ghz(1.5), ghz(-2.5)]
    sch.phase = list(sch.rng.uniform(0, 2 * np.pi, 2))
    sch.reset()
    sch.idle(2)
    sch.words_for(length + 3)
    sch.words_for(1, pulses_at={0: ("cma_met",)})
    refused = 4
    sch.words_for(refused * length)
    sch.check(0.0, 0.0, "disagreeing estimates, the load waits")
    sch.offsets = [ghz(1.5), ghz(1.5)]
    sch.words_for(2 * length)
    sch.check(0.0, 0.0, "held up to the application word")
    sch.words_for(1)
    sch.check(sch.offsets[0], 4 * sigma, "load once the estimates agree")
    sch.words_for(8 * length, duty=0.8)
    sch.idle(pullin.IDLE_BEFORE_RESET)

    # Single polarization: Y is silent, its estimate stays zero and never
    # agrees with X at +2 GHz, so the combined estimate loads after the wait.
    # The longer intervals put the limit well below the offset.
    single = 1 << cfo_model.avg_used(AVG_SINGLE, sch.s)
    sigma_single = SIGMA_POL_20DB * 1e9 / math.sqrt(pairs * single) / pullin.BAUD
    sch.offsets = [ghz(2.0), 0.0]
    sch.gains = [1.0, 0.0]
    sch.phase = list(sch.rng.uniform(0, 2 * np.pi, 2))
    sch.pending_cfg.update(avg=AVG_SINGLE)
    sch.reset()
    sch.idle(2)
    sch.words_for(single + 5, duty=0.9)
    sch.words_for(1, pulses_at={0: ("singular", "cma_met")})
    waits = cfo_model.GUARD_WAIT
    sch.words_for((2 + waits) * single)
    sch.check(0.0, 0.0, "single polarization, held through the wait")
    sch.words_for(1)
    sch.check(sch.offsets[0], 4 * sigma_single, "fallback to the combined estimate")
    sch.words_for(2 * single)
    sch.idle(pullin.IDLE_BEFORE_RESET)
    sch.pending_cfg.update(avg=AVG)
    sch.reset()
    sch.idle(2)

    # A sequencer restart during the wait drops the armed load, and the next
    # equalizer pulse arms it again with a fresh count
    sch.offsets = [ghz(0.5), ghz(-3.5)]
    sch.gains = [1.0, 1.0]
    sch.words_for(length)
    sch.words_for(1, pulses_at={0: ("cma_met",)})
    sch.words_for(5 * length)
    sch.words_for(1, pulses_at={0: ("acq_restart",)})
    sch.words_for(length)
    sch.check(0.0, 0.0, "sequencer restart during the wait returns to zero")
    sch.words_for(1, pulses_at={0: ("cma_met",)})
    sch.words_for(3 * length)
    sch.offsets = [ghz(0.5), ghz(0.5)]
    sch.words_for(3 * length)
    sch.check(sch.offsets[0], 4 * sigma, "load after the restart once the estimates agree")
    sch.idle(pullin.IDLE_BEFORE_RESET)
    return sch


def check_guard(sch, estimates):
    """The model must have refused the disagreeing intervals, so the case
    cannot pass by a load that the guard never held."""
    gaps = [abs(cfo_model.guard_gap(ex, ey)) / 2**32 * pullin.BAUD / 1e6 for ex, ey, _ in estimates]
    far = sum(1 for g in gaps if g > sch.limit_mhz)
    if far < 4 + cfo_model.GUARD_WAIT:
        raise SystemExit(f"only {far} disagreeing estimates, the guard is hardly exercised")
    return f"limit {sch.limit_mhz:.0f} MHz, {far} of {len(gaps)} estimates outside it"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--n", type=int, default=64)
    parser.add_argument("--seed", type=int, default=23)
    parser.add_argument("out")
    args = parser.parse_args()

    sch = build(args.n, args.seed)
    freqs, estimates = pullin.replay(sch)
    report = pullin.check_channel(sch, freqs)
    report.append(check_guard(sch, estimates))
    pullin.write(args.out, sch, freqs, estimates)
    for line in report:
        print(line)
    print(f"{len(sch.cycles)} cycles, {len(sch.words)} words, {len(estimates)} estimates")


if __name__ == "__main__":
    main()
