#!/usr/bin/env python3
# =============================================================================
# gen.py : equalizer adaptation stimulus and clock-exact expected values
# =============================================================================
"""Write the schedule, the expected taps and the checks of one scenario.

Usage: gen.py SCENARIO [--taps T] [--seed S] BUILD_DIR

The expected values of every clock come from the clock-exact adaptation
model. The convergence bounds come from the floating-point loop model run on
the same input samples at the same register settings.
"""

import argparse
import json
import sys
import warnings
from dataclasses import replace
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import ib_eq_adapt_model as em  # noqa: E402
import ib_loop_model as lm  # noqa: E402

N = 64
P = N // 2
S = 7 * P // 8
NPOL = 2
W_INTERP = em.W_INTERP
TAPS_MAX = 21
IN_UNIT = 1 << em.LOG2_IN_UNIT
SYM_UNIT = 1 << em.LOG2_SYM_UNIT
CHAIN_MARGIN_DB = 0.6
SNR_DB = 20.0

warnings.simplefilter("ignore")


# -----------------------------------------------------------------------------
# Packing
# -----------------------------------------------------------------------------
def pack(values, width):
    mask = (1 << width) - 1
    word = 0
    for i, v in enumerate(values):
        word |= (int(v) & mask) << (i * width)
    return word


