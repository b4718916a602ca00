#!/usr/bin/env python3
# =============================================================================
# gen_loop.py : channel and expectations of the timing loop tests
# =============================================================================
"""Usage: gen_loop.py N BUILD_DIR

Writes into BUILD_DIR/seedK (K = 1 fast, 2 slow, 3 control) the clock
schedule (sched.hex), the settings (cfg.hex), the transmitted symbols
(tx.hex) and the checks (checks.txt) of one scenario. The channel is
dual-polarization 16-QAM with a raised-cosine pulse, sampled with a known
clock offset and sinusoidal jitter. Every expected figure comes from the
channel and the specification, none from the design.
"""

import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import gen as g  # noqa: E402

WD = g.WD
WE = g.WE
PERIOD_NOMINAL = 0x12492492
ROLL_OFF = 0.1
PULSE_SPAN = 48          # symbols either side
RMS = 110.0              # per real part, as the interpolator test
SPEC_SHIFT = 3           # spectrum scale to fit WD bits at N = 64
JITTER_AMPLITUDE = 0.25  # symbol peak
JITTER_WORDS = 1024      # jitter period in words
SPEC_LEAD = 13           # clocks from a block's spectrum to its word at N = 64
LOOP_DELAY = 9
KP_DEFAULT = 4
KI_DEFAULT = 10

# SNR floor of the tracking checks. A timing error of delta symbols costs
# (2 pi f_rms delta)^2 of the signal, with f_rms = 0.289 of the symbol rate
# for this pulse, so 20 dB allows an RMS error of 0.055 symbol with every
# other impairment counted against it.
SNR_MIN_DB = 20.0
SETTLE_WORDS = 1024      # words from the start by which the loop must settle
MEAN_PPM_TOL = 10.0      # mean period over 2048 words against the channel

# Period spread with both polarizations locked against the spread without.
# The tracking shifts halve kp and ki, and a linear model of the loop with
# white detector noise gives a ratio of 0.49. The bound leaves room for the
# spread of the estimate over about twenty loop time constants.
SPREAD_RATIO = 0.75


# -----------------------------------------------------------------------------
# Channel
# -----------------------------------------------------------------------------
def raised_cosine(t):
    t = np.asarray(t, dtype=float)
    out = np.sinc(t) * np.cos(np.pi * ROLL_OFF * t)
    den = 1.0 - (2.0 * ROLL_OFF * t) ** 2
    edge = np.abs(den) < 1e-9
    out = np.where(edge, np.pi / 4 * np.sinc(1.0 / (2 * ROLL_OFF)), out / np.where(edge, 1.0, den))
    return out


def qam16(rng, count):
    levels = np.array([-3, -1, 1, 3])
    return levels[rng.integers(0, 4, (2, count))] + 1j * levels[rng.integers(0, 4, (2, count))]


class Channel:
    """Samples k = 0, 1, ... of both polarizations at symbol times t(k)."""

    def __init__(self, rng, nsamp, ppm, offset, p, jitter=JITTER_AMPLITUDE):
        self.sps = 8.0 / 7.0 * (1.0 + ppm * 1e-6)
        k = np.arange(nsamp)
        self.t = k / self.sps + offset + jitter * np.sin(2 * np.pi * k / (p * JITTER_WORDS))
        self.first = -PULSE_SPAN - 2
        count = int(np.ceil(self.t[-1])) + PULSE_SPAN + 2 - self.first
        self.symbols = qam16(rng, count)
        x = np.zeros((2, nsamp), dtype=complex)
        base = np.floor(self.t).astype(int)
        for d in range(-PULSE_SPAN, PULSE_SPAN + 1):
            j = base + d
            pulse = raised_cosine(self.t - j)
            x += self.symbols[:, j - self.first] * pulse
        scale = RMS / np.sqrt(np.mean(x.real ** 2))
        self.scale = scale
        self.x = x * scale

    def words(self, p):
        q = np.clip(np.round(self.x), -(1 << (WE - 1)), (1 << (WE - 1)) - 1)
        nw = q.shape[1] // p
        out = np.zeros((nw, 2, 2, p), dtype=np.int64)
        for m in range(nw):
            seg = q[:, m * p:(m + 1) * p]
            out[m, :, 0, :] = seg.real
            out[m, :, 1, :] = seg.imag
        return out


