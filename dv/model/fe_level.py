#!/usr/bin/env python3
# =============================================================================
# fe_level.py : forward FFT headroom at the front-end reset levels
# =============================================================================

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import channel  # noqa: E402
import ib_model as model  # noqa: E402

BUILDS = (64, 256, 448)
# Dispersion of the top-level chain tests, two thirds of each limit or less
DISPERSION = {64: 400.0, 256: 2000.0, 448: 3500.0}
WORDS = {64: 600, 256: 200, 448: 160}
SKIP = 32
# Equalizer input scale, 64 per level unit at WE bits
LEVEL_UNIT = 64.0
FE_CTRL_RESET_MU = dict(dc_mu=8, iq_mu=8, agc_mu=6)


# -----------------------------------------------------------------------------
# Front-end settings
# -----------------------------------------------------------------------------
def settings(build, mode, gain=None, target=None):
    """Held gain preset or the gain loop at its target, other loops as in the chain tests."""
    if mode == "preset":
        cfg = model.FeConfig.held(build)
        if gain is not None:
            cfg.agc_init = [gain] * model.NLANE
        return cfg
    cfg = model.FeConfig.adaptive(build, target)
    for name, value in FE_CTRL_RESET_MU.items():
        setattr(cfg, name, value)
    return cfg


# -----------------------------------------------------------------------------
# Measurement
# -----------------------------------------------------------------------------
def measure(n, cfg, backoff, words, seeds):
    """Forward FFT clips per block and peak per stage, over every seed."""
    b = model.Build(n=n)
    full = 1 << (b.wd - 1)
    peaks = None
    clips = 0
    blocks = 0
    power = []
    eq_power = []
    for seed in range(1, seeds + 1):
        res = channel.generate(n=n, words=words, disp=DISPERSION[n], seed=seed, snr=25.0, theta=35.0,
                               phi=25.0, phase=0.3, backoff=backoff)
        adc = res["codes"].reshape(model.NLANE, words, b.p).transpose(1, 0, 2)
        fe_re, fe_im, fe_clips = model.FrontEnd(b, cfg).run(adc)
        if fe_clips[SKIP:].any():
            raise SystemExit(f"N = {n}: the front end itself clips, so the FFT input is not the signal")
        re = fe_re[SKIP - 1:]
        im = fe_im[SKIP - 1:]
        power.append(np.mean(re[1:].astype(float) ** 2))

        # Blocks from the second word on, so that every block holds two measured words
        block_re, block_im = model.osc_blocks(b, re, im)
        fft = model.Fft(b)
        fft.peaks = []
        _, _, count = fft(block_re[1:], block_im[1:])
        stage = np.array(fft.peaks)
        peaks = stage if peaks is None else np.maximum(peaks, stage)
        clips += int(count.sum())
        blocks += count.size

        # Equalizer input through a pure-delay bank, in squared level units
        coef = model.delay_bank(b)
        cdc = model.cdc_run(b, re, im, np.broadcast_to(coef, (len(re),) + coef.shape), exact=True)
        out = cdc["out_re"][1:] + 1j * cdc["out_im"][1:]
        eq_power.append(np.mean(np.abs(out) ** 2) / LEVEL_UNIT**2)

    margin = 20 * np.log10(full / peaks)
    return dict(rms=float(np.sqrt(np.mean(power)) / full), clips=clips, blocks=blocks, margin=margin,
                eq=float(np.mean(eq_power)))


def row(n, label, r):
    stages = "  ".join(f"{m:+6.2f}" for m in r["margin"])
    print(f"{n:5d}  {label:<22s}  {r['rms']:6.3f}  {r['eq']:6.2f}  {r['blocks']:6d}  {r['clips'] / r['blocks']:9.4f}"
          f"  {r['margin'][-1]:+7.2f}    {stages}")


def main():
    parser = argparse.ArgumentParser(description="forward FFT headroom at the front-end reset levels")
    parser.add_argument("--backoff", type=float, default=12.0, help="ADC RMS below full scale, dB")
    parser.add_argument("--gain", type=lambda s: int(s, 0), help="held gain preset instead of the reset value")
    parser.add_argument("--target", type=lambda s: int(s, 0), help="gain target instead of the reset value")
    parser.add_argument("--n", type=int, nargs="+", default=list(BUILDS), choices=BUILDS)
    parser.add_argument("--seeds", type=int, default=4, help="channel records per build")
    args = parser.parse_args()

    print(f"ADC back-off {args.backoff} dB, Es/N0 25 dB, {args.seeds} records, the first {SKIP} words skipped")
    print("    N  front end                 FE RMS  EQ pwr  blocks  clips/blk  output dB  stage margins, dB")
    reset = args.gain is None and args.target is None
    failed = []
    for n in args.n:
        b = model.Build(n=n)
        gain = args.gain if args.gain is not None else model.agc_init_reset(b)
        target = args.target if args.target is not None else model.agc_target_reset(b)
        for mode, label in (("preset", f"gain preset 0x{gain:04X}"), ("agc", f"gain target 0x{target:04X}")):
            r = measure(n, settings(b, mode, gain, target), args.backoff, WORDS[n], args.seeds)
            row(n, label, r)
            if r["clips"]:
                failed.append(f"N = {n}, {label}")

    # Only the reset values are held to the requirement
    if failed and reset:
        print("forward FFT clipped at the reset level: " + "; ".join(failed))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
