#!/usr/bin/env python3
# =============================================================================
# rotation_study.py : 60/-30 launch, float chain against the unit
# =============================================================================
"""Convergence of the 60/-30 launch of the rotation grid over time.

Usage: rotation_study.py [--seeds 1,2,...] [--words W] [--step SIXTEENTHS]
                         [--design-only] [--delay D] [--curves]

Each seed is the seed of the rotation test, so the input of the launch is the
one that test draws. The float chain and the clock-exact model run on the same
samples at the test's settings. --step scales the LMS step by SIXTEENTHS / 16
in both, or in the model alone with --design-only. --delay sets the update
delay of both, in words at full duty, and --curves prints the SNR of both
over every 100 words.
"""

import argparse
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen  # noqa: E402

em = gen.em
lm = gen.lm

GRID_INDEX = 3
THETA, PHI = 60, -30
TAIL_WORDS = 300
WINDOW_WORDS = 100


# -----------------------------------------------------------------------------
# Scaled step
# -----------------------------------------------------------------------------
class ScaledAdapt(em.EqAdapt):
    """Unit model whose gradient sum is multiplied by SIXTEENTHS / 16."""

    sixteenths = 16

    def delta(self, word):
        # Four more bits of shift carry the sixteenths
        return super().delta(replace(word, d=word.d * self.sixteenths, gear=word.gear - 4))


class ScaledConfig(lm.LoopConfig):
    """Float chain settings whose step unit is multiplied by SIXTEENTHS / 16."""

    sixteenths = 16

    @property
    def step_unit(self):
        return lm.LoopConfig.step_unit.fget(self) * self.sixteenths / 16.0


def float_chain(data, cfg, sixteenths):
    """Float equalizer and phase search, with the step scaled."""
    lc = ScaledConfig(n=gen.N, eq_taps=gen.ARGS.taps, mode=cfg.mode, mu_cma=cfg.mu_cma, mu_rde=cfg.mu_rde,
                      leak=cfg.leak, switch_words=cfg.switch_words, switch_err=cfg.switch_err / 256.0,
                      cma_r2=cfg.cma_r2 / 256.0, rde_r2=tuple(v / 256.0 for v in cfg.rde_r2),
                      sing_k=cfg.sing_k, sing_thr=cfg.sing_thr / 32768.0, lms_delay=ARGS.delay)
    u = (data / gen.IN_UNIT).transpose(1, 0, 2, 3).reshape(gen.NPOL, -1)
    lc.sixteenths = sixteenths
    y, trace = lm.equalizer(u, lc)
    z = np.stack([lm.blind_phase(lm.normalize_gain(y[p])) for p in range(gen.NPOL)])
    return z, trace


# -----------------------------------------------------------------------------
# One seed
# -----------------------------------------------------------------------------
def run_seed(seed):
    words = ARGS.words
    data = gen.eq_input(words, seed + 10 * GRID_INDEX, theta=THETA, phi=PHI)
    cfg = gen.base_cfg()
    z, trace = float_chain(data, cfg, 16 if ARGS.design_only else ARGS.step)

    sc = gen.Schedule(seed)
    index = sc.add_cfg(cfg)
    sc.reset(3, cfg=index, win=sc.add_window(gen.spike_window()))
    at = sc.words(data, 1.0)
    sc.idle(16)
    model = ScaledAdapt(gen.N, gen.ARGS.taps)
    model.sixteenths = ARGS.step
    gears = set()
    snaps = []
    for c in sc.clocks:
        inp = em.EqInputs(rst_n=c["rst_n"], valid=c["valid"], data=c["data"], side_epoch=c["side_epoch"],
                          side_bank=c["side_bank"], cfg=sc.cfgs[c["cfg"]], epoch=c["epoch"],
                          window=sc.windows[c["win"]][..., 0] + 1j * sc.windows[c["win"]][..., 1],
                          restart=c["restart"], run=c["run"], lock_loss=c["lock_loss"])
        snaps.append(model.step(inp))
        if c["valid"]:
            gears.add(model.gear())

    latency = em.LATENCY
    tail = min(gen.float_snr(z, words - TAIL_WORDS - 1, words - 2))
    design = min(gen.design_snr(snaps, at[-TAIL_WORDS] + latency, at[-1] + latency))
    bound = tail - gen.CHAIN_MARGIN_DB
    print(f"seed {seed}: float {tail:.2f} dB, bound {bound:.2f} dB, unit {design:.2f} dB, "
          f"margin {design - bound:+.2f} dB, gear float {sorted(set(trace['gear'].tolist()))} "
          f"unit {sorted(gears)}, switch at word {trace['cma_met']}")
    if ARGS.curves:
        starts = range(0, words - WINDOW_WORDS + 1, WINDOW_WORDS)
        f_curve = [min(gen.float_snr(z, a, a + WINDOW_WORDS - 1)) for a in starts]
        d_curve = [min(gen.design_snr(snaps, at[a] + latency, at[a + WINDOW_WORDS - 1] + latency)) for a in starts]
        print("  words        float   unit")
        for a, f, d in zip(starts, f_curve, d_curve):
            print(f"  {a:5d}-{a + WINDOW_WORDS - 1:<5d}  {f:6.2f}  {d:6.2f}")


def main():
    global ARGS
    parser = argparse.ArgumentParser(description="60/-30 launch of the rotation grid over time")
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--words", type=int, default=1500)
    parser.add_argument("--step", type=int, default=16)
    parser.add_argument("--design-only", action="store_true")
    parser.add_argument("--delay", type=int, default=em.UPDATE_AT)
    parser.add_argument("--curves", action="store_true")
    ARGS = parser.parse_args()
    gen.ARGS = argparse.Namespace(taps=15, seed=1, n=gen.N)
    em.UPDATE_AT = ARGS.delay
    for seed in (int(s) for s in ARGS.seeds.split(",")):
        run_seed(seed)


if __name__ == "__main__":
    main()
