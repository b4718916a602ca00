#!/usr/bin/env python3
# =============================================================================
# gen_acq.py : acquisition, loss and carrier tracking stimulus
# =============================================================================

import importlib.util
import math
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tests" / "top_common"))

import channel  # noqa: E402
import gen as top  # noqa: E402
import ib_carrier_model as cm  # noqa: E402
import ib_model  # noqa: E402
import ib_sym_model as sm  # noqa: E402

# The lock generator of this folder shares the module name of the top one
_spec = importlib.util.spec_from_file_location("top_lock_gen", HERE / "gen.py")
lock = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(lock)

# -----------------------------------------------------------------------------
# Registers and settings
# -----------------------------------------------------------------------------
A_IRQ_ENABLE = 0x01C
A_TR_PERIOD = 0x0C8
A_TR_PERIOD_RD = 0x0D0
A_EPOCH = 0x020
A_DROP_COUNT = 0x258

CTRL_DP_RESET = 0x002
IRQ_GB_OVERFLOW = 0x002
IRQ_SLIP_X = 0x020
IRQ_SLIP_Y = 0x040
IRQ_SINGULAR = 0x080
IRQ_LOCK_ALL = lock.IRQ_LOCK_X | lock.IRQ_LOCK_Y
IRQ_LOSS_ALL = lock.IRQ_LOCK_LOSS_X | lock.IRQ_LOCK_LOSS_Y
LOCK_MASK = lock.STATUS_LOCK_X | lock.STATUS_LOCK_Y
STATE_IDLE = 0
STATE_MASK = 0x00F
ACQ_LOCK_MASK = 0x300

WINDOW = cm.SNR_WINDOW_WORDS
WINDOWS = lock.LOCK_WINDOWS
SETTLE = lock.ACQ_SETTLE
EQ_CTRL_SINGULAR = 0x2 | (10 << 8) | (12 << 12) | (6 << 20)

# Frequency loop of the tracking cases: 256-word intervals and a quarter step
TRACK_AVG = 8
TRACK_GAIN = 2
SLIP_BLOCK = 64
# At most one slip in 2^20 symbols, so any shorter count allows one
SLIP_ALLOWED = 1


def hexw(value):
    return f"{value & 0xFFFFFFFF:08x}"