def spectra(words, n):
    """Spectrum of block m from words m - 1 and m, rounded to WD bits."""
    nw = words.shape[0]
    p = n // 2
    out = np.zeros((nw, 2, 2, n), dtype=np.int64)
    lim = (1 << (WD - 1)) - 1
    prev = np.zeros((2, 2, p), dtype=np.int64)
    for m in range(nw):
        block = np.concatenate([prev, words[m]], axis=2)
        z = np.fft.fft(block[:, 0, :] + 1j * block[:, 1, :], axis=1) / (1 << SPEC_SHIFT)
        out[m, :, 0, :] = np.clip(np.round(z.real), -lim - 1, lim)
        out[m, :, 1, :] = np.clip(np.round(z.imag), -lim - 1, lim)
        prev = words[m]
    return out


# -----------------------------------------------------------------------------
# Schedule
# -----------------------------------------------------------------------------
def tone_bins(n):
    """Bins k whose pair k + N/8 is also inside the occupied band."""
    edge = 0.5 * (1.0 + ROLL_OFF) * 7.0 / 8.0
    return int(np.ceil((7.0 / 8.0 - edge) * n)), int(np.floor(edge * n))


def base_cfg(n, **kw):
    lo, hi = tone_bins(n)
    cfg = dict(freeze=0, preset=1, kp=KP_DEFAULT, ki=KI_DEFAULT, bin_lo=lo, bin_hi=hi,
               period=PERIOD_NOMINAL, phase=0)
    cfg.update(kw)
    return cfg


class Schedule:
    """Clocks with reset, word, spectrum, settings and acquisition control."""

    def __init__(self, n, words, specs, cfg):
        self.n = n
        self.words = words
        self.specs = specs
        self.cfgs = [cfg]
        self.cycles = []
        self.epoch = 0
        self.side_epoch = 0
        self.word_clock = []

    def reset(self, clocks):
        for _ in range(clocks):
            self.cycles.append(dict(rst_n=0, valid=0, word=-1, spec=-1, run=0, restart=0, lock=0,
                                    cfg=len(self.cfgs) - 1, epoch=self.epoch, side_epoch=self.epoch))
        self.side_epoch = self.epoch

    def commit(self, cfg):
        self.cfgs.append(cfg)
        self.epoch ^= 1

    def traffic(self, valid_pattern, controls):
        """valid_pattern: list of 0/1 per clock. controls: {clock offset: dict(run=, restart=, lock=, cfg=)}.

        Words are numbered in order and each word's spectrum leads it by
        SPEC_LEAD clocks, so the spectrum clocks are the word clocks shifted.
        """
        start = len(self.cycles)
        run = 1
        total = len(valid_pattern) + SPEC_LEAD
        index = len(self.word_clock)
        for i in range(total):
            self.cycles.append(dict(rst_n=1, valid=0, word=-1, spec=-1, run=run, restart=0, lock=0,
                                    cfg=len(self.cfgs) - 1, epoch=self.epoch, side_epoch=self.side_epoch))
        word = index
        for i, v in enumerate(valid_pattern):
            if v:
                t = start + SPEC_LEAD + i
                self.cycles[t - SPEC_LEAD]["spec"] = word
                self.cycles[t]["word"] = word
                self.cycles[t]["valid"] = 1
                self.word_clock.append(t)
                word += 1
        for off, ctl in sorted(controls.items()):
            t = start + SPEC_LEAD + off
            for c in self.cycles[t:]:
                if "run" in ctl:
                    c["run"] = ctl["run"]
                if "lock" in ctl:
                    c["lock"] = ctl["lock"]
            if ctl.get("restart"):
                self.cycles[t]["restart"] = 1
            if "cfg" in ctl:
                self.commit(ctl["cfg"])
                for c in self.cycles[t:]:
                    c["cfg"] = len(self.cfgs) - 1
                    c["epoch"] = self.epoch
                # The settings settle for 3 clocks before a word of the new epoch
                for c in self.cycles[t + 4:]:
                    c["side_epoch"] = self.epoch
        return start


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def write(out_dir, sch, channel, checks, summary):
    n = sch.n
    p = n // 2
    data_bits = 2 * p * 2 * WE
    spec_bits = 2 * n * 2 * WD
    zero_data = np.zeros((2, 2, p), dtype=np.int64)
    zero_spec = np.zeros((2, 2, n), dtype=np.int64)
    with open(out_dir / "sched.hex", "w") as f:
        for c in sch.cycles:
            data = sch.words[c["word"]] if c["word"] >= 0 else zero_data
            spec = sch.specs[c["spec"]] if c["spec"] >= 0 else zero_spec
            ctrl = (c["rst_n"] | c["valid"] << 1 | c["side_epoch"] << 2 | c["epoch"] << 4
                    | int(c["spec"] >= 0) << 5 | c["run"] << 6 | c["restart"] << 7 | c["cfg"] << 8
                    | c["lock"] << 15)
            word = ctrl | g.complex_word(data, WE) << 16 | g.complex_word(spec, WD) << (16 + data_bits)
            f.write(g.hexline(word, 16 + data_bits + spec_bits) + "\n")
    with open(out_dir / "cfg.hex", "w") as f:
        for cfg in sch.cfgs:
            word, bits = g.cfg_word(cfg)
            f.write(g.hexline(word, bits) + "\n")
    with open(out_dir / "tx.txt", "w") as f:
        f.write("%d %d\n" % (channel.symbols.shape[1], channel.first))
        for j in range(channel.symbols.shape[1]):
            s = channel.symbols[:, j]
            f.write("%d %d %d %d\n" % (s[0].real, s[0].imag, s[1].real, s[1].imag))
    with open(out_dir / "checks.txt", "w") as f:
        for line in checks:
            f.write(" ".join(str(v) for v in line) + "\n")
    with open(out_dir / "counts.txt", "w") as f:
        f.write("%d %d %d\n" % (len(sch.cycles), len(sch.cfgs), len(sch.word_clock)))
    (out_dir / "summary.json").write_text(json.dumps(summary, indent=1))
    print(json.dumps(summary))


