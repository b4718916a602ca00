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

import gen as top  # noqa: E402
import ib_carrier_model as cm  # noqa: E402
import ib_model  # noqa: E402
import ib_sym_model as sm  # noqa: E402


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


def decided_power(cpr, s, first_word, words):
    """Mean decided power per symbol, squared grid units, per polarization."""
    part = slice(first_word * s, (first_word + words) * s)
    dr = decide(cpr.re[:, part])
    di = decide(cpr.im[:, part])
    return (np.sum(dr * dr + di * di, axis=1) / (sm.SYM_UNIT**2 * words * s)).tolist()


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
    estimate.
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
        windows = [first_window + k * stride for k in range(reads)]
        first_symbol = (windows[0] - span + 1) * WINDOW_WORDS * s
        last_symbol = (windows[-1] + 1) * WINDOW_WORDS * s
        if last_symbol > cpr.re.shape[1]:
            raise SystemExit(f"{tag}: the model output ends at symbol {cpr.re.shape[1]}, {last_symbol} needed")
        truth = acq.block_truth(case, cpr, first_symbol, last_symbol)
        sc.log[f"{tag}.channel_snr_db"] = snr
        sc.log[f"{tag}.demapper_input_snr_db"] = [round(float(v), 2) for v in truth]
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
            span_first = (n_read - span + 1) * WINDOW_WORDS
            deliver = case.demap_arrival((n_read + 1) * WINDOW_WORDS - 1) + ESTIMATE_CLOCKS
            scale_word = case.demap_arrival((n_read + APPLY_WINDOWS) * WINDOW_WORDS) + SCALE_READ_OFFSET
            power = decided_power(cpr, s, span_first, span * WINDOW_WORDS)
            name = f"{tag}_read{k}"
            sc(f"waitw {deliver + SNAP_OFFSET}")
            sc(f"snrone {name} {lo[0]} {hi[0]} {lo[1]} {hi[1]}")
            sc(f"waitw {scale_word}")
            sc(f"scaleone {name} {power[0]:.6f} {power[1]:.6f} {SCALE_TOLERANCE_MDB}")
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


SCENARIOS = {
    "single": lambda sc: scenario_single(sc, 64, 20, 200),
    "singlelong": lambda sc: scenario_single(sc, 64, 60, 200),
    "single448": lambda sc: scenario_single(sc, 448, 20, 300),
    "cfopreset": scenario_cfopreset,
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