def hexline(word, bits):
    return format(word, "0{}x".format((bits + 3) // 4))


def data_word(data):
    """(NPOL, S, 2) complex to ce_t [NPOL][S][2], re in the low half."""
    fields = []
    for p in range(NPOL):
        for s in range(S):
            for h in range(2):
                v = data[p, s, h]
                fields += [int(np.real(v)), int(np.imag(v))]
    return pack(fields, W_INTERP)


def taps_word(taps):
    """(4, T, 2) integers to eq_taps_t, zero beyond T."""
    fields = []
    for f in range(4):
        for t in range(TAPS_MAX):
            if t < taps.shape[1]:
                fields += [int(taps[f, t, 0]), int(taps[f, t, 1])]
            else:
                fields += [0, 0]
    return pack(fields, em.W_TAP)


def out_word(yr, yi):
    fields = []
    for p in range(NPOL):
        for s in range(S):
            fields += [int(yr[p, s]), int(yi[p, s])]
    return pack(fields, em.W_SYM)


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def eq_input(words, seed, theta=0.0, phi=0.0, dgd=0.0, snr=SNR_DB, noise_only=False):
    """Half-symbol samples at 64 per level, (words, NPOL, S, 2) complex."""
    if noise_only:
        # Gaussian noise in the signal band, so the band edges leave the taps free to wander
        rng = np.random.default_rng(seed)
        count = 2 * ((words * S + 64) // 2)
        symbols = rng.normal(size=(NPOL, count)) + 1j * rng.normal(size=(NPOL, count))
        fine = lm.channel.shape_fine(symbols, 0.1, 0.0)
        times = np.arange(words * S * 2) / 2.0
        u = lm.channel.sample_periodic(fine, times)
        u = u * np.sqrt(lm.ES_16QAM / np.mean(np.abs(u) ** 2))
    else:
        chan = lm.make_channel(n=N, words=int(words * 8 / 7) + 12, seed=seed, snr=snr, theta=theta, phi=phi,
                               dgd_sym=dgd, phase=0.3)
        x = lm.adc_stream(chan["adc"])
        x = x * np.sqrt(lm.ES_16QAM / np.mean(np.abs(x) ** 2))
        inst = (np.arange(words * S) + 8) * lm.SPS - 0.3
        pos = np.stack([inst, inst + lm.SPS / 2], axis=-1).reshape(-1)
        u = lm.sinc_interpolate(x, pos)
    u = u * IN_UNIT
    lim = 1 << (W_INTERP - 1)
    u = np.clip(np.round(u.real), -lim, lim - 1) + 1j * np.clip(np.round(u.imag), -lim, lim - 1)
    return u.reshape(NPOL, words, S, 2).transpose(1, 0, 2, 3)


def float_reference(data, cfg, taps=None):
    """Float equalizer and phase search on the same samples, SNR per window."""
    lc = lm.LoopConfig(n=N, eq_taps=ARGS.taps, mode=cfg.mode, mu_cma=cfg.mu_cma, mu_rde=cfg.mu_rde,
                       leak=cfg.leak, switch_words=cfg.switch_words, switch_err=cfg.switch_err / 256.0,
                       cma_r2=cfg.cma_r2 / 256.0, rde_r2=tuple(v / 256.0 for v in cfg.rde_r2),
                       sing_k=cfg.sing_k, sing_thr=cfg.sing_thr / 32768.0)
    u = (data / IN_UNIT).transpose(1, 0, 2, 3).reshape(NPOL, -1)
    w = None if taps is None else (taps[..., 0] + 1j * taps[..., 1]) / em.TAP_ONE
    y, trace = lm.equalizer(u, lc, taps=w)
    z = np.stack([lm.blind_phase(lm.normalize_gain(y[p])) for p in range(NPOL)])
    return z, trace


# -----------------------------------------------------------------------------
# Schedule
# -----------------------------------------------------------------------------
class Schedule:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed + 100)
        self.clocks = []
        self.cfgs = []
        self.windows = []
        self.checks = []
        self.log = {}
        self.epoch = 0
        self.pending = 0
        self.cfg = 0
        self.win = 0
        self.run = 1

    def add_cfg(self, cfg):
        self.cfgs.append(cfg)
        return len(self.cfgs) - 1

    def add_window(self, taps):
        self.windows.append(np.asarray(taps, dtype=np.int64))
        return len(self.windows) - 1

    def clock(self, **kw):
        c = dict(rst_n=1, valid=0, data=None, side_epoch=self.epoch, side_bank=0, epoch=self.pending,
                 cfg=self.cfg, win=self.win, restart=0, run=self.run, lock_loss=0)
        c.update(kw)
        self.clocks.append(c)
        return len(self.clocks) - 1

    def reset(self, count, cfg=None, win=None):
        if cfg is not None:
            self.cfg = cfg
        if win is not None:
            self.win = win
        for _ in range(count):
            self.clock(rst_n=0)

    def words(self, data, duty=1.0, first_extra=None):
        """Valid words with a random gap pattern; returns the clock of each word."""
        at = []
        for k in range(len(data)):
            while duty < 1.0 and self.rng.random() > duty:
                self.clock()
            extra = first_extra if (k == 0 and first_extra) else {}
            at.append(self.clock(valid=1, data=data[k], **extra))
        return at

    def commit(self, cfg=None, win=None):
        """Next word carries a new epoch with these settings."""
        if cfg is not None:
            self.cfg = cfg
        if win is not None:
            self.win = win
        self.pending ^= 1
        self.epoch = self.pending

    def idle(self, count):
        for _ in range(count):
            self.clock()


def run_model(sc):
    model = em.EqAdapt(N, ARGS.taps)
    snaps = []
    for c in sc.clocks:
        cfg = sc.cfgs[c["cfg"]]
        window = sc.windows[c["win"]]
        inp = em.EqInputs(rst_n=c["rst_n"], valid=c["valid"], data=c["data"], side_epoch=c["side_epoch"],
                          side_bank=c["side_bank"], cfg=cfg, epoch=c["epoch"],
                          window=window[..., 0] + 1j * window[..., 1], restart=c["restart"], run=c["run"],
                          lock_loss=c["lock_loss"])
        snaps.append(model.step(inp))
    return snaps


def design_snr(snaps, first, last):
    """SNR of the model output in a clock range, as the testbench measures it."""
    ys = [s["out"] for s in snaps[first:last + 1] if s["out"] is not None]
    yr = np.concatenate([o[0] for o in ys], axis=1)
    yi = np.concatenate([o[1] for o in ys], axis=1)
    out = []
    for p in range(NPOL):
        z = (yr[p] + 1j * yi[p]) / SYM_UNIT
        theta = np.angle(-np.sum(z ** 4)) / 4
        z = lm.normalize_gain(z * np.exp(-1j * theta))
        out.append(lm.dd_snr(z))
    return out


def float_snr(z, first_word, last_word):
    seg = z[:, first_word * S:(last_word + 1) * S]
    return [lm.dd_snr(seg[p]) for p in range(NPOL)]


def tap_energy(taps):
    t = taps.astype(float) / em.TAP_ONE
    return float(np.sum(t ** 2))


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
def base_cfg(**kw):
    cfg = em.EqConfig(mu_cma=9, mu_rde=11, sing_k=6, switch_words=256, switch_err=0)
    return replace(cfg, **kw)


def spike_window():
    w = np.zeros((4, ARGS.taps, 2), dtype=np.int64)
    c = (ARGS.taps - 1) // 2
    w[0, c, 0] = em.TAP_ONE
    w[3, c, 0] = em.TAP_ONE
    return w


def converge_segment(sc, data, cfg_index, duty, tail_words, label, window=None):
    """Reset, run the words, and add an SNR check on the last tail_words."""
    sc.reset(3, cfg=cfg_index, win=sc.add_window(spike_window() if window is None else window))
    at = sc.words(data, duty)
    # Let the last words leave before the next segment's reset flushes them
    sc.idle(em.LATENCY)
    first = at[-tail_words] + em.LATENCY
    last = at[-1] + em.LATENCY
    z, trace = float_reference(data, sc.cfgs[cfg_index], window)
    ref = float_snr(z, len(data) - tail_words - 1, len(data) - 2)
    bound = min(ref) - CHAIN_MARGIN_DB
    sc.checks.append(f"snr {label} {first} {last} {bound:.2f}")
    sc.log[f"{label}.float_snr_db"] = [round(float(v), 2) for v in ref]
    sc.log[f"{label}.float_singular"] = len(trace["singular"])
    sc.log[f"{label}.bound_db"] = round(float(bound), 2)
    return at, first, last


def scenario_exact(sc):
    """Every rule at once: gaps, epochs with loads, restart, lock loss, holds."""
    words = 1100
    data = eq_input(words, ARGS.seed, theta=30, phi=20)
    c0 = sc.add_cfg(base_cfg(sing_k=4, switch_words=150))
    c1 = sc.add_cfg(base_cfg(sing_k=4, switch_words=150, leak=9, load_taps=1, mu_cma=10))
    c2 = sc.add_cfg(base_cfg(sing_k=5, mode=2, mu_rde=10))
    c3 = sc.add_cfg(base_cfg(freeze=1, sing_k=5))
    c4 = sc.add_cfg(base_cfg(mode=3, switch_words=0, leak=14, load_taps=1))
    rng = np.random.default_rng(ARGS.seed)
    loaded = spike_window()
    loaded[:, :, :] += rng.integers(-300, 300, size=loaded.shape)
    w1 = sc.add_window(loaded)
    sc.reset(4, cfg=c0, win=sc.add_window(spike_window()))
    sc.words(data[:250], duty=0.85)
    sc.commit(cfg=c1, win=w1)
    sc.words(data[250:400], duty=0.9)
    sc.clock(restart=1)
    sc.words(data[400:500], duty=0.9)
    sc.clock(lock_loss=1)
    sc.words(data[500:600], duty=0.9)
    sc.commit(cfg=c2)
    sc.words(data[600:700], duty=1.0)
    sc.run = 0
    hold = sc.words(data[700:760], duty=0.9)
    sc.checks.append(f"hold run_held {hold[0] + 1} {hold[-1]}")
    sc.run = 1
    sc.words(data[760:800], duty=0.9)
    sc.commit(cfg=c3)
    frozen = sc.words(data[800:900], duty=0.9)
    sc.checks.append(f"hold frozen {frozen[0] + 1} {frozen[-1]}")
    sc.commit(cfg=c4, win=w1)
    # restart in the clock of the new epoch: the window of the new settings
    sc.words(data[900:1000], duty=0.95, first_extra=dict(restart=1))
    sc.words(data[1000:1020], duty=1.0)
    sc.clock(restart=1, lock_loss=1)
    sc.words(data[1020:], duty=0.8)
    sc.idle(16)


def scenario_rotation(sc):
    """Convergence from a grid of rotations, 45 degrees with 45 between."""
    words = 1500
    cfg = sc.add_cfg(base_cfg())
    grid = [(0, 0), (30, 0), (45, 45), (60, -30), (90, 0)]
    for i, (theta, phi) in enumerate(grid):
        data = eq_input(words, ARGS.seed + 10 * i, theta=theta, phi=phi)
        converge_segment(sc, data, cfg, 1.0, 300, f"rot{theta}_{phi}")
    sc.idle(16)


def scenario_singular(sc):
    """Identical rows loaded in reset, found and rewritten, then convergence."""
    words = 1500
    cfg = sc.add_cfg(base_cfg(load_taps=1, sing_k=4))
    same = np.zeros((4, ARGS.taps, 2), dtype=np.int64)
    c = (ARGS.taps - 1) // 2
    for f, angle in ((0, 0.0), (1, 45.0), (2, 0.0), (3, 45.0)):
        same[f, c, 0] = int(round(11585 * np.cos(np.deg2rad(angle))))
        same[f, c, 1] = int(round(11585 * np.sin(np.deg2rad(angle))))
    data = eq_input(words, ARGS.seed, theta=45, phi=45)
    at, first, last = converge_segment(sc, data, cfg, 0.95, 300, "singular", window=same)
    # the first check is on word 15
    sc.checks.append(f"sing singular_found {at[0]} {at[40]} 1")
    sc.checks.append(f"rows rows_apart {last} 0.1")
    sc.idle(16)


def scenario_dgd(sc):
    """Differential group delay of 1.5 symbols, inside the span of 7 symbols."""
    words = 1800
    cfg = sc.add_cfg(base_cfg())
    data = eq_input(words, ARGS.seed, theta=30, phi=10, dgd=1.5)
    converge_segment(sc, data, cfg, 1.0, 300, "dgd")
    sc.idle(16)


def scenario_switch(sc):
    """Switch by the CMA word count, then by the error power, each with cma_met."""
    words = 700
    data = eq_input(words, ARGS.seed, theta=20, phi=0)
    by_count = sc.add_cfg(base_cfg(switch_words=200, switch_err=0))
    by_error = sc.add_cfg(base_cfg(switch_words=0xFFFF, switch_err=0x0118))
    sc.reset(3, cfg=by_count, win=sc.add_window(spike_window()))
    at = sc.words(data[:350], duty=0.9)
    sc.checks.append(f"mode by_count_cma {at[5]} 1")
    sc.checks.append(f"mode by_count_rde {at[-1]} 2")
    sc.checks.append(f"met by_count_met {at[0]} {at[-1]} 1")
    sc.commit(cfg=by_error)
    sc.words(data[350:351])
    sc.clock(restart=1)
    at = sc.words(data[351:], duty=0.9)
    sc.checks.append(f"mode by_error_cma {at[5]} 1")
    sc.checks.append(f"mode by_error_rde {at[-1]} 2")
    sc.checks.append(f"met by_error_met {at[0]} {at[-1]} 1")
    sc.idle(16)


def scenario_leak(sc):
    """Band-limited noise alone, CMA running: leakage bounds the tap energy.

    Without leakage the model's tap energy wanders between 1.6 and 2.0 on
    this input. With LEAK = 6 it settles near 0.5, so the second bound of
    1.0 fails if the leakage is missing or too weak.
    """
    words = 1500
    data = eq_input(words, ARGS.seed, noise_only=True)
    cfg = sc.add_cfg(base_cfg(mode=1, leak=6, mu_cma=8))
    sc.reset(3, cfg=cfg, win=sc.add_window(spike_window()))
    at = sc.words(data, duty=0.95)
    sc.idle(16)
    sc.checks.append(f"energy energy_all {at[0]} {at[-1] + 12} 2.001")
    sc.checks.append(f"energy energy_settled {at[500]} {at[-1] + 12} 1.0")


def scenario_freeze(sc):
    """FREEZE and a held run keep every tap; a restart while frozen reloads."""
    words = 900
    data = eq_input(words, ARGS.seed, theta=40, phi=30)
    run = sc.add_cfg(base_cfg())
    frozen = sc.add_cfg(base_cfg(freeze=1))
    sc.reset(3, cfg=run, win=sc.add_window(spike_window()))
    sc.words(data[:300], duty=0.9)
    sc.commit(cfg=frozen)
    # the new epoch discards the words in flight, and the next epoch's first
    # update shows UPDATE_AT clocks after it
    at = sc.words(data[300:500], duty=0.9)
    sc.checks.append(f"hold frozen {at[0]} {at[-1] + em.UPDATE_AT}")
    sc.commit(cfg=run)
    sc.words(data[500:600], duty=0.9)
    sc.run = 0
    at = sc.words(data[600:800], duty=0.9)
    sc.checks.append(f"hold run_held {at[0]} {at[-1]}")
    sc.run = 1
    sc.words(data[800:], duty=0.9)
    sc.idle(16)


def random_window(rng):
    """Centre taps of a random start with small taps around them."""
    w = np.zeros((4, ARGS.taps, 2), dtype=np.int64)
    c = (ARGS.taps - 1) // 2
    start = em.STARTS[int(rng.integers(len(em.STARTS)))]
    for f in range(4):
        w[f, c, 0] = int(np.real(start[f]))
        w[f, c, 1] = int(np.imag(start[f]))
    w += rng.integers(-200, 200, size=w.shape)
    return w


def scenario_epochs(sc):
    """New epochs every 0 to 40 clocks while words flow with gaps.

    The first part keeps a start estimate pending across epochs without a
    load, the second runs the taps with loads on about one epoch in sixteen, so
    the estimate, the separation averages and the counters see the word due
    for its update in the clock of almost every epoch.
    """
    words = 2400
    data = eq_input(words, ARGS.seed, theta=35, phi=25)
    rng = np.random.default_rng(ARGS.seed + 50)
    first = sc.add_cfg(base_cfg(est=1, sing_k=5, switch_words=400))
    sc.reset(4, cfg=first, win=sc.add_window(spike_window()))

    # The testbench holds 16 settings and 16 windows, so epochs draw from pools
    def settings(load):
        return sc.add_cfg(base_cfg(est=1, load_taps=load, mu_cma=int(rng.integers(8, 11)),
                                   mu_rde=int(rng.integers(10, 13)), sing_k=int(rng.integers(3, 7)),
                                   switch_words=int(rng.integers(150, 500)), freeze=int(rng.random() < 0.15)))

    free = [settings(0) for _ in range(10)]
    loads = [settings(1) for _ in range(5)]
    windows = [sc.add_window(random_window(rng)) for _ in range(10)]

    k = 0
    restarted = False
    while k < words:
        span = int(rng.integers(0, 41))
        for _ in range(span):
            if k >= words:
                break
            if rng.random() < 0.85:
                sc.clock(valid=1, data=data[k])
                k += 1
            else:
                sc.clock()
        if not restarted and k >= 1200:
            # a restart starts the estimate anew under the active settings
            sc.commit(cfg=free[0])
            sc.clock(valid=1, data=data[k], restart=1)
            k += 1
            restarted = True
            continue
        if k >= 600 and rng.random() < 0.06:
            sc.commit(cfg=loads[int(rng.integers(len(loads)))], win=windows[int(rng.integers(len(windows)))])
        else:
            sc.commit(cfg=free[int(rng.integers(len(free)))])
    sc.idle(16)
    sc.checks.append(f"sep sep_level 0 {len(sc.clocks) - 2}")


SCENARIOS = dict(exact=scenario_exact, rotation=scenario_rotation, singular=scenario_singular,
                 dgd=scenario_dgd, switch=scenario_switch, leak=scenario_leak, freeze=scenario_freeze,
                 epochs=scenario_epochs)


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def write(sc, snaps, out):
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(7)
    data_bits = NPOL * S * 2 * 2 * W_INTERP
    taps_bits = 4 * TAPS_MAX * 2 * em.W_TAP
    out_bits = NPOL * S * 2 * em.W_SYM
    with open(out / "sizes.txt", "w") as f:
        f.write(f"{len(sc.clocks)} {len(sc.cfgs)} {len(sc.windows)} {len(sc.checks)}\n")
    with open(out / "ctrl.txt", "w") as f:
        for c in sc.clocks:
            f.write("{} {} {} {} {} {} {} {} {} {}\n".format(
                c["rst_n"], c["valid"], c["side_epoch"], c["side_bank"], c["epoch"], c["cfg"], c["win"],
                c["restart"], c["run"], c["lock_loss"]))
    with open(out / "cfg.txt", "w") as f:
        for g in sc.cfgs:
            f.write("{} {} {} {} {} {} {} {} {} {} {} {} {} {} {} {}\n".format(
                g.freeze, g.load_taps, g.mode, g.mu_cma, g.mu_rde, g.leak, g.sing_k, g.switch_words,
                g.switch_err, g.cma_r2, g.rde_r2[0], g.rde_r2[1], g.rde_r2[2], g.sing_thr,
                getattr(g, "est", 0), getattr(g, "sep_thr", 0)))
    with open(out / "win.hex", "w") as f:
        for w in sc.windows:
            f.write(hexline(taps_word(w), taps_bits) + "\n")
    with open(out / "data.hex", "w") as f:
        for c in sc.clocks:
            if c["data"] is not None:
                f.write(hexline(data_word(c["data"]), data_bits) + "\n")
            else:
                half = 1 << (W_INTERP - 1)
                junk = rng.integers(-half, half, size=(NPOL, S, 2)) + 1j * rng.integers(-half, half, size=(NPOL, S, 2))
                f.write(hexline(data_word(junk), data_bits) + "\n")
    with open(out / "exp_taps.hex", "w") as f:
        for s in snaps:
            f.write(hexline(taps_word(s["taps"]), taps_bits) + "\n")
    with open(out / "exp_data.hex", "w") as f, open(out / "exp_sts.txt", "w") as g:
        for s in snaps:
            o = s["out"]
            if o is None:
                f.write(hexline(0, out_bits) + "\n")
                valid, epoch, bank, sat = 0, 0, 0, 0
            else:
                f.write(hexline(out_word(o[0], o[1]), out_bits) + "\n")
                valid, sat, epoch, bank = 1, o[2], o[3], o[4]
            g.write(f"{valid} {epoch} {bank} {sat} {s['mode']} {s['singular']} {s['cma_met']} "
                    f"{s['err_pow'][0]} {s['err_pow'][1]} {s['sig_pow'][0]} {s['sig_pow'][1]} {s['sep']}\n")
    with open(out / "checks.txt", "w") as f:
        for line in sc.checks:
            f.write(line + "\n")


def main():
    global ARGS, N, P, S
    parser = argparse.ArgumentParser(description="equalizer adaptation test files")
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("--taps", type=int, default=15)
    parser.add_argument("--n", type=int, default=64)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("out")
    ARGS = parser.parse_args()
    N = ARGS.n
    P = N // 2
    S = 7 * P // 8
    out = Path(ARGS.out)
    sc = Schedule(ARGS.seed)
    SCENARIOS[ARGS.scenario](sc)
    snaps = run_model(sc)

    # Model figures for the log, and checks the model itself must pass
    for line in sc.checks:
        kind, _, *v = line.split()
        if kind == "snr":
            got = design_snr(snaps, int(v[0]), int(v[1]))
            sc.log[f"model_snr_{v[0]}"] = [round(float(x), 2) for x in got]
        elif kind == "energy":
            peak = max(tap_energy(s["taps"]) for s in snaps[int(v[0]):int(v[1]) + 1])
            sc.log["model_peak_energy"] = round(peak, 3)
        elif kind == "sing":
            sc.log["model_singular_pulses"] = int(sum(s["singular"] for s in snaps[int(v[0]):int(v[1]) + 1]))
    sc.log["clocks"] = len(sc.clocks)
    sc.log["model_singular_total"] = int(sum(s["singular"] for s in snaps))
    sc.log["model_cma_met"] = [i for i, s in enumerate(snaps) if s["cma_met"]]

    # A check the model fails cannot tell anything about the design
    for line in sc.checks:
        kind, _, *v = line.split()
        if kind == "met" and not any(s["cma_met"] for s in snaps[int(v[0]):int(v[1]) + 1]):
            raise SystemExit(f"the model gives no cma_met pulse for: {line}")
        if kind == "mode" and snaps[int(v[0])]["mode"] != int(v[1]):
            raise SystemExit(f"the model fails: {line}")
        if kind == "sing" and sum(s["singular"] for s in snaps[int(v[0]):int(v[1]) + 1]) < int(v[2]):
            raise SystemExit(f"the model fails: {line}")
    write(sc, snaps, out)
    (out / "summary.json").write_text(json.dumps(sc.log, indent=2))
    for key, value in sc.log.items():
        print(f"{key}: {value}")


if __name__ == "__main__":
    main()
