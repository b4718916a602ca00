#!/usr/bin/env python3
# =============================================================================
# gen_single.py : single SNR_EST reads and the CFO preset across commits
# =============================================================================

import argparse
import importlib.util
import math
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tests" / "top_common"))
sys.path.insert(0, str(ROOT / "dv" / "tests" / "demap_common"))

import gen as top  # noqa: E402
import ib_carrier_model as cm  # noqa: E402
import ib_model  # noqa: E402
import ib_sym_model as sm  # noqa: E402
import snr_model  # noqa: E402


# The generators of this folder share the module name of the top one
def _load(name, file):
    spec = importlib.util.spec_from_file_location(name, HERE / file)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


lock = _load("top_lock_gen", "gen.py")
acq = _load("top_lock_gen_acq", "gen_acq.py")


def hexw(value):
    return f"{value & 0xFFFFFFFF:08x}"


# -----------------------------------------------------------------------------
# Estimator timing
# -----------------------------------------------------------------------------
# Window of the SNR estimate in words, and windows from the sums at the end
# of a window to the words that use their scale (Demapper datasheet,
# sections 4.2 and 5.2)
WINDOW_WORDS = 16
APPLY_WINDOWS = 2
# Clocks from the last word of a window at the demapper input to SNR_EST
ESTIMATE_CLOCKS = 15
# Symbols per polarization of the sliding sums behind SNR_EST and the scale
SPAN_SYMBOLS = 12544
# ADC word to the same word at the demapper input, at full duty: the LLR
# latency of the chain (94 and 102 clocks) less the demapper's 5
DEMAP_INPUT_DELAY = {64: 89, 448: 97}
# The snapshot of SNR_EST is taken this many words after the clock of its
# estimate, half a window before the next one. A DM_SCALE_RD read waits as
# long into the window that uses the scale, because the scale in use is taken
# along the demapper pipeline.
SNAP_OFFSET = 8
SCALE_READ_OFFSET = 10

# Decision and power of section 4.1, in units of 1/SYM_UNIT of the grid
DECISION_EDGE = 2 * sm.SYM_UNIT


def decide(v):
    return np.where(v >= DECISION_EDGE, 3, np.where(v >= 0, 1, np.where(v >= -DECISION_EDGE, -1, -3))) \
        * sm.SYM_UNIT


def decided_power(cpr, s, first_words, last_word):
    """Mean decided power per symbol, squared grid units, of each polarization
    from its own first word up to last_word."""
    power = []
    for p, first_word in enumerate(first_words):
        part = slice(first_word * s, last_word * s)
        dr = decide(cpr.re[p, part])
        di = decide(cpr.im[p, part])
        power.append(float(np.sum(dr * dr + di * di) / (sm.SYM_UNIT**2 * (last_word - first_word) * s)))
    return power


# -----------------------------------------------------------------------------
# Windows held by the sliding sums
# -----------------------------------------------------------------------------
# LOCK_CFG of every record of this file
LOCK_THRESHOLD_DB = 12.0
LOCK_WINDOWS = 8


class HeldWindows:
    """Windows that the sliding sums of each polarization hold at each window end.

    The window sums and estimates are formed as in the demapper, bit for bit,
    from the model's symbols at its input, and the lock detector runs on the
    estimates with the LOCK_CFG of the records. The first window after the
    release is stale and stays out of both. A loss of lock of p empties the
    sums of p after the window that caused it has entered them, so from the
    next window on they hold only windows after the loss (Demapper datasheet,
    section 4.2). Near the lock threshold this happens in the middle of a
    record, and a read then averages fewer than A windows.
    """

    def __init__(self, case, cpr, span):
        if case.fixed["drops"]:
            raise SystemExit(f"{case.tag}: {case.fixed['drops']} symbols dropped by the gearbox, whose losses "
                             f"of lock the model of the sums does not follow")
        if lock.lock_cfg() != lock.lock_cfg(LOCK_THRESHOLD_DB, LOCK_WINDOWS):
            raise SystemExit("LOCK_CFG of the records differs from the one that the sums are modelled with")
        s = case.b.s
        k = WINDOW_WORDS * s
        count = cpr.re.shape[1] // k
        self.span = span
        self.first = np.zeros((count, 2), dtype=np.int64)
        self.losses = np.zeros(count, dtype=np.int64)
        y = cpr.re + 1j * cpr.im
        sums = [[snr_model.powers(y[p, w * k:(w + 1) * k]) for w in range(count)] for p in range(2)]
        detector = cm.LockDetector(threshold_db=LOCK_THRESHOLD_DB, windows=LOCK_WINDOWS)
        since = [1, 1]
        losses = 0
        for w in range(1, count):
            estimate = [snr_model.snr_db(sums[p][w][1], sums[p][w][0], sums[p][w][2]) / 256 for p in range(2)]
            before = len(detector.events)
            detector.window(w, estimate)
            for p in range(2):
                self.first[w, p] = max(since[p], w - span + 1)
            for _, event, p in detector.events[before:]:
                if event == "loss":
                    since[p] = w + 1
                    losses += 1
            self.losses[w] = losses
        self.events = detector.events

    def short(self, window):
        """Polarizations whose sums at the end of window hold fewer than A windows."""
        return [p for p in range(2) if window - self.first[window, p] + 1 < self.span]