# -----------------------------------------------------------------------------
# Channel with a frequency profile, SNR steps and a dropout
# -----------------------------------------------------------------------------
def profile_channel(words, seed, snr, cfo, linewidth, theta, phi, phase, carrier_deg, diff,
                    disp=400.0, backoff=12.0, offset_hz=None, snr_steps=(), dropout=None):
    """ADC codes of a periodic DP-16QAM block.

    offset_hz maps the word position of each sample (float) to the frequency
    offset added to cfo. snr_steps holds (word, snr) pairs, each in force from
    its word on. In dropout = (first, last) the signal is absent and only the
    noise is left.
    """
    rng = np.random.default_rng(seed)
    p = top.N // 2
    samples = words * p
    count = 2 * (int(math.ceil(samples / top.SPS)) // 2 + 8)
    bits = channel.random_bits(rng, count)
    points = sm.differential_points(bits) if diff else channel.qam16_gray(bits)
    field = channel.jones(theta, phi) @ points.T
    fine = channel.shape_fine(field, 0.1, disp)
    times = (np.arange(samples) + phase) / top.SPS
    rx = channel.sample_periodic(fine, times)

    # Carrier
    offset = np.full(samples, float(cfo))
    if offset_hz is not None:
        offset = offset + offset_hz(np.arange(samples) / p)
    angle = 2 * np.pi * np.cumsum(offset) / channel.SAMPLE_RATE
    if linewidth > 0:
        step = np.sqrt(2 * np.pi * linewidth / channel.SAMPLE_RATE)
        angle = angle + np.cumsum(rng.normal(0.0, step, samples))
    rx = rx * np.exp(1j * (angle + np.deg2rad(carrier_deg)))

    # Noise against the power of the signal present
    power = np.mean(np.abs(rx) ** 2, axis=1, keepdims=True)
    level = np.full(samples, float(snr))
    for word, value in snr_steps:
        level[word * p:] = value
    variance = power * top.SPS / 10 ** (level[None, :] / 10)
    noise = rng.normal(size=rx.shape) + 1j * rng.normal(size=rx.shape)
    if dropout is not None:
        rx[:, dropout[0] * p:dropout[1] * p] = 0.0
    rx = rx + noise * np.sqrt(variance / 2)

    lanes = np.stack([rx[0].real, rx[0].imag, rx[1].real, rx[1].imag])
    codes, _ = channel.quantize(lanes, backoff)
    adc = codes.reshape(4, words, p).transpose(1, 0, 2)
    return dict(adc=adc, bits=bits, points=points, count=count)


class ProfileCase(lock.Case):
    """Case of the lock generator on a profiled channel, taps trained at cfo."""

    def __init__(self, out, tag, words, seed=1, snr=22.0, cfo=0.0, linewidth=100e3, disp=400.0,
                 theta=35.0, phi=25.0, phase=0.3, carrier_deg=27.0, diff=True, taps="trained",
                 **profile):
        self.out = Path(out)
        self.tag = tag
        self.b = ib_model.Build(n=top.N)
        self.snr = snr
        self.cfo = cfo
        self.diff = diff
        self.coef = ib_model.cd_bank(self.b, disp)
        period, tr_phase, self.offset = top.timing_preset(self.b, phase)
        self.cfg = sm.ChainConfig(period=period, phase=tr_phase, diff=diff)
        if taps == "trained":
            clean = top.make_channel(min(words, lock.TRAIN_WORDS), disp, seed, None, cfo, 0.0, theta, phi,
                                     phase, 0.0, 0.0, 12.0, diff)
            ramp = np.exp(2j * np.pi * cm.turns(cfo) * np.arange(clean["count"]))
            clean["points"] = clean["points"] * ramp[:, None]
            self.cfg.taps = top.train_taps(self.b, self.coef, self.cfg, clean, self.offset)
        else:
            self.cfg.taps = sm.spike_taps(lock.EQ_TAPS)
        self.chan = profile_channel(words, seed, snr, cfo, linewidth, theta, phi, phase, carrier_deg, diff,
                                    disp=disp, **profile)
        # Spike taps mean an acquisition from reset, which the bit-exact chain does not model
        self.fixed = None
        self.words = words
        if taps == "trained":
            self.fixed = sm.run_fixed(self.b, self.chan["adc"], self.coef, self.cfg)
            self.words = self.fixed["eq_re"].shape[1] // self.b.s
        top.write_adc(self.out / f"{tag}_adc.hex", self.chan["adc"])

    def symbol_range(self, first_word, last_word):
        """Output symbols whose timing source lies in ADC words [first_word, last_word)."""
        source = self.fixed["source"]
        delay = sm.CPR_H + sm.eq_delay(lock.EQ_TAPS)
        inside = np.nonzero((source >= first_word) & (source < last_word))[0]
        return int(inside[0]) + delay, int(inside[-1]) + delay + 1


def tone_word(freq, s):
    """CFO input word of a clean tone, for the frequency loop without noise."""
    k = np.arange(s)
    return np.tile(np.exp(2j * np.pi * freq * k), (2, 1))


def ideal_loop(truth, s, avg, gain, preset, freq, cma):
    """NCO frequency per CFO input word of the loop fed with exact estimates."""
    loop = cm.FrequencyLoop(avg, gain, preset, freq, s=s)
    out = []
    running = False
    for w, value in enumerate(truth):
        running = running or w in cma
        out.append(loop.word(tone_word(value, s), run=running))
    return np.array(out)


def tracking_sigma(case, avg, gain, intervals):
    """Standard deviation of the NCO after a gain-1 load, turns per symbol."""
    sigma = lock.sigma_turns(case, avg, 16.0) / math.sqrt(2)
    mu = 2.0**-gain
    return sigma * math.sqrt(mu / (2 - mu) + (1 - mu) ** (2 * intervals))


# -----------------------------------------------------------------------------
# Frequency steps and ramps
# -----------------------------------------------------------------------------
STEP_WORD = 2560
STEP_HZ = 500e6
RAMP_FIRST = 6000
RAMP_LAST = 14000
RAMP_HZ = -200e6
STEP_SETTLE = 12


def scenario_cfostep(sc):
    """CFO loop closed with the taps and timing preset, a step up and a slow ramp down."""
    length = 2**TRACK_AVG
    settled = STEP_WORD + STEP_SETTLE * length + lock.CFO_INPUT_DELAY
    words = RAMP_LAST + STEP_SETTLE * length + lock.CFO_INPUT_DELAY + 200

    def offset_hz(position):
        ramp = np.clip((position - RAMP_FIRST) / (RAMP_LAST - RAMP_FIRST), 0.0, 1.0) * RAMP_HZ
        return np.where(position >= STEP_WORD, STEP_HZ, 0.0) + ramp

    tag = "step"
    case = ProfileCase(sc.out, tag, words + 8, seed=51, snr=20.0, cfo=0.0, diff=False, offset_hz=offset_hz)
    ctrl = lock.cfo_ctrl(preset=True, gain=TRACK_GAIN, avg=TRACK_AVG, fine=lock.CFO_FINE_RESET)
    case.regs([(lock.A_CFO_CTRL, ctrl), (lock.A_CFO_FREQ, 0), (lock.A_DM_CTRL, 0),
               (lock.A_LOCK_CFG, lock.lock_cfg())], f"{tag}_regs.txt")

    # Channel frequency at each CFO input word, and the loop without noise
    s = case.b.s
    source = case.fixed["source"]
    truth = np.array([cm.turns(float(offset_hz(np.array([source[w * s + s - 1]]))[0]))
                      for w in range(case.words)])
    cma = case.cma_word()
    ideal = ideal_loop(truth, s, TRACK_AVG, TRACK_GAIN, True, 0.0, (cma,))
    sigma = tracking_sigma(case, TRACK_AVG, TRACK_GAIN, STEP_SETTLE)
    sc.log[f"{tag}.cma_cfo_word"] = cma
    sc.log[f"{tag}.sigma_hz"] = round(cm.hz(sigma))

    # Slip candidates that the step must raise in the model
    freqs, _ = case.run_loop(TRACK_AVG, TRACK_GAIN, preset=True, freq=0.0, cma=(cma,))
    cpr, _, _ = case.downstream(freqs, scale=0x1000)
    step_symbols = slice(STEP_WORD * s, (STEP_WORD + STEP_SETTLE * length) * s)
    step_slips = [bool(cpr.slip[p, step_symbols].any()) for p in range(2)]
    sc.log[f"{tag}.model_step_slip_candidates"] = step_slips
    sc.log[f"{tag}.model_slips"] = case.count_slips(cpr, settled * s, SLIP_BLOCK)

    def read(word, name):
        # Bound: lag of the exact loop over the alignment uncertainty, noise and rounding
        w = word - lock.CFO_INPUT_DELAY
        lag = np.max(np.abs(ideal[w - 64:w + 16] - truth[w - 64:w + 16]))
        centre = truth[w]
        half = lag + 4 * sigma + lock.MODEL_TOLERANCE
        sc.log[f"{tag}.{name}"] = dict(word=word, truth_hz=round(cm.hz(centre)), bound_hz=round(cm.hz(half)))
        sc(f"waitw {word}")
        sc.freq_range(lock.A_CFO_EST, centre, half, f"{tag}_{name}")

    sc.start(tag)
    sc(f"w {A_IRQ_ENABLE:03x} {hexw(IRQ_SLIP_X | IRQ_SLIP_Y)}")
    sc(f"playbg {words}")
    read(STEP_WORD - 100, "before_step")
    sc(f"w {lock.A_IRQ_STATUS:03x} ffffffff")
    sc("irq 0")
    read(settled, "after_step")
    expected = (IRQ_SLIP_X if step_slips[0] else 0) | (IRQ_SLIP_Y if step_slips[1] else 0)
    if expected:
        sc(f"r {lock.A_IRQ_STATUS:03x} {hexw(expected)} {hexw(expected)}")
        sc("irq 1")
        sc(f"w {lock.A_IRQ_STATUS:03x} {hexw(expected)}")
        sc(f"r {lock.A_IRQ_STATUS:03x} 00000000 {hexw(expected)}")
        sc("irq 0")
    read((RAMP_FIRST + RAMP_LAST) // 2, "mid_ramp")
    read(RAMP_LAST + lock.CFO_INPUT_DELAY, "ramp_end")
    read(RAMP_LAST + STEP_SETTLE * length + lock.CFO_INPUT_DELAY, "after_ramp")
    sc("waitdone")
    sc("flush 800")
    case.quadrant_file(settled * s, f"{tag}_quadrants.txt")
    sc(f"slips {tag}_quadrants.txt {SLIP_BLOCK} {SLIP_ALLOWED}")
    sc(f"w {lock.A_STATS_CTRL:03x} 00000001")
    sc("slipcmp")


# -----------------------------------------------------------------------------
# Estimator at the range edges, from reset
# -----------------------------------------------------------------------------
EDGE_HZ = 2.0e9
EDGE_TRACK = 12
EDGE_COUNT_WORDS = 6000


def scenario_cfoedge(sc):
    length = 2**TRACK_AVG
    for tag, cfo, seed in (("edgepos", EDGE_HZ, 61), ("edgeneg", -EDGE_HZ, 62)):
        # The averaging starts with the CFO run bit, raised once the equalizer
        # reports its loaded taps separated. The word count depends on that
        # word, which a short case gives.
        probe = ProfileCase(sc.out, tag, 600, seed=seed, snr=20.0, cfo=cfo, diff=False)
        cfo_start = probe.sep_word()
        settled = cfo_start + (2 + EDGE_TRACK) * length + lock.CFO_INPUT_DELAY + 40
        words = settled + EDGE_COUNT_WORDS
        case = ProfileCase(sc.out, tag, words + 8, seed=seed, snr=20.0, cfo=cfo, diff=False)
        cfo_start = case.sep_word()
        ctrl = lock.cfo_ctrl(gain=TRACK_GAIN, avg=TRACK_AVG, fine=lock.CFO_FINE_RESET)
        case.regs([(lock.A_CFO_CTRL, ctrl), (lock.A_CFO_FREQ, 0), (lock.A_DM_CTRL, 0),
                   (lock.A_LOCK_CFG, lock.lock_cfg())], f"{tag}_regs.txt")
        truth = cm.turns(cfo)
        sigma_pol = lock.sigma_turns(case, TRACK_AVG, 16.0)
        sigma = sigma_pol / math.sqrt(2)
        est_read = case.cfo_arrival(cfo_start + length - 1) + 40
        load_read = case.cfo_arrival(cfo_start + 2 * length) + 40
        sc.log[f"{tag}.cfo_hz"] = cfo
        sc.log[f"{tag}.cfo_run_word"] = cfo_start
        sc.log[f"{tag}.sigma_pol_hz"] = round(cm.hz(sigma_pol))

        s = case.b.s
        freqs, _ = case.run_loop(TRACK_AVG, TRACK_GAIN, cma=(cfo_start,))
        cpr, _, _ = case.downstream(freqs, scale=0x1000)
        sc.log[f"{tag}.model_slips"] = case.count_slips(cpr, settled * s, SLIP_BLOCK)
        sc.log[f"{tag}.model_end_hz"] = round(cm.hz(freqs[-1]))

        sc.start(tag)
        sc(f"playbg {words}")
        sc(f"waitw {est_read}")
        sc(f"field {lock.A_CFO_EST:03x} 0 32 1 0 0 {tag}_nco_held")
        for p, addr in enumerate((lock.A_CFO_EST_X, lock.A_CFO_EST_Y)):
            sc.freq_range(addr, truth, 4 * sigma_pol, f"{tag}_est{p}")
        sc(f"waitw {load_read}")
        sc.freq_range(lock.A_CFO_EST, truth, 4 * sigma, f"{tag}_load")
        sc(f"waitw {settled}")
        sc.freq_range(lock.A_CFO_EST, truth,
                      4 * tracking_sigma(case, TRACK_AVG, TRACK_GAIN, EDGE_TRACK) + lock.MODEL_TOLERANCE,
                      f"{tag}_tracked")
        sc("waitdone")
        sc("flush 800")
        case.quadrant_file(settled * s, f"{tag}_quadrants.txt")
        sc(f"slips {tag}_quadrants.txt {SLIP_BLOCK} {SLIP_ALLOWED}")
        sc(f"w {lock.A_STATS_CTRL:03x} 00000001")
        sc("slipcmp")


# -----------------------------------------------------------------------------
# 45-degree launch with 45 degrees between the polarizations, from reset
# -----------------------------------------------------------------------------
# The last case launches on the axes, as a reference for the same checks
LAUNCH_CASES = ((45.0, 45.0, 1.98e9), (45.0, 45.0, -1.98e9), (45.0, 45.0, 0.0), (0.0, 0.0, 1.98e9))


def acquisition_regs(sc, tag, b, cfo_ctrl, dm_ctrl=lock.DM_DIFF):
    """Every loop from reset, as the lock-time run sets them, and LOCK_CFG at its reset value."""
    coef = ib_model.cd_bank(b, 400.0)
    period, _, _ = top.timing_preset(b, 0.3)
    cfg = sm.ChainConfig(period=period, phase=0, diff=bool(dm_ctrl & lock.DM_DIFF),
                         taps=sm.spike_taps(lock.EQ_TAPS))
    writes = top.register_writes(b, coef, cfg, bool(dm_ctrl & lock.DM_DIFF))[:-1]
    writes += [(top.A_FE_CTRL, lock.FE_CTRL_RUN), (top.A_TR_CTRL, lock.TR_CTRL_RUN),
               (top.A_EQ_CTRL, lock.EQ_CTRL_RUN), (lock.A_CFO_CTRL, cfo_ctrl), (lock.A_CFO_FREQ, 0),
               (lock.A_DM_CTRL, dm_ctrl), (top.A_CTRL, lock.CTRL_COMMIT)]
    with open(sc.out / f"{tag}_regs.txt", "w") as f:
        for addr, data in writes:
            f.write(f"{addr:03x} {data & 0xFFFFFFFF:08x}\n")


def scenario_launch45(sc):
    b = ib_model.Build(n=top.N)
    target = -(-lock.TARGET_SYMBOLS // b.s)
    length = 2**TRACK_AVG
    words = target + 4 * WINDOW
    sigma_pol = lock.sigma_turns_pairs(2 * (b.s // 2) * length, 16.0)
    sigma = sigma_pol / math.sqrt(2)
    mu = 2.0**-TRACK_GAIN
    sigma_track = sigma * math.sqrt(mu / (2 - mu))
    sc.log["target_words"] = target
    sc.log["sigma_load_hz"] = round(cm.hz(sigma))
    for index, (theta, phi, cfo) in enumerate(LAUNCH_CASES):
        tag = f"dr16_{index}"
        chan = top.make_channel(words, 400.0, 70 + index, 20.0, cfo, 100e3, theta, phi, 0.3, 0.0, 27.0, 12.0,
                                True)
        top.write_adc(sc.out / f"{tag}_adc.hex", chan["adc"])
        ctrl = lock.cfo_ctrl(gain=TRACK_GAIN, avg=TRACK_AVG, fine=lock.CFO_FINE_RESET)
        acquisition_regs(sc, tag, b, ctrl)
        sc.log[f"{tag}.channel"] = dict(theta=theta, phi=phi, cfo_hz=cfo)
        truth = cm.turns(cfo)

        # The NCO holds zero until the gain-1 load, so its first change is the load
        sc.start(tag, acq_run=1)
        sc(f"playbg {words}")
        sc(f"pollchg {lock.A_CFO_EST:03x} 00000000 ffffffff {target} {tag}_first_load")
        sc.freq_range(lock.A_CFO_EST, truth, 4 * sigma, f"{tag}_load")
        for p, addr in enumerate((lock.A_CFO_EST_X, lock.A_CFO_EST_Y)):
            sc.freq_range(addr, truth, 4 * sigma_pol, f"{tag}_est{p}")
        sc(f"poll {lock.A_STATUS:03x} {hexw(LOCK_MASK)} {hexw(LOCK_MASK)} {target} {tag}_lock 0")
        sc(f"waitw {target}")
        sc.freq_range(lock.A_CFO_EST, truth, 4 * sigma_track + lock.MODEL_TOLERANCE, f"{tag}_tracked")
        sc(f"w {lock.A_STATS_CTRL:03x} 00000001")
        sc(f"show {lock.A_SING_COUNT:03x} {tag}_sing_count")
        sc(f"show {lock.A_SLIP_X:03x} {tag}_slip_x")
        sc(f"show {lock.A_SLIP_Y:03x} {tag}_slip_y")
        sc("waitdone")


# -----------------------------------------------------------------------------
# SNR estimate and LLR scale over the SNR range
# -----------------------------------------------------------------------------
# The estimate is held to 0.5 dB from 10 to 24 dB at the demapper input. The
# range is split at the lock threshold of 12 dB, below which the phase search
# biases the estimate further (Demapper datasheet, section 4.4).
SWEEP_SNRS = (13.0, 14.5, 16.5, 18.0, 20.0, 22.0, 25.0, 26.5)
SWEEP_LOW_SNRS = (11.2, 11.5, 11.8, 12.1, 12.4)
# Windows played after the first read of SNR_EST in a sweep record
SWEEP_TAIL = 10
SNR_LOW = 10.0
SNR_LOCK = 12.0
SNR_HIGH = 24.0
SNR_TOLERANCE = 0.5
TRUTH_BLOCK = 64
# The model forms the scale in real arithmetic and the design from a table
SCALE_MARGIN = 0.04
# ADC words from the CFO input to the demapper input, at full duty
DEMAP_DELAY = lock.CHAIN_LATENCY - 5 - lock.CFO_INPUT_DELAY
STEP_SNRS = ((0, 24.0), (800, 13.5), (1600, 19.0))
STEP_WORDS = 2400


def block_truth(case, cpr, first, last):
    """Demapper-input SNR against the transmitted points, rotation per block.

    The phase search can slip at the low end of the range, so each block takes
    its own quadrant rotation.
    """
    points, _ = case.reference(cpr.re.shape[1])
    z = (cpr.re + 1j * cpr.im) / sm.SYM_UNIT
    out = []
    for p in range(2):
        signal = 0.0
        error = 0.0
        for start in range(first, last - TRUTH_BLOCK + 1, TRUTH_BLOCK):
            part = slice(start, start + TRUTH_BLOCK)
            best = min((np.sum(np.abs(z[p, part] - points[p, part] * 1j**r) ** 2) for r in range(4)))
            signal += float(np.sum(np.abs(points[p, part]) ** 2))
            error += float(best)
        out.append(10 * math.log10(signal / error))
    return out


def scale_lines(sc, case, scales, word, name):
    """DM_SCALE_RD against the model scale of the windows in use at an ADC word.

    The scale of window n serves window n + 2, and the demapper word at the
    read is known to about one window.
    """
    now = case.cfo_word_at(word - DEMAP_DELAY) // WINDOW
    used = scales[max(now - 3, 0):max(now, 1)]
    for p in range(2):
        lo = int(min(used[:, p]) * (1 - SCALE_MARGIN))
        hi = min(int(max(used[:, p]) * (1 + SCALE_MARGIN)) + 1, cm.SCALE_MAX)
        sc(f"field {lock.A_DM_SCALE_RD:03x} {16 * p} 16 0 {lo} {hi} {name}_{p}")


def preset_regs(case, tag):
    case.regs([(lock.A_CFO_CTRL, lock.cfo_ctrl(preset=True, freeze=True)), (lock.A_CFO_FREQ, 0),
               (lock.A_DM_CTRL, lock.DM_DIFF), (lock.A_LOCK_CFG, lock.lock_cfg())], f"{tag}_regs.txt")


def sweep(sc, snrs, low, high, first_seed):
    """One record per channel SNR, kept when its demapper-input SNR is in [low, high)."""
    kept = []
    # SNR_EST is read once the sliding sums hold no word of the first windows
    read = lock.snr_ready(ib_model.Build(n=top.N).s)
    words = read + SWEEP_TAIL * WINDOW
    for index, snr in enumerate(snrs):
        tag = f"snr{index}"
        case = ProfileCase(sc.out, tag, words + 8, seed=first_seed + index, snr=snr)
        preset_regs(case, tag)
        cpr, model, _ = case.downstream(np.zeros(case.words))
        truth = block_truth(case, cpr, 4 * WINDOW * case.b.s, cpr.re.shape[1])
        sc.log[f"{tag}.channel_snr_db"] = snr
        sc.log[f"{tag}.demapper_input_snr_db"] = [round(float(v), 2) for v in truth]
        if not all(low <= v < high for v in truth):
            sc.log[f"{tag}.outside_range"] = True
            continue
        kept.append(truth)
        sc.start(tag)
        sc(f"playbg {words}")
        sc(f"waitw {read}")
        lock.snr_lines(sc, truth, SNR_TOLERANCE)
        scale_lines(sc, case, np.array(model.scale), read + 8 * WINDOW + 4, f"{tag}_scale")
        sc("waitdone")
    sc.log["sweep_points"] = len(kept)
    span = (min(min(t) for t in kept), max(max(t) for t in kept)) if kept else (0, 0)
    sc.log["sweep_span_db"] = [round(float(v), 2) for v in span]
    return kept, span


def scenario_snrlow(sc):
    kept, span = sweep(sc, SWEEP_LOW_SNRS, SNR_LOW, SNR_LOCK, 100)
    if len(kept) < 2:
        raise SystemExit(f"the sweep below the lock threshold has {len(kept)} points")


def scenario_snr(sc):
    kept, span = sweep(sc, SWEEP_SNRS, SNR_LOCK, SNR_HIGH, 80)
    if len(kept) < 6 or span[0] > SNR_LOCK + 1.0 or span[1] < SNR_HIGH - 1.0:
        raise SystemExit(f"the sweep covers {span[0]:.1f} to {span[1]:.1f} dB in {len(kept)} points")

    # SNR steps in one record: the estimate and the scale follow each
    tag = "snrstep"
    case = ProfileCase(sc.out, tag, STEP_WORDS + 8, seed=90, snr=STEP_SNRS[0][1], snr_steps=STEP_SNRS[1:])
    preset_regs(case, tag)
    cpr, model, _ = case.downstream(np.zeros(case.words))
    scales = np.array(model.scale)
    sc.start(tag)
    sc(f"playbg {STEP_WORDS}")
    bounds = [w for w, _ in STEP_SNRS] + [STEP_WORDS]
    for k in range(len(STEP_SNRS)):
        first, last = case.symbol_range(bounds[k] + 2 * WINDOW, bounds[k + 1] - 8)
        truth = block_truth(case, cpr, first, min(last, cpr.re.shape[1]))
        sc.log[f"{tag}.segment{k}_snr_db"] = [round(float(v), 2) for v in truth]
        read = bounds[k] + lock.snr_ready(case.b.s)
        if read + 9 * WINDOW > bounds[k + 1]:
            raise SystemExit(f"the SNR step at word {bounds[k]} is too short for the sliding sums")
        sc(f"waitw {read}")
        lock.snr_lines(sc, truth, SNR_TOLERANCE)
        scale_lines(sc, case, scales, read + 8 * WINDOW + 4, f"{tag}_scale{k}")
    sc("waitdone")


# -----------------------------------------------------------------------------
# No early lock while the SNR still rises
# -----------------------------------------------------------------------------
# The channel SNR approaches its final value with the slowest time constant
# that the lock detector is sized for (Interface specification, section 3.4)
RAMP_TAU = 58
RAMP_FIRST = 160
RAMP_DEPTH = 5.0
RAMP_FINAL = 20.0
RAMP_WORDS = 1800
RAMP_STEP = 2
EARLY_DB = 0.5


def scenario_earlylock(sc):
    """Loops preset and held, the channel SNR rising exponentially to 20 dB.

    No polarization may lock while a block of the detector's length, in
    windows of demapper-input SNR from the model, is 0.5 dB or more below
    the final value, and both must lock before the end.
    """
    windows, rise = lock.LOCK_RESET[top.N]
    block = windows // 2
    tag = "ramp"
    steps = [(w, RAMP_FINAL - RAMP_DEPTH * math.exp(-(w - RAMP_FIRST) / RAMP_TAU))
             for w in range(RAMP_FIRST, RAMP_WORDS, RAMP_STEP)]
    case = ProfileCase(sc.out, tag, RAMP_WORDS + 8, seed=95, snr=RAMP_FINAL - RAMP_DEPTH, snr_steps=steps)
    cfg = (cm.q88(12.0) & 0xFFFF) | (windows << 16) | (rise << 24)
    case.regs([(lock.A_CFO_CTRL, lock.cfo_ctrl(preset=True, freeze=True)), (lock.A_CFO_FREQ, 0),
               (lock.A_DM_CTRL, lock.DM_DIFF), (lock.A_LOCK_CFG, cfg)], f"{tag}_regs.txt")
    cpr, _, _ = case.downstream(np.zeros(case.words))

    # Demapper-input SNR of the words of each window, in ADC words
    truth = []
    for w in range(0, RAMP_WORDS - 2 * WINDOW, WINDOW):
        first, last = case.symbol_range(w, w + WINDOW)
        if last > cpr.re.shape[1]:
            break
        truth.append(block_truth(case, cpr, first, last))
    truth = np.array(truth)
    final = truth[-8:].mean(axis=0)
    means = np.array([truth[j - block + 1:j + 1].mean(axis=0) for j in range(block - 1, len(truth))])
    short = [j + block - 1 for j in range(len(means)) if np.any(means[j] <= final - EARLY_DB)]
    if not short:
        raise SystemExit(f"{tag}: no block of the ramp is {EARLY_DB} dB short")
    last_short = max(short)

    # A lock on the last short block comes when its last window's estimate
    # arrives. The window grid of the detector is not that of the ADC words,
    # so one window is given away.
    earliest = (last_short + 1) * WINDOW + lock.SNR_DELAY - WINDOW
    sc.log[f"{tag}.final_db"] = [round(float(v), 2) for v in final]
    sc.log[f"{tag}.last_short_window"] = int(last_short)
    sc.log[f"{tag}.no_lock_before_word"] = int(earliest)
    sc.start(tag)
    sc(f"w {lock.A_IRQ_STATUS:03x} ffffffff")
    sc(f"playbg {RAMP_WORDS}")
    sc(f"nolock {lock.A_STATUS:03x} {hexw(LOCK_MASK)} {earliest} {tag}_early")
    sc(f"poll {lock.A_STATUS:03x} {hexw(LOCK_MASK)} {hexw(LOCK_MASK)} {RAMP_WORDS - 40} {tag}_lock {earliest}")
    sc("waitdone")


# -----------------------------------------------------------------------------
# Loss of lock on a dropout and on a gearbox overflow
# -----------------------------------------------------------------------------
DROP_FIRST = 700
DROP_LAST = 1100
LOSS_WORDS = 2200
SHORT_PERIOD = int(round(top.SPS * (1 - 0.015) * 2**28))


def scenario_loss(sc):
    tag = "drop"
    case = ProfileCase(sc.out, tag, LOSS_WORDS + 8, seed=95, snr=22.0, dropout=(DROP_FIRST, DROP_LAST))
    case.regs([(lock.A_CFO_CTRL, lock.cfo_ctrl(preset=True, freeze=True)), (lock.A_CFO_FREQ, 0),
               (lock.A_DM_CTRL, lock.DM_DIFF), (lock.A_LOCK_CFG, lock.lock_cfg(12.0, WINDOWS))],
              f"{tag}_regs.txt")
    _, snr, _ = case.downstream(np.zeros(case.words))
    windows = np.array(snr.snr)
    # The release is a start, so the detector discards the first window
    lock_window = cm.windows_to_lock(windows[1:], 12.0, WINDOWS)
    if lock_window is None:
        raise SystemExit("the model does not lock ahead of the dropout")
    lock_window += 1
    lock_at = (lock_window + 1) * WINDOW + lock.SNR_DELAY
    sc.log["model_lock_word"] = lock_at
    sc.log["model_dropout_snr_db"] = [round(float(v), 1) for v in windows[(DROP_FIRST + 200) // WINDOW]]

    # A window counts below once it holds dropout words, and the loss needs
    # WINDOWS of them; the windows after the dropout need the same to lock.
    loss_first = DROP_FIRST + (WINDOWS - 1) * WINDOW
    loss_last = DROP_FIRST + (WINDOWS + 1) * WINDOW + lock.SNR_DELAY + lock.WORD_SLACK
    relock_first = DROP_LAST + (WINDOWS - 1) * WINDOW
    relock_last = DROP_LAST + (WINDOWS + 2) * WINDOW + lock.SNR_DELAY + SETTLE + lock.WORD_SLACK
    if lock_at + 2 * WINDOW + SETTLE >= DROP_FIRST:
        raise SystemExit("lock comes too late for the dropout")
    enable = IRQ_LOCK_ALL | IRQ_LOSS_ALL | IRQ_GB_OVERFLOW
    for run, auto in (("off", False), ("on", True)):
        ctrl = lock.CTRL_ENABLE | (lock.CTRL_AUTO_REACQ if auto else 0)
        after_loss = lock.STATE_SETTLE if auto else lock.STATE_TRACK
        sc.start(tag, acq_run=1, ctrl=ctrl)
        sc(f"w {A_IRQ_ENABLE:03x} {hexw(enable)}")
        sc("irq 0")
        sc(f"playbg {LOSS_WORDS}")

        # Lock, its sticky bits and the interrupt
        sc(f"poll {lock.A_STATUS:03x} {hexw(LOCK_MASK)} {hexw(LOCK_MASK)} {lock_at + 2 * WINDOW + SETTLE} "
           f"{run}_lock {lock_at - WINDOW}")
        sc(f"r {lock.A_IRQ_STATUS:03x} {hexw(IRQ_LOCK_ALL)} {hexw(IRQ_LOCK_ALL | IRQ_LOSS_ALL)}")
        sc("irq 1")
        sc(f"w {lock.A_IRQ_STATUS:03x} {hexw(IRQ_LOCK_ALL)}")
        sc(f"r {lock.A_IRQ_STATUS:03x} 00000000 {hexw(IRQ_LOCK_ALL | IRQ_LOSS_ALL)}")
        sc("irq 0")

        # Dropout
        sc(f"poll {lock.A_STATUS:03x} 00000000 {hexw(LOCK_MASK)} {loss_last} {run}_dropout_loss {loss_first}")
        sc(f"r {lock.A_ACQ_STATUS:03x} {hexw(after_loss)} {hexw(STATE_MASK | ACQ_LOCK_MASK)}")
        sc(f"r {lock.A_IRQ_STATUS:03x} {hexw(IRQ_LOSS_ALL)} {hexw(IRQ_LOSS_ALL | IRQ_LOCK_ALL)}")
        sc("irq 1")
        sc(f"w {lock.A_STATS_CTRL:03x} 00000001")
        sc(f"r {lock.A_LOSS_COUNT:03x} 00000002 ffffffff")
        sc(f"w {lock.A_IRQ_STATUS:03x} {hexw(IRQ_LOSS_ALL)}")
        sc(f"r {lock.A_IRQ_STATUS:03x} 00000000 {hexw(IRQ_LOSS_ALL)}")
        sc("irq 0")

        # Signal back
        sc(f"poll {lock.A_STATUS:03x} {hexw(LOCK_MASK)} {hexw(LOCK_MASK)} {relock_last} {run}_relock "
           f"{relock_first}")
        sc(f"r {lock.A_ACQ_STATUS:03x} {hexw(lock.STATE_LOCKED | ACQ_LOCK_MASK)} "
           f"{hexw(STATE_MASK | ACQ_LOCK_MASK)}")
        sc(f"w {lock.A_STATS_CTRL:03x} 00000001")
        sc(f"r {lock.A_LOSS_COUNT:03x} 00000002 ffffffff")
        sc(f"r {A_DROP_COUNT:03x} 00000000 ffffffff")
        sc(f"w {lock.A_IRQ_STATUS:03x} ffffffff")
        sc("irq 0")

        # Gearbox overflow from a timing period 1.5 % short
        sc(f"w {A_TR_PERIOD:03x} {hexw(SHORT_PERIOD)}")
        sc(f"w {lock.A_CTRL:03x} {hexw(ctrl | lock.CTRL_COMMIT)}")
        # The backlog of S + 3 symbols fills at about 0.4 symbols a word first
        sc(f"pollrel {lock.A_STATUS:03x} 00000000 {hexw(LOCK_MASK)} {16 * WINDOW} {run}_overflow_loss")
        sc(f"show {A_TR_PERIOD_RD:03x} {run}_period_in_use")
        sc(f"show {A_EPOCH:03x} {run}_epoch")
        sc(f"r {lock.A_ACQ_STATUS:03x} {hexw(after_loss)} {hexw(STATE_MASK | ACQ_LOCK_MASK)}")
        sc(f"r {lock.A_IRQ_STATUS:03x} {hexw(IRQ_LOSS_ALL | IRQ_GB_OVERFLOW)} "
           f"{hexw(IRQ_LOSS_ALL | IRQ_GB_OVERFLOW)}")
        sc("irq 1")
        sc(f"w {lock.A_STATS_CTRL:03x} 00000001")
        sc(f"r {lock.A_LOSS_COUNT:03x} 00000004 ffffffff")
        sc(f"field {A_DROP_COUNT:03x} 0 32 0 1 4294967295 {run}_drops")
        sc(f"w {lock.A_IRQ_STATUS:03x} {hexw(IRQ_LOSS_ALL)}")
        sc("waitdone")

    # Singular start: both outputs of the equalizer on X
    tag = "sing"
    case = ProfileCase(sc.out, tag, 600 + 8, seed=96, snr=22.0)
    taps = case.cfg.taps.copy()
    taps[2] = taps[0]
    taps[3] = taps[1]
    case.cfg.taps = taps
    case.regs([(top.A_EQ_CTRL, EQ_CTRL_SINGULAR), (lock.A_CFO_CTRL, lock.cfo_ctrl(preset=True, freeze=True)),
               (lock.A_CFO_FREQ, 0), (lock.A_DM_CTRL, lock.DM_DIFF), (lock.A_LOCK_CFG, lock.lock_cfg())],
              f"{tag}_regs.txt")
    sc.start(tag)
    sc(f"w {A_IRQ_ENABLE:03x} {hexw(IRQ_SINGULAR)}")
    sc("irq 0")
    sc("playbg 600")
    sc(f"pollrel {lock.A_IRQ_STATUS:03x} {hexw(IRQ_SINGULAR)} {hexw(IRQ_SINGULAR)} 400 sing_irq")
    sc("irq 1")
    sc(f"w {lock.A_STATS_CTRL:03x} 00000001")
    sc(f"field {lock.A_SING_COUNT:03x} 0 32 0 1 4294967295 sing_count")
    sc(f"w {lock.A_IRQ_STATUS:03x} {hexw(IRQ_SINGULAR)}")
    sc("irq 0")
    sc("waitdone")


# -----------------------------------------------------------------------------
# Restart and each reset in mid-acquisition
# -----------------------------------------------------------------------------
RESTART_WORDS = 1400
MID_TRACK = 120
MID_SETTLE = 6


def scenario_restart(sc):
    tag = "acq"
    case, _, lock_window, _ = lock.lock_case(sc, tag, 22.0, 97, RESTART_WORDS, error_free=False)
    lock_at = (lock_window + 1) * WINDOW + lock.SNR_DELAY
    sc.log["model_lock_word"] = lock_at
    if MID_TRACK + WINDOW >= lock_at:
        raise SystemExit("the restart point is not ahead of lock")
    # From a start with the signal already at the estimator, lock needs the
    # settle words and WINDOWS windows in TRACK, one of them partial.
    restart_first = (WINDOWS - 1) * WINDOW
    restart_last = SETTLE + (WINDOWS + 2) * WINDOW + lock.WORD_SLACK
    # From a release the chain fills again, as from the first start
    release_first = lock_at - WINDOW
    release_last = lock_at + 2 * WINDOW + SETTLE
    state_mask = hexw(STATE_MASK | ACQ_LOCK_MASK)

    def begin():
        sc.start(tag, acq_run=1)
        sc(f"playbg {RESTART_WORDS}")
        sc(f"waitw {MID_TRACK}")
        sc(f"r {lock.A_ACQ_STATUS:03x} {hexw(lock.STATE_TRACK)} {state_mask}")

    def after(name, first, last):
        sc("mark")
        sc(f"pollm {lock.A_STATUS:03x} {hexw(LOCK_MASK)} {hexw(LOCK_MASK)} {last} {name}_lock {first}")
        sc(f"r {lock.A_IRQ_STATUS:03x} {hexw(IRQ_LOCK_ALL)} {hexw(IRQ_LOCK_ALL | IRQ_LOSS_ALL)}")
        sc(f"w {lock.A_STATS_CTRL:03x} 00000001")
        sc(f"r {lock.A_LOSS_COUNT:03x} 00000000 ffffffff")
        sc("waitdone")

    # ACQ_RESTART in SETTLE and in TRACK
    sc.start(tag, acq_run=1)
    sc(f"playbg {RESTART_WORDS}")
    sc(f"waitw {MID_SETTLE}")
    sc(f"r {lock.A_ACQ_STATUS:03x} {hexw(lock.STATE_SETTLE)} {state_mask}")
    sc(f"w {lock.A_CTRL:03x} {hexw(lock.CTRL_ENABLE | lock.CTRL_ACQ_RESTART)}")
    sc(f"r {lock.A_ACQ_STATUS:03x} {hexw(lock.STATE_SETTLE)} {state_mask}")
    sc(f"poll {lock.A_STATUS:03x} {hexw(LOCK_MASK)} {hexw(LOCK_MASK)} {release_last} settle_restart_lock "
       f"{release_first}")
    sc(f"w {lock.A_STATS_CTRL:03x} 00000001")
    sc(f"r {lock.A_LOSS_COUNT:03x} 00000000 ffffffff")
    sc("waitdone")

    begin()
    sc(f"w {lock.A_CTRL:03x} {hexw(lock.CTRL_ENABLE | lock.CTRL_ACQ_RESTART)}")
    sc(f"r {lock.A_ACQ_STATUS:03x} {hexw(lock.STATE_SETTLE)} {state_mask}")
    after("track_restart", restart_first, restart_last)

    # DP_RESET and a clear ENABLE, each released with a read in the first cycle
    for name, hold in (("dp_reset", lock.CTRL_ENABLE | CTRL_DP_RESET), ("disable", 0)):
        begin()
        sc(f"w {lock.A_CTRL:03x} {hexw(hold)}")
        sc(f"r {lock.A_STATUS:03x} 00000000 {hexw(LOCK_MASK | top.STATUS_DP_ACTIVE)}")
        sc(f"r {lock.A_ACQ_STATUS:03x} {hexw(STATE_IDLE)} {state_mask}")
        sc("wait 40")
        sc(f"w {lock.A_CTRL:03x} {hexw(lock.CTRL_ENABLE)}")
        sc(f"field {lock.A_ACQ_STATUS:03x} 0 10 0 {STATE_IDLE} {lock.STATE_SETTLE} {name}_first_cycle")
        sc(f"r {lock.A_STATUS:03x} {hexw(top.STATUS_DP_ACTIVE)} {hexw(LOCK_MASK | top.STATUS_DP_ACTIVE)}")
        after(name, release_first, release_last)

    # Chip reset, with a read held across its release
    begin()
    sc(f"rstacc 8 {lock.A_ACQ_STATUS:03x} 00000000 ffffffff")
    sc(f"r {lock.A_CTRL:03x} 00000000 ffffffff")
    sc(f"r {lock.A_IRQ_STATUS:03x} 00000000 ffffffff")
    sc(f"prog {tag}_regs.txt")
    sc(f"w {lock.A_ACQ_CTRL:03x} {hexw(1 | (SETTLE << 8))}")
    sc(f"w {lock.A_CTRL:03x} {hexw(lock.CTRL_ENABLE)}")
    sc(f"field {lock.A_ACQ_STATUS:03x} 0 10 0 {STATE_IDLE} {lock.STATE_SETTLE} chip_first_cycle")
    after("chip", release_first, release_last)


# -----------------------------------------------------------------------------
# Slips after acquisition from reset at the SNR of BER 1e-3
# -----------------------------------------------------------------------------
# Channel SNR of BER 1e-3 in the float chain, from dv/model/ber_point.py
SLIP_SNR = 16.94
SLIP_CFO = 1.0e9
SLIP_COUNT_SYMBOLS = 2**20
SLIP_SHIFT = 4


def scenario_slipsacq(sc, n=None):
    if n is not None:
        top.N = n
    b = ib_model.Build(n=top.N)
    target = -(-lock.TARGET_SYMBOLS // b.s)
    settle = target + 4 * WINDOW
    count_words = -(-SLIP_COUNT_SYMBOLS // b.s) + 2 * SLIP_SHIFT // b.s + 2
    words = settle + count_words + 100
    tag = "slipacq"
    case = ProfileCase(sc.out, tag, words + 8, seed=33, snr=SLIP_SNR, cfo=SLIP_CFO, diff=False, taps="spike")
    # Every loop register at its reset value, plain mapping
    lock.locktime_regs(sc.out / f"{tag}_regs.txt", b, ib_model.cd_bank(b, 400.0), dm_ctrl=0)
    # Transmitted quadrants on the nominal alignment of the preset timing
    count = words * b.s
    delay = sm.CPR_H + sm.eq_delay(lock.EQ_TAPS)
    k = (np.arange(count) - delay + case.offset) % case.chan["count"]
    points = case.chan["points"][k].T
    quadrant = np.where(points.real > 0, np.where(points.imag > 0, 0, 3), np.where(points.imag > 0, 1, 2))
    first = settle * b.s
    with open(sc.out / f"{tag}_quadrants.txt", "w") as f:
        for m in range(first, count):
            f.write(f"{m} {quadrant[0, m]} {quadrant[1, m]}\n")
    sc.log["snr_db"] = SLIP_SNR
    sc.log["count_first_word"] = settle
    sc.log["symbols_per_pol"] = count_words * b.s

    sc.start(tag, acq_run=1, settle=lock.ACQ_SETTLE_RESET)
    sc(f"playbg {words}")
    sc(f"poll {lock.A_STATUS:03x} {hexw(LOCK_MASK)} {hexw(LOCK_MASK)} {target} {tag}_lock 0")
    sc(f"waitw {settle}")
    sc(f"w {lock.A_STATS_CTRL:03x} 00000001")
    for addr, name in ((lock.A_ACQ_STATUS, "acq_status"), (lock.A_SNR_EST, "snr_est"),
                       (lock.A_CFO_EST, "cfo_est"), (lock.A_SNR_X, "snr_x"), (lock.A_SNR_Y, "snr_y"),
                       (lock.A_SING_COUNT, "sing_count")):
        sc(f"show {addr:03x} {tag}_{name}")
    sc(f"w {lock.A_STATS_CTRL:03x} 00000002")
    sc("waitdone")
    sc("flush 800")
    sc(f"slipsalign {tag}_quadrants.txt {SLIP_BLOCK} {SLIP_ALLOWED} {SLIP_SHIFT}")
    sc(f"w {lock.A_STATS_CTRL:03x} 00000001")
    sc(f"show {lock.A_LOSS_COUNT:03x} {tag}_loss_count")
    sc("slipcmp")


# -----------------------------------------------------------------------------
# Separation level after the averages are cleared
# -----------------------------------------------------------------------------
# Words of the polarization estimate and of the separation averages per build
# (Equalizer datasheet, sections 5.12 and 5.13)
W_EST = {64: 256, 256: 64, 448: 32}
# ADC word to the same word at the equalizer input at full duty: the
# compensator with its front end and the 11 clocks of the timing recovery
EQ_INPUT_DELAY = {64: 48, 256: 54, 448: 56}
# From the W_EST-th word of the estimate at the equalizer input to the first
# word that the cleared averages take: its update delay and the 12 clocks of
# the start choice. From the last word of the averages to CFO_RUN: the update
# delay, the four stages of the test and the clock of the sequencer.
EST_TO_START = 11 + 12
SEP_TO_CFO_RUN = 11 + 4 + 1
# Words given away for the sampling of the timing recovery
WORD_SLACK = 8
# Words ahead of a commit that the front end still holds and that take the
# new epoch: its latency and the word before a block (Interface
# specification, section 3.1, and ib_fe datasheet, section 6)
FE_EPOCH_WORDS = 8 + 1
# From the check of word k to the recovery that rewrites the Y row, which the
# singularity interrupt follows (Equalizer datasheet, section 5.7)
SING_LAT = 9 + lock.EQ_TAPS
A_EQ_SING = 0x114
EQ_CTRL_EST_FROZEN = 0x0140B901
EQ_CTRL_LOADED_FROZEN = 0x1 | 0x2 | (9 << 8) | (11 << 12) | (4 << 20)
EQ_CTRL_SINGULAR_NEXT = (15 << 8) | (15 << 12) | (4 << 20)
EQ_SING_ZERO = 0x1000 << 16
CFO_RUN = 0x040
CROSSTALK = 0.08


def scenario_sepstart(sc, n=None):
    """A start estimate pending after the release: CFO_RUN waits for the
    estimate and then for W_EST words of separation averages after the
    write of the chosen start.

    The equalizer sees one word per ADC word at full duty, so CFO_RUN
    cannot be set before the words of the estimate, the start choice, the
    W_EST words of the averages and the latencies between them have passed.
    """
    if n is not None:
        top.N = n
    w_est = W_EST[top.N]
    earliest = EQ_INPUT_DELAY[top.N] + 2 * (w_est - 1) + EST_TO_START + SEP_TO_CFO_RUN - WORD_SLACK
    words = earliest + 1200
    tag = "sepstart"
    case = ProfileCase(sc.out, tag, words + 8, seed=81, snr=25.0, theta=0.0, phi=0.0, taps="spike")
    case.regs([(lock.A_CFO_CTRL, lock.cfo_ctrl(preset=True, freeze=True)), (lock.A_CFO_FREQ, 0),
               (lock.A_DM_CTRL, lock.DM_DIFF), (top.A_EQ_CTRL, EQ_CTRL_EST_FROZEN)], f"{tag}_regs.txt")
    sc.log[f"{tag}.no_cfo_run_before_word"] = earliest
    sc.start(tag)
    sc(f"playbg {words}")
    # The nolock holds the earliest bound, and the poll after it starts past
    # that word, so the poll takes none
    sc(f"nolock {lock.A_ACQ_STATUS:03x} {hexw(CFO_RUN)} {earliest} {tag}_early")
    sc(f"poll {lock.A_ACQ_STATUS:03x} {hexw(CFO_RUN)} {hexw(CFO_RUN)} {words - 16} {tag}_cfo_run 0")
    sc("waitdone")


def crosstalk_taps():
    taps = np.zeros((4, lock.EQ_TAPS, 2), dtype=np.int64)
    c = (lock.EQ_TAPS - 1) // 2
    main = int(round(16384 * math.sqrt(1 - CROSSTALK**2)))
    side = int(round(16384 * CROSSTALK))
    taps[0, c, 0], taps[1, c, 0], taps[2, c, 0], taps[3, c, 0] = main, side, -side, main
    return taps


def scenario_sepsingular(sc, n=None):
    """Frozen taps with crosstalk until CFO_RUN, then settings whose next
    singularity check fires: CFO_RUN must stay low from the recovery until
    the cleared averages hold W_EST words again.

    CFO_RUN cannot be set before the averages hold W_EST words from the
    release, and the singularity interrupt not before a word of the new
    epoch has reached the equalizer and its check has led to a recovery.
    Words that the front end holds at the commit take the new epoch, so that
    bound counts from the front-end output.
    """
    if n is not None:
        top.N = n
    w_est = W_EST[top.N]
    words = 4 * w_est + 1600
    run_earliest = EQ_INPUT_DELAY[top.N] + w_est - 1 + SEP_TO_CFO_RUN - WORD_SLACK
    singular_earliest = EQ_INPUT_DELAY[top.N] - FE_EPOCH_WORDS + SING_LAT - WORD_SLACK
    tag = "sepsing"
    case = ProfileCase(sc.out, tag, words + 8, seed=82, snr=30.0, theta=0.0, phi=0.0, taps="spike")
    case.cfg.taps = crosstalk_taps()
    case.regs([(lock.A_CFO_CTRL, lock.cfo_ctrl(preset=True, freeze=True)), (lock.A_CFO_FREQ, 0),
               (lock.A_DM_CTRL, lock.DM_DIFF), (top.A_EQ_CTRL, EQ_CTRL_LOADED_FROZEN)], f"{tag}_regs.txt")
    sc.log[f"{tag}.no_cfo_run_before_word"] = run_earliest
    sc.log[f"{tag}.no_singular_before_commit_word"] = singular_earliest
    sc.start(tag)
    sc(f"playbg {words}")
    sc(f"poll {lock.A_ACQ_STATUS:03x} {hexw(CFO_RUN)} {hexw(CFO_RUN)} {2 * w_est + 600} {tag}_cfo_run "
       f"{run_earliest}")
    sc(f"w {A_EQ_SING:03x} {hexw(EQ_SING_ZERO)}")
    sc(f"w {top.A_EQ_CTRL:03x} {hexw(EQ_CTRL_SINGULAR_NEXT)}")
    sc(f"w {lock.A_IRQ_STATUS:03x} ffffffff")
    sc("mark")
    sc(f"w {lock.A_CTRL:03x} {hexw(lock.CTRL_COMMIT | lock.CTRL_ENABLE)}")
    sc(f"pollm {lock.A_IRQ_STATUS:03x} {hexw(IRQ_SINGULAR)} {hexw(IRQ_SINGULAR)} 400 {tag}_singular "
       f"{singular_earliest}")
    sc(f"nolockrel {lock.A_ACQ_STATUS:03x} {hexw(CFO_RUN)} {w_est - 8} {tag}_recovered")
    sc("waitdone")


# -----------------------------------------------------------------------------
# Lock on a plateau before the CFO load
# -----------------------------------------------------------------------------
PLATEAU_DISP = -66.0
PLATEAU_CFO = 0.2e9
# Run length in lock-time targets, so that the estimate at the end is final
PLATEAU_TARGETS = 2
CD_DISP = 0x084
CD_STATUS = 0x088
CD_SRC = 0x001
CD_GEN = 0x100
ACQ_RUN = 0x001
ACQ_KEEP_BANK = 0x004
GEN_WAIT_CLOCKS = 2000
# LLR words after the lock whose bit errors are counted, the shifts from an
# output symbol to its transmitted symbol that the alignment searches (the
# chain latency is about 100 words), and the factor over the bit error rate
# at the demapper-input SNR of the model that the count may reach
BER_WORDS = 256
BER_SHIFT_WORDS = (-200, 0)
BER_MARGIN = 4.0
PLATEAU_SEED = 91
PLATEAU_SNR = 20.0
PLATEAU_LAUNCH = (45.0, 45.0)
PLATEAU_PHASE = 0.3
PLATEAU_CARRIER_DEG = 27.0
PLATEAU_BACKOFF = 12.0


class PlateauModel(lock.Case):
    """Bit-exact chain on the ADC words of the plateau link with every loop
    preset: taps trained on the noiseless link with the offset present, the
    timing preset and the NCO at the channel offset."""

    def __init__(self, b, chan):
        self.b = b
        self.diff = True
        self.cfo = PLATEAU_CFO
        self.snr = PLATEAU_SNR
        self.coef = ib_model.cd_bank(b, PLATEAU_DISP)
        period, tr_phase, self.offset = top.timing_preset(b, PLATEAU_PHASE)
        self.cfg = sm.ChainConfig(period=period, phase=tr_phase, diff=True)
        clean = top.make_channel(lock.TRAIN_WORDS, PLATEAU_DISP, PLATEAU_SEED, None, PLATEAU_CFO, 0.0,
                                 *PLATEAU_LAUNCH, PLATEAU_PHASE, 0.0, 0.0, PLATEAU_BACKOFF, True)
        ramp = np.exp(2j * np.pi * cm.turns(PLATEAU_CFO) * np.arange(clean["count"]))
        clean["points"] = clean["points"] * ramp[:, None]
        self.cfg.taps = top.train_taps(b, self.coef, self.cfg, clean, self.offset)
        self.chan = chan
        self.fixed = sm.run_fixed(b, chan["adc"], self.coef, self.cfg)
        self.words = self.fixed["eq_re"].shape[1] // b.s

    def truth(self):
        """Demapper-input SNR per polarization past the first four windows."""
        cpr, _, _ = self.downstream(np.full(self.words, cm.turns(PLATEAU_CFO)))
        return block_truth(self, cpr, 4 * WINDOW * self.b.s, cpr.re.shape[1])


def scenario_plateau(sc):
    """Acquisition from reset on a link whose CFO load comes after the
    equalizer and phase search have settled: both LOCK bits inside 2^17
    symbols, the SNR estimate after they are set within 0.5 dB of the final
    one, and the bit errors after the lock in keeping with the demapper-input
    SNR of the model on the same link."""
    b = ib_model.Build(n=top.N)
    target = -(-lock.TARGET_SYMBOLS // b.s)
    words = PLATEAU_TARGETS * target
    tail = (lock.FINAL_WINDOWS + 2) * WINDOW
    tag = "plateau"
    chan = lock.impaired_channel(words, PLATEAU_DISP, PLATEAU_SEED, PLATEAU_SNR, PLATEAU_CFO, lock.LOCK_LINEWIDTH,
                                 *PLATEAU_LAUNCH, PLATEAU_PHASE, PLATEAU_CARRIER_DEG, PLATEAU_BACKOFF, True)
    truth = PlateauModel(b, chan).truth()
    sc.log[f"{tag}.channel_snr_db"] = PLATEAU_SNR
    sc.log[f"{tag}.demapper_input_snr_db"] = [round(float(v), 2) for v in truth]
    lock.write_adc_fast(sc.out / f"{tag}_adc.hex", chan["adc"])
    with open(sc.out / f"{tag}_bits.txt", "w") as f:
        f.write(f"{chan['count']}\n")
        for m in range(chan["count"]):
            bits = chan["bits"][m]
            f.write("".join(str(int(v)) for v in bits[0]) + " " + "".join(str(int(v)) for v in bits[1]) + "\n")
    writes = [(lock.A_CTRL, 0), (CD_DISP, int(PLATEAU_DISP)), (top.A_CD_CTRL, CD_SRC),
              (top.A_CD_CTRL, CD_SRC | CD_GEN), (lock.A_DM_CTRL, lock.DM_DIFF)]
    with open(sc.out / f"{tag}_regs.txt", "w") as f:
        for addr, data in writes:
            f.write(f"{addr:03x} {data & 0xFFFFFFFF:08x}\n")
    sc.log[f"{tag}.words"] = words
    sc("rst 8")
    sc(f"load {tag}_adc.hex")
    sc(f"prog {tag}_regs.txt")
    sc(f"wait {GEN_WAIT_CLOCKS}")
    sc(f"r {CD_STATUS:03x} 00000000 00000001")
    sc(f"w {lock.A_ACQ_CTRL:03x} {hexw(ACQ_RUN | ACQ_KEEP_BANK | (lock.ACQ_SETTLE_RESET << 8))}")
    sc("clear")
    sc(f"w {lock.A_CTRL:03x} {hexw(lock.CTRL_COMMIT)}")
    sc(f"w {lock.A_CTRL:03x} {hexw(lock.CTRL_ENABLE)}")
    sc(f"playbg {words}")
    sc(f"polllock {lock.A_STATUS:03x} {hexw(LOCK_MASK)} {hexw(LOCK_MASK)} {target} {tag}_lock")
    sc("llrmark")
    # SNR_EST averages the last windows, so the estimate after the lock is
    # read once its sums hold only words that entered after the lock
    sc(f"waitrel {(cm.snr_avg_windows(b.s) + 1) * WINDOW + lock.SNR_DELAY}")
    sc(f"snrmark {lock.MARK_WINDOWS}")
    sc(f"waitw {words - tail}")
    sc(f"snrcmp {lock.FINAL_WINDOWS} {cm.q88(lock.LOCK_TOLERANCE_DB)} {tag}_snr_mark")
    sc(f"w {lock.A_STATS_CTRL:03x} 00000001")
    for addr, name in ((lock.A_CFO_EST, "cfo_est"), (lock.A_SING_COUNT, "sing_count"), (lock.A_SLIP_X, "slip_x"),
                       (lock.A_SLIP_Y, "slip_y")):
        sc(f"show {addr:03x} {tag}_{name}")
    sc("waitdone")
    sc("flush 400")
    lo, hi = (w * b.s for w in BER_SHIFT_WORDS)
    sc(f"berlock {tag}_bits.txt {BER_WORDS} {lo} {hi} {BER_MARGIN} {min(truth):.2f}")


SCENARIOS = dict(cfostep=scenario_cfostep, cfoedge=scenario_cfoedge, launch45=scenario_launch45,
                 snr=scenario_snr, snrlow=scenario_snrlow, loss=scenario_loss, restart=scenario_restart,
                 slipsacq=scenario_slipsacq, slipsacq448=lambda sc: scenario_slipsacq(sc, 448),
                 earlylock=scenario_earlylock, sepstart=scenario_sepstart, sepsingular=scenario_sepsingular,
                 sepstart256=lambda sc: scenario_sepstart(sc, 256), sepstart448=lambda sc: scenario_sepstart(sc, 448),
                 sepsingular256=lambda sc: scenario_sepsingular(sc, 256),
                 sepsingular448=lambda sc: scenario_sepsingular(sc, 448),
                 plateau=scenario_plateau)


def main():
    lock.run(SCENARIOS, "acquisition, loss and carrier tracking stimulus")


if __name__ == "__main__":
    main()