def q428(value):
    return value * (1 << 28)


def clamp_period(n, period):
    b = g.tm.build(n)
    return min(max(period, b["PERIOD_MIN"]), b["PERIOD_MAX"])


def duty_pattern(nwords, ppm):
    """Full duty while the sampling clock is fast. A slow sampling clock raises
    the symbol rate, so one gap in 256 words keeps the mean within S."""
    if ppm >= 0:
        return [1] * nwords
    gap_every = 256
    pattern = []
    while sum(pattern) < nwords:
        pattern += [1] * gap_every + [0]
    while sum(pattern) > nwords:
        pattern.pop()
    return pattern


def tracking(n, seed, ppm, out_dir):
    """Offset and jitter, loop running from reset, at the highest duty the rate limit allows."""
    rng = np.random.default_rng(100 + seed)
    p = n // 2
    s = 7 * p // 8
    nwords = 3 * SETTLE_WORDS
    offset = rng.uniform(0.2, 0.8)
    channel = Channel(rng, nwords * p, ppm, offset, p)
    words = channel.words(p)
    specs = spectra(words, n)

    pattern = duty_pattern(nwords, ppm)

    sch = Schedule(n, words, specs, base_cfg(n))
    sch.reset(8)
    sch.traffic(pattern, {})
    sch.reset(1)

    true_period = q428(channel.sps)
    checks = [
        ("NODROP",),
        ("SETTLE", SETTLE_WORDS, SNR_MIN_DB),
        ("SNR", SETTLE_WORDS, 3 * SETTLE_WORDS - 1, SNR_MIN_DB),
        ("MEAN", SETTLE_WORDS, 3 * SETTLE_WORDS - 1, "%.3f" % true_period, "%.3f" % MEAN_PPM_TOL),
    ]
    summary = dict(scenario="tracking", n=n, ppm=ppm, jitter_symbols=JITTER_AMPLITUDE,
                   jitter_words=JITTER_WORDS, offset_symbols=offset, words=nwords,
                   duty=nwords / len(pattern), true_period=true_period)
    write(out_dir, sch, channel, checks, summary)