def held_truth(case, cpr, held, window):
    """Demapper-input SNR of exactly the symbols of the sums at the end of window."""
    s = case.b.s
    last_symbol = (window + 1) * WINDOW_WORDS * s
    truth = []
    for p in range(2):
        first_symbol = int(held.first[window, p]) * WINDOW_WORDS * s
        truth.append(acq.block_truth(case, cpr, first_symbol, last_symbol)[p])
    return truth


def loss_line(sc, held, window, name):
    """LOSS_COUNT in the snapshot of the last snrone, against the model's losses."""
    losses = int(held.losses[window])
    sc(f"field {lock.A_LOSS_COUNT:03x} 0 32 0 {losses} {losses} {name}_losses")


def read_line(sc, case, held, window, name, truth):
    """Snapshot of the estimate of a window, SNR_EST within the tolerance of
    its truth, and LOSS_COUNT of the same snapshot."""
    lo = [cm.q88(v - SNR_TOLERANCE) for v in truth]
    hi = [cm.q88(v + SNR_TOLERANCE) for v in truth]
    deliver = case.demap_arrival((window + 1) * WINDOW_WORDS - 1) + ESTIMATE_CLOCKS
    sc(f"waitw {deliver + SNAP_OFFSET}")
    sc(f"snrone {name} {lo[0]} {hi[0]} {lo[1]} {hi[1]}")
    loss_line(sc, held, window, name)


# -----------------------------------------------------------------------------
# Record with every loop preset
# -----------------------------------------------------------------------------
class SingleCase(acq.ProfileCase):
    """Loops preset to trained taps, the frequency held at zero on a channel
    at zero offset, at the ADC back-off of the build."""

    def __init__(self, out, tag, words, seed, snr, backoff):
        self.out = Path(out)
        self.tag = tag
        self.b = ib_model.Build(n=top.N)
        self.snr = snr
        self.cfo = 0.0
        self.diff = True
        disp = 400.0
        self.coef = ib_model.cd_bank(self.b, disp)
        period, tr_phase, self.offset = top.timing_preset(self.b, 0.3)
        self.cfg = sm.ChainConfig(period=period, phase=tr_phase, diff=True)
        clean = top.make_channel(min(words, lock.TRAIN_WORDS), disp, seed, None, 0.0, 0.0, 35.0, 25.0, 0.3,
                                 0.0, 0.0, backoff, True)
        self.cfg.taps = top.train_taps(self.b, self.coef, self.cfg, clean, self.offset)
        self.chan = acq.profile_channel(words, seed, snr, 0.0, 100e3, 35.0, 25.0, 0.3, 27.0, True,
                                        disp=disp, backoff=backoff)
        self.fixed = sm.run_fixed(self.b, self.chan["adc"], self.coef, self.cfg)
        self.words = self.fixed["eq_re"].shape[1] // self.b.s
        top.write_adc(self.out / f"{tag}_adc.hex", self.chan["adc"])

    def demap_arrival(self, w):
        """ADC words played when demapper word w has entered the demapper."""
        s = self.b.s
        return int(self.fixed["source"][w * s + s - 1]) + DEMAP_INPUT_DELAY[top.N]


# -----------------------------------------------------------------------------
# Single SNR_EST reads
# -----------------------------------------------------------------------------
# Demapper-input SNR range of the requirement, the bound of one read, and the
# share of reads that must meet it at every point
SNR_LOW = 10.0
SNR_HIGH = 24.0
SNR_TOLERANCE = 0.5
LEAST_PERMIL = 950
# Windows at the start of a record that the sums of the first read leave out
LEAD_WINDOWS = 6
# DM_SCALE_RD against the scale of the estimate read: the tables round the
# logarithm, the reciprocal and the bias factor to about 0.01 dB each
SCALE_TOLERANCE_MDB = 30
# Channel SNR of each point, chosen so that the demapper-input SNR of the
# point lies inside 10 to 24 dB: about 10.3, 11.2, 12.0, 14, 17, 20 and 23.6 dB
# at N = 64 (chain SNR bias of the Demapper datasheet, section 4.4)
SINGLE_SNRS = {64: (11.3, 11.8, 12.4, 14.2, 17.4, 21.0, 26.5),
               448: (11.3, 11.9, 12.5, 14.3, 17.7, 21.8, 26.2)}


