#!/usr/bin/env python3
# =============================================================================
# gen.py : equalizer step gear and switch floor at low input power
# =============================================================================
"""Stimulus and clock-exact expected values of the equalizer below its input
scale, as the front end's reset gain target leaves it.

The model is the clock-exact adaptation model, which holds the input power
average, the step gear and the signal power floor of the error switch as the
equalizer datasheet gives them (sections 5.9 and 5.11). The floor can be
turned off to find a channel on which the switch would come early without
it. The files, the testbench and every other rule are those of the
adaptation tests.
"""

import importlib.util
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import ib_eq_adapt_model as em  # noqa: E402

_spec = importlib.util.spec_from_file_location("eq_adapt_gen", ROOT / "dv" / "tests" / "eq_adapt_common" / "gen.py")
base = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(base)

# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
PLAIN_MODEL = em.EqAdapt


class GearModel(PLAIN_MODEL):
    """The adaptation model with the signal power floor of the switch optional."""

    use_floor = True

    def sig_floor(self):
        return super().sig_floor() if self.use_floor else 0


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
def scaled_input(words, seed, scale, **kw):
    data = base.eq_input(words, seed, **kw) * scale
    return np.round(data.real) + 1j * np.round(data.imag)


def gear_segment(sc, data, cfg_index, gear, tail_words, label):
    """Reset, the words at full duty, and an SNR check against the float
    equalizer at the step the gear gives."""
    sc.reset(3, cfg=cfg_index, win=sc.add_window(base.spike_window()))
    at = sc.words(data, 1.0)
    cfg = sc.cfgs[cfg_index]
    geared = replace(cfg, mu_cma=cfg.mu_cma - gear, mu_rde=cfg.mu_rde - gear)
    z, _ = base.float_reference(data, geared)
    ref = base.float_snr(z, len(data) - tail_words - 1, len(data) - 2)
    bound = min(ref) - base.CHAIN_MARGIN_DB
    first = at[-tail_words] + em.LATENCY
    last = at[-1] + em.LATENCY
    sc.checks.append(f"snr {label} {first} {last} {bound:.2f}")
    sc.log[f"{label}.input_power"] = round(float(np.mean(np.abs(data) ** 2)) / base.IN_UNIT ** 2, 3)
    sc.log[f"{label}.float_snr_db"] = [round(float(v), 2) for v in ref]
    sc.log[f"{label}.bound_db"] = round(float(bound), 2)
    return at


def scenario_gear(sc):
    """45-degree launch at an input level that takes gear 1 and one at a
    lower level that takes gear 2, each from reset, with a gapped run and a
    restart in the second half of the first."""
    words = 1500
    cfg = sc.add_cfg(base.base_cfg())
    data = scaled_input(words, base.ARGS.seed, 0.62, theta=45.0, phi=45.0)
    gear_segment(sc, data, cfg, 1, 300, "gear1")
    sc.words(data[:200], duty=0.8)
    sc.clock(restart=1)
    sc.words(data[200:600], duty=0.9)
    data = scaled_input(words, base.ARGS.seed + 10, 0.42, theta=30.0, phi=20.0)
    gear_segment(sc, data, cfg, 2, 300, "gear2")
    sc.idle(16)


def floorless_switch(data, cfg):
    """Word of the first cma_met of the geared model without the floor."""
    model = GearModel(base.N, base.ARGS.taps)
    model.use_floor = False
    model.step(em.EqInputs(rst_n=0, cfg=cfg, window=base.spike_window()[..., 0] + 0j))
    for k in range(len(data)):
        if model.step(em.EqInputs(valid=1, data=data[k], cfg=cfg))["cma_met"]:
            return k
    return None


def scenario_floor(sc):
    """Error switch at the reset threshold on a low input, at the lock-time
    step sizes. The spike taps give an output of about half the 16-QAM power,
    whose error power can be below the threshold when the age count is full,
    so the switch must wait for the signal power floor. The first channel
    seed on which the switch comes that early without the floor is used, so
    that the mode check can fail."""
    words = 700
    check_word = 90
    settings = base.base_cfg(mu_cma=10, mu_rde=12, switch_words=0xFFFF, switch_err=0x0100)
    cfg = sc.add_cfg(settings)
    for seed in range(base.ARGS.seed + 20, base.ARGS.seed + 40):
        data = scaled_input(words, seed, 0.58, theta=45.0, phi=0.0)
        early = floorless_switch(data, settings)
        if early is not None and early < check_word:
            break
    else:
        raise SystemExit("no seed gives an early switch without the floor, so the mode check is no check")
    sc.log["floor.seed"] = seed
    sc.log["floor.floorless_cma_met_word"] = early
    sc.reset(3, cfg=cfg, win=sc.add_window(base.spike_window()))
    at = sc.words(data, 1.0)
    sc.checks.append(f"mode floor_cma {at[check_word]} 1")
    sc.checks.append(f"met floor_met {at[0]} {at[-1]} 1")
    sc.checks.append(f"mode floor_rde {at[-1]} 2")
    sc.idle(16)


def main():
    em.EqAdapt = GearModel
    base.SCENARIOS.clear()
    base.SCENARIOS.update(gear=scenario_gear, floor=scenario_floor)
    base.main()


if __name__ == "__main__":
    main()
