# =============================================================================
# ib_carrier_model.py : frequency loop, SNR estimate, LLR scale and lock
# =============================================================================
"""Floating-point models of the adaptive carrier and lock functions.

Words are counted per unit, valid words only. Frequencies are in turns per
symbol and SNRs in dB. The models follow the unit and interface
specifications in their timing (intervals, windows, update and application
words), and use real arithmetic where the design rounds, so they are held to
the design by tolerances.
"""

import math
import sys
from pathlib import Path

import numpy as np

import ib_sym_model as sm

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tests" / "demap_common"))
import snr_model  # noqa: E402

NPOL = 2
BAUD = 60e9
AVG_MIN = 5
PAIR_FLOOR = 6144           # pairs of both polarizations in the shortest interval
SEGMENT = 28                # symbols per phase-search segment
KEEP_LIMIT = 96             # per difference, 1/2048 turn
PHASE_UNIT = 2048
FREQ_LIMIT = 0.125          # NCO sums saturate here, turns per symbol
FINE_BLANK = 2              # load word and the word after it
SNR_WINDOW_WORDS = 16
SNR_AVG_SYMBOLS = 12544     # sliding sums of SNR_EST and the scale, per polarization
SCALE_ONE = 4096
SCALE_MAX = 65535
GUARD_HZ = 53e9             # load guard, over sqrt(pairs of one polarization)
GUARD_WAIT = 8              # refused loads before the combined estimate loads


def hz(turns):
    return turns * BAUD


def turns(freq_hz):
    return freq_hz / BAUD


def q32(value):
    """Signed Q0.32 register value of a frequency in turns per symbol."""
    return int(round(value * 2**32)) & 0xFFFFFFFF


def q88(db):
    return int(math.floor(db * 256 + 0.5))


# -----------------------------------------------------------------------------
# Frequency estimator and loop
# -----------------------------------------------------------------------------
def pair_sums(y):
    """Fourth power of the pair products of one word, summed per polarization.

    y is (NPOL, S) complex in grid units. Pair j takes lanes 2j + 1 and 2j.
    """
    z = y[:, 1::2] * np.conj(y[:, 0::2])
    return np.sum(z**4, axis=-1)


def guard_gap(ex, ey):
    """Difference of two estimates modulo the estimator range of 1/4 turn."""
    return (ex - ey + 0.125) % 0.25 - 0.125


def estimate(total):
    """Quarter of the angle of a fourth-power sum, turns per symbol."""
    if total == 0:
        return 0.0
    return math.atan2(total.imag, total.real) / (2 * math.pi) / 4


def avg_floor(s):
    """AVG_MIN of a build: the smallest AVG of 5 or more whose interval holds
    PAIR_FLOOR pairs over both polarizations."""
    avg = AVG_MIN
    while s * 2**avg < PAIR_FLOOR:
        avg += 1
    return avg