def span_windows():
    """Windows of the sliding sums, A of the Demapper datasheet, section 4.2.

    Reads that lie A windows apart share no symbol, so the stride of the
    reads is A as well.
    """
    s = ib_model.Build(n=top.N).s
    return -(-SPAN_SYMBOLS // (WINDOW_WORDS * s))


def scenario_single(sc, n, reads, seed_base):
    """At each SNR point, READS estimates each from its own span of symbols.

    The demapper-input SNR of the point is taken over every symbol of the
    spans read, against the transmitted points with the best quadrant
    rotation per block of 64 symbols. Each read must lie within 0.5 dB of it
    for at least 95 % of the reads of a point, both polarizations counted.
    The scale in use two windows after each read must be the scale of that
    estimate, with the decided power of the windows that its sums hold. These
    are fewer than A after a loss of lock inside the span, so LOSS_COUNT of
    the same snapshot is held to the losses of the model.
    """
    top.N = n
    b = ib_model.Build(n=n)
    s = b.s
    span = span_windows()
    stride = span
    first_window = LEAD_WINDOWS + span - 1
    last_window = first_window + (reads - 1) * stride
    tail = (APPLY_WINDOWS + 2) * WINDOW_WORDS + DEMAP_INPUT_DELAY[n] + 40
    words = (last_window + 1) * WINDOW_WORDS + tail
    sc.log["n"] = n
    sc.log["reads_per_point"] = reads
    sc.log["span_windows"] = span
    sc.log["words_per_point"] = words
    points = []
    for index, snr in enumerate(SINGLE_SNRS[n]):
        tag = f"single{index}"
        case = SingleCase(sc.out, tag, words + 8, seed_base + index, snr, top.BACKOFF[n])
        acq.preset_regs(case, tag)
        cpr, _, _ = case.downstream(np.zeros(case.words))
        held = HeldWindows(case, cpr, span)
        windows = [first_window + k * stride for k in range(reads)]
        first_symbol = (windows[0] - span + 1) * WINDOW_WORDS * s
        last_symbol = (windows[-1] + 1) * WINDOW_WORDS * s
        if last_symbol > cpr.re.shape[1]:
            raise SystemExit(f"{tag}: the model output ends at symbol {cpr.re.shape[1]}, {last_symbol} needed")
        truth = acq.block_truth(case, cpr, first_symbol, last_symbol)
        sc.log[f"{tag}.channel_snr_db"] = snr
        sc.log[f"{tag}.demapper_input_snr_db"] = [round(float(v), 2) for v in truth]
        sc.log[f"{tag}.lock_events"] = [list(e) for e in held.events]
        sc.log[f"{tag}.short_reads"] = [f"{k}{'xy'[p]}:{n_read - held.first[n_read, p] + 1}"
                                         for k, n_read in enumerate(windows) for p in held.short(n_read)]
        if not all(SNR_LOW <= v <= SNR_HIGH for v in truth):
            raise SystemExit(f"{tag}: demapper-input SNR {truth[0]:.2f} / {truth[1]:.2f} dB outside "
                             f"{SNR_LOW} to {SNR_HIGH} dB, so the point does not test the requirement")
        points.append(truth)
        lo = [cm.q88(v - SNR_TOLERANCE) for v in truth]
        hi = [cm.q88(v + SNR_TOLERANCE) for v in truth]

        sc(f"group {tag}")
        sc.start(tag)
        sc(f"playbg {words}")
        for k, n_read in enumerate(windows):
            deliver = case.demap_arrival((n_read + 1) * WINDOW_WORDS - 1) + ESTIMATE_CLOCKS
            scale_word = case.demap_arrival((n_read + APPLY_WINDOWS) * WINDOW_WORDS) + SCALE_READ_OFFSET
            power = decided_power(cpr, s, held.first[n_read] * WINDOW_WORDS, (n_read + 1) * WINDOW_WORDS)
            name = f"{tag}_read{k}"
            sc(f"waitw {deliver + SNAP_OFFSET}")
            sc(f"snrone {name} {lo[0]} {hi[0]} {lo[1]} {hi[1]}")
            sc(f"waitw {scale_word}")
            sc(f"scaleone {name} {power[0]:.6f} {power[1]:.6f} {SCALE_TOLERANCE_MDB}")
            loss_line(sc, held, n_read, name)
        sc(f"snrfrac {LEAST_PERMIL}")
        sc("waitdone")
    low = min(min(t) for t in points)
    high = max(max(t) for t in points)
    sc.log["span_db"] = [round(float(low), 2), round(float(high), 2)]
    if low > SNR_LOW + 0.5 or high < SNR_HIGH - 0.5:
        raise SystemExit(f"the points cover {low:.2f} to {high:.2f} dB, not 10 to 24 dB")


# -----------------------------------------------------------------------------
# CFO preset across commits while locked
# -----------------------------------------------------------------------------
PRESET_CFO = 1.0e9
PRESET_SNR = 20.0
# CFO_FREQ at the acquisition, and the value that the second commit writes
PRESET_FIRST = 0.7e9
PRESET_SECOND = 0.4e9
# Words after lock before the mark, and words held after each commit: four
# intervals of the frequency loop and four times the loss detection
SETTLE_WORDS = 320
HOLD_WORDS = 1024
# The NCO may wander by the tracking noise, and a jump of the preset is at
# least three times this
HOLD_HZ = 40e6
RESTART_READ_CLOCKS = 12
EARLY_READ_WORDS = 40
A_DM_SCALE = 0x1C4
A_CPR_CTRL = 0x180
IRQ_COMMIT_DONE = 0x2000
STATUS_COMMIT_BUSY = 0x001
OVERRIDE_SCALE = 0x2345


def scenario_cfopreset(sc):
    """Acquire from reset with PRESET set, then two commits while locked.

    The first commit changes only the demapper's scale source, the second
    writes a new CFO_FREQ. Across each, and for HOLD_WORDS after it, lock
    stays and CFO_EST stays within HOLD_HZ of its value before the commit.
    A host restart then loads the new CFO_FREQ, and the receiver locks again.
    """
    top.N = 64
    b = ib_model.Build(n=64)
    target = -(-lock.TARGET_SYMBOLS // b.s)
    words = 2 * target + SETTLE_WORDS + 2 * HOLD_WORDS + 2 * SETTLE_WORDS + 64
    tag = "preset"
    chan = lock.impaired_channel(words, 400.0, 71, PRESET_SNR, PRESET_CFO, lock.LOCK_LINEWIDTH, 30.0, 60.0, 0.3,
                                 27.0, 12.0, True)
    lock.write_adc_fast(sc.out / f"{tag}_adc.hex", chan["adc"])

    coef = ib_model.cd_bank(b, 400.0)
    first = cm.q32(cm.turns(PRESET_FIRST))
    second = cm.q32(cm.turns(PRESET_SECOND))
    ctrl = lock.cfo_ctrl(preset=True, gain=4, avg=4, fine=lock.CFO_FINE_RESET, gear=True)
    writes = [(top.A_CTRL, 0), (top.A_CD_WIN_INDEX, 0)]
    for pol in range(2):
        for k in range(b.n):
            writes.append((top.A_CD_WIN_DATA, (top.u16(coef[pol, k, 1]) << 16) | top.u16(coef[pol, k, 0])))
    writes += [(top.A_CD_CTRL, lock.CD_CTRL_SWAP), (lock.A_CFO_CTRL, ctrl), (lock.A_CFO_FREQ, first),
               (lock.A_DM_CTRL, lock.DM_DIFF), (top.A_CTRL, lock.CTRL_COMMIT)]
    with open(sc.out / f"{tag}_regs.txt", "w") as f:
        for addr, data in writes:
            f.write(f"{addr:03x} {hexw(data)}\n")

    truth = cm.turns(PRESET_CFO)
    sigma = lock.sigma_turns_pairs(2 * (b.s // 2) * 2**cm.avg_floor(b.s), 16.0)
    tracked = 4 * sigma / math.sqrt(2 ** (lock.LOCK_TIME_GAIN + 1))
    hold = cm.q32(cm.turns(HOLD_HZ))
    for name, value in (("first", PRESET_FIRST), ("second", PRESET_SECOND)):
        jump = abs(cm.turns(value) - truth) - tracked
        if jump < 3 * cm.turns(HOLD_HZ):
            raise SystemExit(f"a reload of the {name} preset moves the NCO by {cm.hz(jump) / 1e6:.0f} MHz at "
                             f"least, too little against {HOLD_HZ / 1e6:.0f} MHz")
    sc.log["target_words"] = target
    sc.log["channel_cfo_hz"] = PRESET_CFO
    sc.log["preset_hz"] = [PRESET_FIRST, PRESET_SECOND]
    sc.log["tracked_within_hz"] = round(cm.hz(tracked))
    sc.log["hold_words"] = HOLD_WORDS
    sc.log["hold_within_hz"] = HOLD_HZ

    lock_mask = lock.STATUS_LOCK_X | lock.STATUS_LOCK_Y
    sc.start(tag, acq_run=1, settle=lock.ACQ_SETTLE_RESET)
    sc(f"w {lock.A_IRQ_STATUS:03x} ffffffff")
    sc(f"playbg {words}")
    sc(f"waitw {EARLY_READ_WORDS}")
    sc(f"field {lock.A_CFO_EST:03x} 0 32 1 {first} {first} {tag}_release_preset")
    sc(f"poll {lock.A_STATUS:03x} {hexw(lock_mask)} {hexw(lock_mask)} {target} {tag}_lock 0")
    sc(f"wait {SETTLE_WORDS}")
    sc.freq_range(lock.A_CFO_EST, truth, tracked, f"{tag}_tracked")
    sc(f"r {lock.A_STATUS:03x} {hexw(lock_mask)} {hexw(lock_mask)}")

    # Commit of the demapper's scale source alone
    sc("ncomark before_commit1")
    sc(f"w {lock.A_IRQ_STATUS:03x} {hexw(IRQ_COMMIT_DONE)}")
    sc(f"w {A_DM_SCALE:03x} {hexw(OVERRIDE_SCALE)}")
    sc(f"w {lock.A_DM_CTRL:03x} {hexw(lock.DM_DIFF | lock.DM_SCALE_OVR)}")
    sc(f"w {lock.A_CTRL:03x} {hexw(lock.CTRL_ENABLE | lock.CTRL_COMMIT)}")
    sc(f"ncohold {HOLD_WORDS} {hexw(lock_mask)} {hexw(lock_mask)} {hold} commit1_hold")
    sc(f"r {lock.A_STATUS:03x} 00000000 {hexw(STATUS_COMMIT_BUSY)}")
    sc(f"r {lock.A_IRQ_STATUS:03x} {hexw(IRQ_COMMIT_DONE)} {hexw(IRQ_COMMIT_DONE)}")
    sc(f"r {lock.A_DM_SCALE_RD:03x} {hexw(OVERRIDE_SCALE * 0x10001)} ffffffff")

    # Commit of a new CFO_FREQ, with the SNR scale selected again
    sc("ncomark before_commit2")
    sc(f"w {lock.A_IRQ_STATUS:03x} {hexw(IRQ_COMMIT_DONE)}")
    sc(f"w {lock.A_CFO_FREQ:03x} {hexw(second)}")
    sc(f"w {lock.A_DM_CTRL:03x} {hexw(lock.DM_DIFF)}")
    sc(f"w {lock.A_CTRL:03x} {hexw(lock.CTRL_ENABLE | lock.CTRL_COMMIT)}")
    sc(f"ncohold {HOLD_WORDS} {hexw(lock_mask)} {hexw(lock_mask)} {hold} commit2_hold")
    sc(f"r {lock.A_STATUS:03x} 00000000 {hexw(STATUS_COMMIT_BUSY)}")
    sc(f"r {lock.A_IRQ_STATUS:03x} {hexw(IRQ_COMMIT_DONE)} {hexw(IRQ_COMMIT_DONE)}")
    sc(f"r {lock.A_CFO_FREQ:03x} {hexw(second)} ffffffff")
    sc(f"w {lock.A_STATS_CTRL:03x} 00000001")
    sc(f"r {lock.A_LOSS_COUNT:03x} 00000000 ffffffff")

    # A host restart loads the preset, which the NCO holds until its first
    # gain-1 load, two averaging intervals after the CFO run bit rises
    sc(f"w {lock.A_CTRL:03x} {hexw(lock.CTRL_ENABLE | lock.CTRL_ACQ_RESTART)}")
    sc(f"wait {RESTART_READ_CLOCKS}")
    sc(f"field {lock.A_CFO_EST:03x} 0 32 1 {second} {second} {tag}_restart_preset")
    sc(f"pollrel {lock.A_STATUS:03x} {hexw(lock_mask)} {hexw(lock_mask)} {target} {tag}_relock")
    sc(f"wait {SETTLE_WORDS}")
    sc.freq_range(lock.A_CFO_EST, truth, tracked, f"{tag}_tracked_again")
    sc(f"w {lock.A_STATS_CTRL:03x} 00000001")
    sc(f"r {lock.A_LOSS_COUNT:03x} 00000000 ffffffff")
    sc("waitdone")


# -----------------------------------------------------------------------------
# Single SNR_EST reads on a clean link, one channel SNR per segment
# -----------------------------------------------------------------------------
# Channel SNRs of the segments, which put the demapper-input SNR of this link
# between 10 and 11 dB
CLEAN_SNR_LOW = 12.1
CLEAN_SNR_HIGH = 12.5
# Words of each segment ahead of the windows that its read holds, and words
# at each end of those windows whose symbols still reach the filter memory of
# the neighbouring segment
CLEAN_LEAD_WORDS = 112
CLEAN_EDGE_WORDS = 2
# Front-end gain preset of the link (0.75 in Q4.12), and the noiseless words
# over which the centre spike is scaled to put the points on the grid. A
# pure delay passes the signal at the level of the ADC back-off, which a
# spike of unit gain leaves at about half of the grid.
CLEAN_FE_GAIN = 0x0C00
CLEAN_PROBE_WORDS = 200
CLEAN_PROBE_SNR = 60.0


def noise_level(snr):
    """Amplitude of signal and noise at the ADC over that of the signal alone.

    The channel adds noise of SPS times the symbol-rate share per sample, and
    the ADC scales the sum to its back-off.
    """
    return math.sqrt(1 + top.SPS * 10 ** (-snr / 10))


class CleanCase:
    """A pure-delay bank, the timing NCO preset on the symbol instants,
    centre-spike taps on a launch along the axes and no carrier offset, with
    the phase search running on 100 kHz of linewidth. The channel SNR steps
    at the start of every segment.

    With signal set, the front-end gain is raised by the level that the noise
    of the first segment takes at the ADC, so that the signal itself lies on
    the grid at that SNR."""

    def __init__(self, out, tag, build, taps, words, seed, steps, signal=False):
        self.out = Path(out)
        self.tag = tag
        self.b = build
        self.taps = taps
        self.diff = True
        self.coef = ib_model.delay_bank(build)
        period, tr_phase, self.offset = top.timing_preset(build, 0.3)
        fe = ib_model.FeConfig.held(build)
        fe.agc_init = [CLEAN_FE_GAIN] * len(fe.agc_init)
        self.cfg = sm.ChainConfig(period=period, phase=tr_phase, diff=True, taps=sm.spike_taps(taps), fe=fe)
        self.scale_spike(seed)
        if signal:
            self.level_spike(seed)
            gain = int(round(CLEAN_FE_GAIN * noise_level(steps[0][1])))
            if gain >= 1 << 16:
                raise SystemExit(f"the front-end gain {gain:#x} does not fit its preset")
            fe.agc_init = [gain] * len(fe.agc_init)
        self.chan = acq.profile_channel(words, seed, steps[0][1], 0.0, 100e3, 0.0, 0.0, 0.3, 27.0, True,
                                        disp=0.0, backoff=top.BACKOFF[build.n], snr_steps=steps)
        self.fixed = sm.run_fixed(build, self.chan["adc"], self.coef, self.cfg, eq_taps=taps)
        top.write_adc(self.out / f"{tag}_adc.hex", self.chan["adc"])

    def scale_spike(self, seed):
        """Centre spike of each polarization that gives the points their grid level."""
        probe = acq.profile_channel(CLEAN_PROBE_WORDS, seed, CLEAN_PROBE_SNR, 0.0, 0.0, 0.0, 0.0, 0.3, 27.0, True,
                                    disp=0.0, backoff=top.BACKOFF[self.b.n])
        fixed = sm.run_fixed(self.b, probe["adc"], self.coef, self.cfg, eq_taps=self.taps)
        first = 4 * self.b.s
        power = np.mean(fixed["eq_re"][:, first:] ** 2 + fixed["eq_im"][:, first:] ** 2, axis=1)
        grid = np.mean(np.abs(probe["points"]) ** 2) * sm.SYM_UNIT**2
        centre = (self.taps - 1) // 2
        for p, row in enumerate((0, 3)):
            spike = int(round(sm.TAP_ONE * np.sqrt(grid / power[p])))
            if spike >= 1 << (sm.W_TAP - 1):
                raise SystemExit(f"the spike for the grid level, {spike}, does not fit the tap")
            self.cfg.taps[row, centre, 0] = spike

    def level_spike(self, seed):
        """Centre spike that puts the signal itself on the grid.

        The power of the noiseless symbols also holds the pulse that the
        spike does not filter, so the spike is scaled again by the level of
        the symbols along the transmitted points, with the best quadrant
        rotation per block.
        """
        probe = acq.profile_channel(CLEAN_PROBE_WORDS, seed, CLEAN_PROBE_SNR, 0.0, 0.0, 0.0, 0.0, 0.3, 27.0, True,
                                    disp=0.0, backoff=top.BACKOFF[self.b.n])
        fixed = sm.run_fixed(self.b, probe["adc"], self.coef, self.cfg, eq_taps=self.taps)
        cpr = fixed["cpr"]
        z = (cpr.re + 1j * cpr.im) / sm.SYM_UNIT
        delay = sm.CPR_H + sm.eq_delay(self.taps)
        k = (np.arange(z.shape[1]) - delay + self.offset) % probe["count"]
        points = probe["points"][k].T
        centre = (self.taps - 1) // 2
        for p, row in enumerate((0, 3)):
            along = 0.0
            grid = 0.0
            for start in range(4 * self.b.s, z.shape[1] - acq.TRUTH_BLOCK + 1, acq.TRUTH_BLOCK):
                part = slice(start, start + acq.TRUTH_BLOCK)
                along += max(np.vdot(points[p, part] * 1j**r, z[p, part]).real for r in range(4))
                grid += float(np.sum(np.abs(points[p, part]) ** 2))
            spike = int(round(self.cfg.taps[row, centre, 0] * grid / along))
            if spike >= 1 << (sm.W_TAP - 1):
                raise SystemExit(f"the spike for the signal level, {spike}, does not fit the tap")
            self.cfg.taps[row, centre, 0] = spike

    def reference(self, count):
        """Transmitted points and bits of each output stream symbol."""
        delay = sm.CPR_H + sm.eq_delay(self.taps)
        k = (np.arange(count) - delay + self.offset) % self.chan["count"]
        return self.chan["points"][k].T, self.chan["bits"][k]

    def regs(self, name):
        top.EQ_TAPS = self.taps
        writes = top.register_writes(self.b, self.coef, self.cfg, self.diff)
        assert writes[-1] == (top.A_CTRL, lock.CTRL_COMMIT)
        writes = writes[:-1] + [(lock.A_CFO_CTRL, lock.cfo_ctrl(preset=True, freeze=True)), (lock.A_CFO_FREQ, 0),
                                (lock.A_DM_CTRL, lock.DM_DIFF), (lock.A_LOCK_CFG, lock.lock_cfg()),
                                (top.A_CTRL, lock.CTRL_COMMIT)]
        with open(self.out / name, "w") as f:
            for addr, data in writes:
                f.write(f"{addr:03x} {hexw(data)}\n")

    def source(self, symbol):
        return int(self.fixed["source"][symbol])

    def demap_arrival(self, w):
        """ADC words played when demapper word w has entered the demapper."""
        s = self.b.s
        return self.source(w * s + s - 1) + DEMAP_INPUT_DELAY[top.N]


def scenario_clean(sc, n, segments, seed, wd=11, wt=9, wf=6, taps=15):
    """One read of SNR_EST at the end of each segment of constant channel SNR.

    Each read is taken from the sliding sums of A windows whose symbols all
    come from the words of its segment, and is set against the
    demapper-input SNR of exactly those symbols (section 4.4 of the demapper
    specification). At least 95 % of the reads, both polarizations counted,
    must lie within 0.5 dB of it. A read whose demapper-input SNR lies below
    10 dB in either polarization is outside the range of the requirement
    and is left out, and at most a quarter of them may be.
    """
    top.N = n
    b = ib_model.Build(n=n, wd=wd, wt=wt, wf=wf)
    s = b.s
    span = span_windows()
    length = CLEAN_LEAD_WORDS + WINDOW_WORDS * (span + 3)
    tail = (APPLY_WINDOWS + 2) * WINDOW_WORDS + DEMAP_INPUT_DELAY[n] + 40
    words = segments * length + tail
    rng = np.random.default_rng(seed)
    snrs = rng.uniform(CLEAN_SNR_LOW, CLEAN_SNR_HIGH, segments)
    steps = [(k * length, float(v)) for k, v in enumerate(snrs)]
    tag = "clean"
    case = CleanCase(sc.out, tag, b, taps, words + 8, seed, steps)
    case.regs(f"{tag}_regs.txt")
    cpr = case.fixed["cpr"]
    held = HeldWindows(case, cpr, span)
    sc.log["build"] = dict(n=n, wd=wd, wt=wt, wf=wf, taps=taps)
    sc.log["spike"] = [int(case.cfg.taps[0, (taps - 1) // 2, 0]), int(case.cfg.taps[3, (taps - 1) // 2, 0])]
    sc.log["sat"] = [int(v) for v in case.fixed["sat"]]
    sc.log["span_windows"] = span
    sc.log["segment_words"] = length
    sc.log["words"] = words

    sc(f"group {tag}")
    sc.start(tag)
    sc(f"playbg {words}")
    windows = cpr.re.shape[1] // (WINDOW_WORDS * s)
    window = 0
    left_out = []
    for k, snr in enumerate(snrs):
        first_word = k * length + CLEAN_EDGE_WORDS
        last_word = (k + 1) * length - CLEAN_EDGE_WORDS

        # Last window whose symbols all come before the end of the segment
        while window + 1 < windows and case.source((window + 2) * WINDOW_WORDS * s - 1) < last_word:
            window += 1
        if case.source((window + 1) * WINDOW_WORDS * s - 1) >= last_word:
            raise SystemExit(f"segment {k}: no window ends inside it")
        first_symbol = (window - span + 1) * WINDOW_WORDS * s
        last_symbol = (window + 1) * WINDOW_WORDS * s
        if first_symbol < 0 or case.source(first_symbol) < first_word:
            raise SystemExit(f"segment {k}: the sums of window {window} reach before the segment")
        truth = held_truth(case, cpr, held, window)
        name = f"{tag}_read{k}"
        sc.log[f"{name}.channel_snr_db"] = round(float(snr), 3)
        sc.log[f"{name}.window"] = window
        sc.log[f"{name}.held_windows"] = [int(window - held.first[window, p] + 1) for p in range(2)]
        sc.log[f"{name}.demapper_input_snr_db"] = [round(float(v), 3) for v in truth]
        if not all(SNR_LOW <= v <= SNR_HIGH for v in truth):
            left_out.append(k)
            continue
        read_line(sc, case, held, window, name, truth)
    sc.log["lock_events"] = [list(e) for e in held.events]
    sc.log["reads"] = segments - len(left_out)
    sc.log["left_out"] = left_out
    if 4 * len(left_out) > segments:
        raise SystemExit(f"{len(left_out)} of {segments} reads lie outside {SNR_LOW} to {SNR_HIGH} dB")
    sc(f"snrfrac {LEAST_PERMIL}")
    sc("waitdone")


# -----------------------------------------------------------------------------
# Single SNR_EST reads with the signal on the grid
# -----------------------------------------------------------------------------
# Channel SNR of each record of the clean link, which puts the demapper-input
# SNR between 10 and about 11.3 dB, the reads of each record and the reads
# that must lie inside the range of the requirement
GRID_SNRS = (12.2, 12.3, 12.4, 12.5, 12.6)
GRID_READS = 24
GRID_LEAST_READS = 60


def scenario_grid(sc, n, snrs, reads, seed_base):
    """Single reads of SNR_EST on the clean link with the signal on the grid.

    Each record runs at one channel SNR, with the front-end gain raised by
    the level that the noise takes at the ADC. The reads are A windows apart
    after the lead-in, so no two share a symbol, and each is set against the
    demapper-input SNR of exactly the symbols of its sliding sums (section
    4.4 of the demapper specification). At least 95 % of the reads of all
    records, both polarizations counted, must lie within 0.5 dB of it. A read
    whose demapper-input SNR lies below 10 dB in either polarization is
    outside the range of the requirement and is left out. At most a quarter
    of them may be, and at least GRID_LEAST_READS must remain.
    """
    top.N = n
    b = ib_model.Build(n=n)
    s = b.s
    taps = 15
    span = span_windows()
    first_window = LEAD_WINDOWS + span - 1
    last_window = first_window + (reads - 1) * span
    tail = (APPLY_WINDOWS + 2) * WINDOW_WORDS + DEMAP_INPUT_DELAY[n] + 40
    words = (last_window + 1) * WINDOW_WORDS + tail
    group = "grid"
    sc.log["n"] = n
    sc.log["span_windows"] = span
    sc.log["words_per_record"] = words
    sc(f"group {group}")
    kept = 0
    left_out = []
    for index, snr in enumerate(snrs):
        tag = f"{group}{index}"
        case = CleanCase(sc.out, tag, b, taps, words + 8, seed_base + index, [(0, snr)], signal=True)
        case.regs(f"{tag}_regs.txt")
        cpr = case.fixed["cpr"]
        held = HeldWindows(case, cpr, span)
        sc.log[f"{tag}.channel_snr_db"] = snr
        sc.log[f"{tag}.lock_events"] = [list(e) for e in held.events]
        sc.log[f"{tag}.fe_gain"] = int(case.cfg.fe.agc_init[0])
        sc.log[f"{tag}.spike"] = [int(case.cfg.taps[0, (taps - 1) // 2, 0]), int(case.cfg.taps[3, (taps - 1) // 2, 0])]
        sc.log[f"{tag}.sat"] = [int(v) for v in case.fixed["sat"]]

        sc.start(tag)
        sc(f"playbg {words}")
        for k in range(reads):
            window = first_window + k * span
            last_symbol = (window + 1) * WINDOW_WORDS * s
            if last_symbol > cpr.re.shape[1]:
                raise SystemExit(f"{tag}: the model output ends at symbol {cpr.re.shape[1]}, {last_symbol} needed")
            truth = held_truth(case, cpr, held, window)
            name = f"{tag}_read{k}"
            sc.log[f"{name}.demapper_input_snr_db"] = [round(float(v), 3) for v in truth]
            if held.short(window):
                sc.log[f"{name}.held_windows"] = [int(window - held.first[window, p] + 1) for p in range(2)]
            if not all(SNR_LOW <= v <= SNR_HIGH for v in truth):
                left_out.append(name)
                continue
            kept += 1
            read_line(sc, case, held, window, name, truth)
        sc("waitdone")
    sc.log["reads"] = kept
    sc.log["left_out"] = left_out
    if 4 * len(left_out) > len(snrs) * reads or kept < GRID_LEAST_READS:
        raise SystemExit(f"{len(left_out)} of {len(snrs) * reads} reads lie outside {SNR_LOW} to {SNR_HIGH} dB, "
                         f"{kept} kept")
    sc(f"snrfrac {LEAST_PERMIL}")


SCENARIOS = {
    "single": lambda sc: scenario_single(sc, 64, 20, 200),
    "singlelong": lambda sc: scenario_single(sc, 64, 60, 200),
    "single448": lambda sc: scenario_single(sc, 448, 20, 300),
    "cfopreset": scenario_cfopreset,
    "clean": lambda sc: scenario_clean(sc, 64, 60, 400),
    "cleanwide": lambda sc: scenario_clean(sc, 64, 40, 410, wd=14, wt=12, wf=8, taps=21),
    "clean448": lambda sc: scenario_clean(sc, 448, 40, 420),
    "grid": lambda sc: scenario_grid(sc, 64, GRID_SNRS, GRID_READS, 430),
}


def main():
    parser = argparse.ArgumentParser(description="single SNR reads and CFO preset stimulus")
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("out")
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    sc = lock.Script(out)
    SCENARIOS[args.scenario](sc)
    sc.write()


if __name__ == "__main__":
    main()