def control(n, out_dir):
    """Freeze, loop, hold by the sequencer, restart, and a preset while running."""
    rng = np.random.default_rng(300)
    p = n // 2
    ppm = 100.0
    nwords = 3584
    channel = Channel(rng, nwords * p, ppm, rng.uniform(0.2, 0.8), p)
    words = channel.words(p)
    specs = spectra(words, n)

    frozen_period = PERIOD_NOMINAL + 0x100
    preset_period = PERIOD_NOMINAL - 0x2000
    cfg_frozen = base_cfg(n, freeze=1, preset=1, period=frozen_period, phase=0x4000_0000)
    cfg_run = base_cfg(n, freeze=0, preset=0, period=frozen_period, phase=0x4000_0000)
    cfg_preset = base_cfg(n, freeze=0, preset=1, period=preset_period, phase=0x2000_0000)

    sch = Schedule(n, words, specs, cfg_frozen)
    sch.reset(8)
    hold_at, release_at, restart_at, preset_at = 1536, 1792, 2048, 2560
    controls = {
        256: dict(cfg=cfg_run),
        hold_at: dict(run=0),
        release_at: dict(run=1),
        restart_at: dict(restart=1),
        preset_at: dict(cfg=cfg_preset),
    }
    start = sch.traffic([1] * nwords, controls)
    sch.reset(1)

    # Word w enters at clock base + w at full duty. A restart reloads with the
    # next word, and a preset with the first word of its epoch.
    base = start + SPEC_LEAD
    reload_word = restart_at + 1
    load_word = preset_at + 4
    true_period = q428(channel.sps)
    checks = [
        ("NODROP",),
        # Frozen with a preset: the period is the preset exactly
        ("PERIOD", base + 1, base + 256, clamp_period(n, frozen_period)),
        # Running: locked to the channel before the hold
        ("SNR", 1024, hold_at - 1, SNR_MIN_DB),
        ("MEAN", 512, hold_at - 1, "%.3f" % true_period, "%.3f" % MEAN_PPM_TOL),
        # Held by the sequencer: constant once the pipeline has drained
        ("CONST", base + hold_at + LOOP_DELAY + 2, base + release_at),
        # Restart: base period for the loop delay from the reloading word
        ("PERIOD", base + reload_word + 1, base + reload_word + LOOP_DELAY, clamp_period(n, frozen_period)),
        # Preset while running: the new period for the loop delay, then the loop
        ("PERIOD", base + load_word + 1, base + load_word + LOOP_DELAY, clamp_period(n, preset_period)),
        ("SNR", preset_at + 512, nwords - 1, SNR_MIN_DB),
        ("MEAN", preset_at + 512, nwords - 1, "%.3f" % true_period, "%.3f" % (2 * MEAN_PPM_TOL)),
    ]
    summary = dict(scenario="control", n=n, ppm=ppm, words=nwords, true_period=true_period,
                   hold=[hold_at, release_at], restart=restart_at, preset=preset_at)
    write(out_dir, sch, channel, checks, summary)


def locked(n, seed, ppm, jitter, out_dir):
    """Tracking from reset, with both polarizations locked from the middle of the run."""
    rng = np.random.default_rng(100 + seed)
    p = n // 2
    nwords = 3 * SETTLE_WORDS
    lock_at = nwords // 2
    channel = Channel(rng, nwords * p, ppm, rng.uniform(0.2, 0.8), p, jitter=jitter)
    words = channel.words(p)
    specs = spectra(words, n)

    sch = Schedule(n, words, specs, base_cfg(n))
    sch.reset(8)
    sch.traffic(duty_pattern(nwords, ppm), {lock_at: dict(lock=1)})
    sch.reset(1)

    # The locked range starts three time constants of the tracking loop
    # after the lock
    settled = lock_at + 256
    true_period = q428(channel.sps)
    checks = [
        ("NODROP",),
        ("SNR", settled, nwords - 1, SNR_MIN_DB),
        ("MEAN", settled, nwords - 1, "%.3f" % true_period, "%.3f" % MEAN_PPM_TOL),
    ]
    if jitter == 0.0:
        checks.append(("SPREAD", SETTLE_WORDS - 256, lock_at - 1, settled, nwords - 1, SPREAD_RATIO))
    summary = dict(scenario="locked", n=n, ppm=ppm, jitter_symbols=jitter, jitter_words=JITTER_WORDS,
                   words=nwords, lock_word=lock_at, true_period=true_period)
    write(out_dir, sch, channel, checks, summary)


def main():
    n, out_dir = int(sys.argv[1]), Path(sys.argv[2])
    if n != 64:
        raise SystemExit("the spectrum lead and scale are set for N = 64")
    out_dir.mkdir(parents=True, exist_ok=True)
    for k, ppm in ((1, 100.0), (2, -100.0)):
        sub = out_dir / ("seed%d" % k)
        sub.mkdir(exist_ok=True)
        tracking(n, k, ppm, sub)
    sub = out_dir / "seed3"
    sub.mkdir(exist_ok=True)
    control(n, sub)
    for k, ppm, jitter in ((4, 100.0, 0.0), (5, -100.0, JITTER_AMPLITUDE)):
        sub = out_dir / ("seed%d" % k)
        sub.mkdir(exist_ok=True)
        locked(n, k, ppm, jitter, sub)


if __name__ == "__main__":
    main()