class FrequencyLoop:
    """ib_cfo estimator, modes and NCO frequency, word by word.

    A start (the first word with run, the CFO run bit, high while armed)
    restarts the estimator and sets mode load. The reset, a sequencer
    restart, a singularity pulse and a word with run low arm it. A sequencer
    restart returns the NCO to its preset, unless a loss of lock came before
    it, which keeps the frequency. A commit changes the preset for the next
    sequencer restart and nothing else.

    The gain-1 load is taken at an update word only when the estimates of the
    two polarizations agree within GUARD_HZ / sqrt(pairs) modulo 1/4 turn, or
    after GUARD_WAIT refusals. Otherwise the load stays pending. With keep set
    (the caller drives it from the phase-search reports) and fine not 0 the
    load is skipped and the loop tracks the NCO as it is. With gear set and
    gain of 2 or more the tracking shift after a load is the bit length of
    the update count until it reaches gain or keep is set.

    With fine set, the phase-search term adds advance / S / 2^fine to the
    frequency for every phase report of a word that the NCO derotated after
    its last load (and not the load word or the word after it). The caller
    delivers the reports with the loop delay.
    """

    HOLD, LOAD, TRACK = "hold", "load", "track"

    def __init__(self, avg=4, gain=4, preset=False, freq=0.0, fine=0, s=28, gear=False):
        self.length = 2 ** max(avg, avg_floor(s))
        self.gain = gain
        self.preset = preset
        self.preset_freq = freq
        self.fine = fine
        self.s = s
        self.gear = gear
        self.reset()

    def reset(self):
        self.mode = self.HOLD
        self.freq = self.preset_freq if self.preset else 0.0
        self.start_interval()
        self.est = [0.0, 0.0]
        self.history = []
        self.words = 0
        self.fine_from = 0
        self.fine_pending = 0.0
        self.fine_on = False
        self.armed = True
        self.loss = False
        self.keep = False
        self.gear_count = None
        self.loads = []
        self.nseg = self.s // SEGMENT
        self.block = 1
        while self.nseg * self.block < 64:
            self.block *= 2
        self.last_diff = np.zeros(NPOL, dtype=np.int64)
        self.keep_clear()

    def keep_clear(self):
        """Keep level cleared and the partial block dropped."""
        self.keep = False
        self.keep_sum_c = 0
        self.keep_sum_a = 0
        self.keep_words = 0

    def start_interval(self):
        self.interval = 0
        self.position = 0
        self.acc = np.zeros(NPOL, dtype=complex)
        self.ready = None          # E(k) of the interval that ended last
        self.target = None         # (interval of application, value)
        self.refused = 0

    def restart(self, nco=False):
        """Sequencer restart with nco, else a singularity pulse. Both hold and
        arm the start."""
        if nco:
            if not self.loss:
                self.freq = self.preset_freq if self.preset else 0.0
            self.fine_from = self.words + FINE_BLANK
            self.loss = False
            self.start_interval()
            self.keep_clear()
        self.mode = self.HOLD
        self.armed = True
        self.fine_pending = 0.0

    def lock_loss(self):
        """Loss of lock: the next sequencer restart keeps the NCO."""
        self.loss = True

    def commit(self, preset, freq):
        """Commit of CFO_CTRL.PRESET and CFO_FREQ: used at the next sequencer
        restart, the NCO and the loop are left as they are."""
        self.preset = preset
        self.preset_freq = freq

    def phase_report(self, word, advance, diffs=None):
        """Phase advance of word (turns over its S symbols, mean of both
        polarizations), and its segment differences (NPOL, NSEG) in 1/2048
        turn for the keep decision. Without diffs every segment takes an
        equal share of the advance, as a phase search that tracks reports."""
        if diffs is None:
            share = int(round(advance * PHASE_UNIT / self.nseg))
            diffs = np.full((NPOL, self.nseg), share, dtype=np.int64)
        self.keep_report(word, np.asarray(diffs, dtype=np.int64))
        if not self.fine_on:
            self.fine_pending = 0.0
        elif word >= self.fine_from:
            step = advance / self.s / 2**self.fine
            self.fine_pending = min(max(self.fine_pending + step, -FREQ_LIMIT), FREQ_LIMIT)

    def keep_report(self, word, diffs):
        """Keep decision on one report (ib_cfo, section 4.6)."""
        diffs = (diffs + PHASE_UNIT // 2) % PHASE_UNIT - PHASE_UNIT // 2
        before = np.concatenate([self.last_diff[:, None], diffs[:, :-1]], axis=1)
        self.last_diff = diffs[:, -1].copy()
        if word < self.fine_from:
            return
        bend = (diffs - before + PHASE_UNIT // 2) % PHASE_UNIT - PHASE_UNIT // 2
        self.keep_sum_c += int(np.sum(np.minimum(np.abs(bend), 511)))
        self.keep_sum_a += int(np.sum(diffs))
        self.keep_words += 1
        if self.keep_words == self.block:
            limit = KEEP_LIMIT * 2 * self.nseg * self.block
            self.keep = self.keep_sum_c <= limit and abs(self.keep_sum_a) <= limit
            self.keep_sum_c = 0
            self.keep_sum_a = 0
            self.keep_words = 0

    def tracking_shift(self):
        """Shift of one tracking update, counting the gear."""
        if self.gear_count is None:
            return self.gain
        self.gear_count += 1
        shift = self.gear_count.bit_length()
        if shift >= self.gain or (self.keep and self.fine):
            self.gear_count = None
            return self.gain
        return shift

    def word(self, y, freeze=False, run=True):
        """One valid word of CFO input symbols; returns the frequency it used."""
        if not run:
            self.armed = True
        elif self.armed:
            self.armed = False
            self.mode = self.LOAD
            self.gear_count = None
            self.start_interval()
            self.keep_clear()
            self.fine_from = self.words + FINE_BLANK
        if self.position == 0 and self.target is not None and self.target[0] == self.interval:
            if self.target[2]:
                self.freq = min(max(self.freq + self.target[1], -FREQ_LIMIT), FREQ_LIMIT)
            else:
                self.freq = self.target[1]
                self.fine_from = self.words + FINE_BLANK
                self.fine_pending = 0.0
                self.keep_clear()
            self.target = None
        elif self.fine_on and self.fine_pending != 0.0:
            self.freq = min(max(self.freq + self.fine_pending, -FREQ_LIMIT), FREQ_LIMIT)
            self.fine_pending = 0.0
        used = self.freq
        self.words += 1
        self.fine_on = self.fine > 0 and self.mode == self.TRACK and not freeze and run

        self.acc += pair_sums(y)
        self.position += 1
        if self.position < self.length:
            return used

        # Last word of an interval: it is the update word of the previous estimate
        if self.ready is not None and not freeze and run:
            limit = turns(GUARD_HZ) / math.sqrt(self.s // 2 * self.length)
            agree = abs(guard_gap(self.est[0], self.est[1])) <= limit
            if self.mode == self.LOAD and self.keep and self.fine:
                self.mode = self.TRACK
                self.loads.append((self.words - 1, None))
            elif self.mode == self.LOAD and (agree or self.refused == GUARD_WAIT):
                self.target = (self.interval + 1, self.ready, False)
                self.mode = self.TRACK
                self.gear_count = 0 if self.gear and self.gain >= 2 else None
                self.loads.append((self.words - 1, self.ready))
            elif self.mode == self.LOAD:
                self.refused += 1
            elif self.mode == self.TRACK:
                step = (self.ready - self.freq) / 2**self.tracking_shift()
                self.target = (self.interval + 1, step, True)
        self.est = [estimate(self.acc[p]) for p in range(NPOL)]
        self.ready = estimate(self.acc.sum())
        self.history.append((self.interval, self.ready, list(self.est)))
        self.acc[:] = 0
        self.interval += 1
        self.position = 0
        return used


def fine_loop(shift, delay):
    """Pole radius, phase margin (degrees) and gain margin (dB) of the
    phase-search term alone, e(w + 1) = e(w) - 2^-shift e(w - delay)."""
    g = 2.0**-shift
    poly = np.zeros(delay + 2)
    poly[0], poly[1] = 1.0, -1.0
    poly[-1] += g
    radius = float(np.max(np.abs(np.roots(poly))))
    w = np.linspace(1e-6, math.pi, 200001)
    z = np.exp(1j * w)
    open_loop = g * z**(-delay) / (z - 1)
    cross = int(np.argmin(np.abs(np.abs(open_loop) - 1)))
    phase_margin = 180.0 + math.degrees(np.angle(open_loop[cross]))
    phase = np.unwrap(np.angle(open_loop))
    turn = int(np.argmin(np.abs(phase + math.pi)))
    gain_margin = -20 * math.log10(abs(open_loop[turn]))
    return radius, phase_margin, gain_margin


def estimator_sigma_hz(pairs, snr_db):
    """Standard deviation of one estimate as the specification states it."""
    per_pair = np.interp(snr_db, [12.0, 16.0], [17e9, 11e9])
    return per_pair / math.sqrt(pairs)


# -----------------------------------------------------------------------------
# NCO and derotation, integer as specified
# -----------------------------------------------------------------------------
def nco_phases(word_freqs, s):
    """Q0.32 phase of every symbol for the frequency code of each word."""
    theta = 0
    out = np.zeros(len(word_freqs) * s, dtype=np.int64)
    k = np.arange(s, dtype=np.int64)
    for w, code in enumerate(word_freqs):
        code = int(code) & 0xFFFFFFFF
        out[w * s:(w + 1) * s] = (theta + k * code) & 0xFFFFFFFF
        theta = (theta + s * code) & 0xFFFFFFFF
    return out


def derotate(re, im, phases):
    """ib_cfo derotation of streams (NPOL, J) by per-symbol phases."""
    m = ((phases + (1 << 21)) >> 22) & 1023
    q = m >> 8
    a = m & 255
    t_a = sm.CFO_TABLE[a]
    t_b = sm.CFO_TABLE[256 - a]
    cos = np.select([q == 0, q == 1, q == 2, q == 3], [t_b, -t_a, -t_b, t_a])
    sin = np.select([q == 0, q == 1, q == 2, q == 3], [t_a, t_b, -t_a, -t_b])
    yr, _ = sm.sat(sm.rs(re * cos + im * sin, sm.CFO_SHIFT), sm.W_SYM)
    yi, _ = sm.sat(sm.rs(im * cos - re * sin, sm.CFO_SHIFT), sm.W_SYM)
    return yr, yi


# -----------------------------------------------------------------------------
# SNR estimate and LLR scale
# -----------------------------------------------------------------------------
def decide(v):
    """Nearest 16-QAM level of components in grid units."""
    return np.select([v >= 2, v >= 0, v >= -2], [3.0, 1.0, -1.0], -3.0)


# Bias table of the demapper (ib_demap, section 4.4): index, level term and
# the CR and CF entries, from the integer demapper model
BIAS_BASE = snr_model.CORR_BASE
BIAS_STEP = snr_model.CORR_STEP
BIAS_SIZE = snr_model.CORR_SIZE
LEVEL_REF = snr_model.LEVEL_REF
LEVEL_LOW_SHIFT = snr_model.LEVEL_LOW_SHIFT
BIAS_CR = np.array(snr_model.CR)
BIAS_CF = np.array(snr_model.CF)


def snr_avg_windows(s):
    """Windows in the sliding sums of SNR_EST and the scale: 28, 7 and 4 at N = 64, 256, 448."""
    return -(-SNR_AVG_SYMBOLS // (SNR_WINDOW_WORDS * s))


class SnrEstimator:
    """Windows of 16 words at the demapper input, per polarization.

    snr holds the estimate of each window, which the lock detector takes: the
    uncorrected value less the bias of its step of the table, whose index is
    the logarithm difference with the level term. raw holds the
    uncorrected value. avg holds SNR_EST at each window end, formed in the
    same way from the sums over the last windows that hold SNR_AVG_SYMBOLS
    symbols (fewer after reset), and scale the SNR scale from those sums
    times the factor of their step. restart() empties the sums of the given
    polarizations, as a start or a loss of lock does, and a window ended with
    stale set stays out of them. Sums that hold no window give 0 dB and the
    scale 1.0.
    """

    def __init__(self):
        self.esum = np.zeros(NPOL)
        self.psum = np.zeros(NPOL)
        self.csum = np.zeros(NPOL)
        self.position = 0
        self.window = 0
        self.history = []          # per window, (esum, psum, csum)
        self.kept = []             # per window, entered the sliding sums
        self.since = [0] * NPOL    # first window after the last restart
        self.snr = []              # per window, (NPOL,) dB
        self.raw = []              # per window, (NPOL,) dB, uncorrected
        self.avg = []              # per window, (NPOL,) dB, SNR_EST
        self.scale = []            # per window, (NPOL,) Q4.12

    @staticmethod
    def corrected(psum, esum, csum):
        """Corrected estimate in dB and the factor of its step, per polarization."""
        with np.errstate(divide="ignore", invalid="ignore"):
            raw = np.where(esum > 0, 10 * np.log10(psum / esum), 127.996)
            level = 2 * 4096 * np.log2(csum / psum) - LEVEL_REF
            level = np.where(level >= 0, level, level / (1 << LEVEL_LOW_SHIFT))
            step = np.where(esum > 0, np.floor((4096 * np.log2(psum / esum) + level - BIAS_BASE) / BIAS_STEP),
                            BIAS_SIZE - 1)
        step = np.clip(np.nan_to_num(step, nan=0.0), 0, BIAS_SIZE - 1).astype(np.int64)
        snr = np.where(esum > 0, raw - BIAS_CR[step] / 256.0, raw)
        return raw, snr, BIAS_CF[step] / 32768.0

    def restart(self, pols=range(NPOL)):
        for p in pols:
            self.since[p] = len(self.history)

    def word(self, x, stale=False):
        """x (NPOL, S) complex symbols in grid units; True when a window ends."""
        d = decide(x.real) + 1j * decide(x.imag)
        self.esum += np.sum(np.abs(x - d) ** 2, axis=-1)
        self.psum += np.sum(np.abs(d) ** 2, axis=-1)
        self.csum += np.sum(x.real * d.real + x.imag * d.imag, axis=-1)
        self.position += 1
        if self.position < SNR_WINDOW_WORDS:
            return False
        k = SNR_WINDOW_WORDS * x.shape[-1]
        count = snr_avg_windows(x.shape[-1])
        raw, snr, _ = self.corrected(self.psum, self.esum, self.csum)
        self.history.append((self.esum.copy(), self.psum.copy(), self.csum.copy()))
        self.kept.append(not stale)
        esum = np.zeros(NPOL)
        psum = np.zeros(NPOL)
        csum = np.zeros(NPOL)
        held = np.zeros(NPOL)
        for p in range(NPOL):
            last = [w for w in range(self.since[p], len(self.history)) if self.kept[w]][-count:]
            esum[p] = sum(self.history[w][0][p] for w in last)
            psum[p] = sum(self.history[w][1][p] for w in last)
            csum[p] = sum(self.history[w][2][p] for w in last)
            held[p] = len(last)
        _, avg, factor = self.corrected(psum, esum, csum)
        with np.errstate(divide="ignore", invalid="ignore"):
            scale = np.where(esum > 0, 2.0 * k * held / esum * SCALE_ONE, SCALE_MAX)
        scale = np.minimum(np.round(scale), SCALE_MAX) * factor
        avg = np.where(held > 0, avg, 0.0)
        scale = np.where(held > 0, scale, SCALE_ONE)
        self.raw.append(raw)
        self.snr.append(snr)
        self.avg.append(avg)
        self.scale.append(np.minimum(np.round(scale), SCALE_MAX).astype(np.int64))
        self.esum[:] = 0
        self.psum[:] = 0
        self.csum[:] = 0
        self.position = 0
        self.window += 1
        return True

    def scale_of_word(self, word):
        """SNR scale of each polarization used by a word (words from reset)."""
        source = word // SNR_WINDOW_WORDS - 2
        if source < 0:
            return np.full(NPOL, SCALE_ONE, dtype=np.int64)
        return self.scale[source]


# -----------------------------------------------------------------------------
# Lock
# -----------------------------------------------------------------------------
class LockDetector:
    """Lock per polarization from the window estimates."""

    def __init__(self, threshold_db=12.0, windows=8, auto_reacq=False):
        self.threshold = q88(threshold_db)
        self.windows = max(1, windows)
        self.auto_reacq = auto_reacq
        self.reset()
        self.loss_count = 0
        self.events = []

    def reset(self):
        self.locked = [False] * NPOL
        self.above = [0] * NPOL
        self.below = [0] * NPOL

    def window(self, index, snr_db, overflow=False):
        """One window estimate; returns True when acquisition is to restart."""
        if overflow:
            lost = [p for p in range(NPOL) if self.locked[p]]
            self.reset()
            return self.lose(index, lost)
        lost = []
        for p in range(NPOL):
            above = q88(snr_db[p]) >= self.threshold
            self.above[p] = self.above[p] + 1 if above else 0
            self.below[p] = 0 if above else self.below[p] + 1
            if not self.locked[p] and self.above[p] >= self.windows:
                self.locked[p] = True
                self.events.append((index, "lock", p))
            elif self.locked[p] and self.below[p] >= self.windows:
                self.locked[p] = False
                lost.append(p)
        return self.lose(index, lost)

    def lose(self, index, lost):
        for p in lost:
            self.loss_count += 1
            self.events.append((index, "loss", p))
        if lost and self.auto_reacq:
            self.reset()
            return True
        return False


def windows_to_lock(snr_windows, threshold_db=12.0, windows=8):
    """Index of the window after which both polarizations are locked, or None."""
    detector = LockDetector(threshold_db, windows)
    for index, snr in enumerate(snr_windows):
        detector.window(index, snr)
        if all(detector.locked):
            return index
    return None
