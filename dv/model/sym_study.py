#!/usr/bin/env python3
# =============================================================================
# sym_study.py : chain penalty against each word length, ADC to LLR
# =============================================================================

import argparse
import math
import os
import sys
from contextlib import contextmanager
from dataclasses import dataclass
from multiprocessing import Pool

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "dv", "tests", "top_common"))

import gen as top  # noqa: E402
import ib_eq_adapt_model as em  # noqa: E402
import ib_model as model  # noqa: E402
import ib_sym_model as sm  # noqa: E402

# -----------------------------------------------------------------------------
# Operating point
# -----------------------------------------------------------------------------
N = 64
EQ_TAPS = 15
WORDS = 760
SEEDS = 6
SKIP_WORDS = 6
TARGET_BER = 1e-3
BAUD = 60e9
CHANNEL = dict(disp=400.0, theta=35.0, phi=25.0, phase=0.3, cfo=30e6, linewidth=100e3,
               carrier_deg=27.0)
BANK_SCALE = 0.9
ROTATION_BLOCK = 256
SLOPE_STEP_DB = 0.5
BUDGET_DB = 0.02
TARGET = "make sym-study"

# Lock threshold of LOCK_CFG, as a demapper-input SNR, where the LLR scale is
# smallest relative to its operand step
LOCK_SNR_DB = 12.0
LOCK_FRACTIONS = (0, 1, 2, 3, 12)

# The stored tap row is noisy from draw to draw, so it takes many more draws
# and is chosen only with two standard errors inside the budget
TAP_SEEDS = 120

# An LLR step of the port is half a natural-log unit
LLR_SHIFTS = tuple(sm.LLR_SHIFT + k for k in (-2, -1, 0, 1, 2))

# Equalizer adapting at the reset values of EQ_CTRL, EQ_SWITCH and EQ_SING: in
# RDE from the trained taps, or acquiring from the polarization start on
# longer draws. The acquisition switches to RDE after 256 CMA words, as the
# chain tests do, so that RDE runs inside the draw.
EQ_RESET = dict(mu_cma=9, mu_rde=11, sing_k=4, sing_thr=0x2000, sep_thr=0x1000, switch_words=2048,
                switch_err=0x0100)
TRACK_CFG = dict(EQ_RESET, load_taps=1, mode=2)
ACQUIRE_CFG = dict(EQ_RESET, est=1, switch_words=256)
ACQUIRE_WORDS = 1600
ACQUIRE_SKIP = 1000


# -----------------------------------------------------------------------------
# Widths
# -----------------------------------------------------------------------------
def signed_width(values):
    """Two's complement width that holds every value."""
    v = np.asarray(values, dtype=np.int64)
    return max(int(v.max()).bit_length(), int(-v.min() - 1).bit_length()) + 1


def built_widths():
    """Widths the models carry, which are those of the packages."""
    build = model.Build()
    return dict(w_adc=model.W_ADC, wd=build.wd, wt=build.wt, wf=build.wf, we=model.WE,
                coef=signed_width(sm.TR_COEF), interp=sm.W_INTERP, w_tap=sm.W_TAP_OP, store=sm.W_TAP,
                w_sym=sm.W_SYM, cfo=signed_width(sm.CFO_TABLE), phasor=sm.CPR_PHASOR_BITS,
                dist=sm.CPR_DIST_BITS, derot=sm.CPR_DEROT_BITS, w_llr=sm.W_LLR, scale=sm.SCALE_OP_FRAC)


BUILT = built_widths()


@dataclass
class Row:
    key: str
    stage: str
    name: str
    measure: str
    sweep: tuple
    adaptive: bool = False
    lock: bool = False

    @property
    def values(self):
        """The sweep with the built width, where the model can build each value."""
        built = BUILT[self.key]
        values = set(self.sweep) | {built}
        if self.key in NARROW_ONLY:
            values = {v for v in values if v <= SOURCE.get(self.key, built)}
        return tuple(sorted(values))


# Widths that the models can only narrow: the tables have no bits below their
# source, the symbol keeps its scale and the stored tap sets the operand's range
NARROW_ONLY = ("coef", "cfo", "w_sym", "store")

# The Farrow coefficients and the CFO phasor are rounded from wider source
# tables, the 12-fraction-bit fit and the 12-bit sine, so they sweep up to those
SOURCE = dict(coef=signed_width(sm.TR_FIT), cfo=signed_width(sm.CFO_SINE))

SNR = "symbol SNR"
GMI = "GMI"
ROWS = (
    Row("w_adc", "ADC sample", "W_ADC", SNR, (4, 5, 6, 7, 8, 10)),
    Row("wd", "Front end and FFT data", "WD", SNR, (8, 9, 10, 11, 12, 14)),
    Row("wt", "FFT twiddle", "WT", SNR, (6, 7, 8, 9, 10, 12)),
    Row("wf", "CDC coefficient", "WF", SNR, (4, 5, 6, 7, 8)),
    Row("we", "CDC output", "WE", SNR, (8, 9, 10, 11, 12)),
    Row("coef", "Interpolator coefficient", "coefficient", SNR, (9, 10, 11, 12, 13, 14)),
    Row("interp", "Interpolator output", "W_INTERP", SNR, (6, 7, 8, 9, 10, 11, 12, 13)),
    Row("w_tap", "Equalizer filter operand", "W_TAP", SNR, (8, 9, 10, 11, 12, 14, 16)),
    Row("w_sym", "Equalizer, CFO, CPR symbol", "W_SYM", SNR, (8, 9, 10, 11, 12)),
    Row("cfo", "CFO derotation phasor", "phasor (C, S)", SNR, (7, 8, 9, 10, 11, 12, 13)),
    Row("phasor", "CPR test phasor", "W_TEST", SNR, (6, 7, 8, 9, 10)),
    Row("dist", "CPR clipped distance", "W_DIST", SNR, (3, 4, 5, 6)),
    Row("derot", "CPR derotation phasor", "W_DEROT", SNR, (6, 7, 8, 9, 10, 12, 14)),
    Row("w_llr", "Demapper LLR", "W_LLR", GMI, (3, 4, 5, 6, 7, 8)),
    Row("scale", "LLR scale operand", "scale fraction", GMI, (0, 1, 2, 3, 4, 6, 8, 12)),
    Row("scale", "LLR scale operand, lock threshold", "scale fraction", GMI, LOCK_FRACTIONS, lock=True),
    Row("w_tap", "Equalizer filter operand, adapting", "W_TAP", SNR, (8, 9, 10, 11, 12, 16), True),
    Row("store", "Equalizer stored tap, acquiring", "W_TAP (stored)", SNR, (12, 14, 15, 16), True),
    Row("w_sym", "Equalizer symbol, adapting", "W_SYM", SNR, (8, 9, 10, 11, 12), True),
)

# Widths that the requirements fix, and floors set outside this chain: W_SYM by
# the grid unit of at least 64 that the phase search needs, W_LLR by the port.
# The CDC output floor comes from the CDC's own study at N = 448.
FIXED = dict(w_adc=BUILT["w_adc"], wd=BUILT["wd"], wt=BUILT["wt"], wf=BUILT["wf"])
FLOORS = dict(w_sym=BUILT["w_sym"] - (int(math.log2(sm.SYM_UNIT)) - 6), w_llr=BUILT["w_llr"])

# Rows measured against a float chain that starts ahead of the quantity swept:
# the ADC row from the unrounded samples, the coefficient row from the unrounded
# response
REFERENCE = dict(w_adc="analog", wf="response", store="acquire")

# Built widths held above the study's choice for a reason outside this chain
HELD = dict(dist="phase search accuracy bound (make test-cpr_n64)")


# -----------------------------------------------------------------------------
# Front end and interpolator at other widths
# -----------------------------------------------------------------------------
def farrow(x, mu, coef, in_exp, out_width):
    """Interpolants as the model forms them, with another coefficient table,
    an input 2^in_exp times the package scale and an output of out_width bits.

    The output keeps the range of the CDC output and drops low bits, so
    the output is 2^(out_width - W_INTERP) times the package scale when wider
    and on the package scale otherwise.
    """
    x = np.asarray(x, dtype=np.int64)
    even = x[..., :8] + x[..., 15:7:-1]
    odd = x[..., :8] - x[..., 15:7:-1]
    v = [sm.rs((even if p % 2 == 0 else odd) @ coef[p], sm.TR_FIT_FRAC - sm.TR_FRAC_V)
         for p in range(4)]
    m = np.asarray(mu, dtype=np.int64) - 128
    a = v[3]
    for p in (2, 1, 0):
        a = sm.rs(a * m, 8) + v[p]
    out_exp = out_width - BUILT["interp"]
    y, hit = sm.sat(sm.rs(a, sm.TR_FRAC_V + in_exp + BUILT["we"] - out_width), out_width)
    return (y << -out_exp if out_exp < 0 else y), hit


def narrow_table(table, width, built):
    """Constants rounded to width bits on the same scale."""
    drop = built - width
    assert drop >= 0
    return sm.rs(table, drop) << drop if drop else np.asarray(table, dtype=np.int64)


def coef_table(width):
    """Farrow coefficients of width bits, on the scale of the 12-bit fit."""
    return narrow_table(sm.TR_FIT, width, SOURCE["coef"])


def cfo_table(width):
    """CFO phasor table of width bits, on the scale of the 12-bit sine."""
    return narrow_table(sm.CFO_SINE, width, SOURCE["cfo"])


@contextmanager
def patched(module, **values):
    saved = {name: getattr(module, name) for name in values}
    for name, value in values.items():
        setattr(module, name, value)
    try:
        yield
    finally:
        for name, value in saved.items():
            setattr(module, name, value)


def adc_codes(lanes, scale, bits):
    """ADC codes of bits bits at the back-off of the channel's own codes."""
    full_scale = 2 ** (bits - 1)
    codes = np.round(lanes * scale * 2 ** (bits - model.W_ADC))
    return np.clip(codes, -full_scale, full_scale - 1).astype(np.int64)


# -----------------------------------------------------------------------------
# Records
# -----------------------------------------------------------------------------
class Record:
    """One channel draw with its trained taps and the chain at any widths."""

    def __init__(self, seed, snr, words=WORDS, skip=SKIP_WORDS):
        b = model.Build(n=N)
        self.skip = skip
        self.b = b
        self.coef = model.cd_bank(b, CHANNEL["disp"], BANK_SCALE)
        period, phase, self.offset = top.timing_preset(b, CHANNEL["phase"])
        self.cfg = sm.ChainConfig(period=period, phase=phase)
        args = dict(words=words, disp=CHANNEL["disp"], seed=seed, theta=CHANNEL["theta"],
                    phi=CHANNEL["phi"], phase=CHANNEL["phase"])
        clean = top.make_channel(snr=None, **args)
        self.cfg.taps = top.train_taps(b, self.coef, self.cfg, clean, self.offset)
        self.cfg.cfo_freq = int(round(CHANNEL["cfo"] / BAUD * 2**32))

        # Keep the samples ahead of the ADC for the ADC row
        captured = {}
        quantize = top.channel.quantize

        def capture(lanes, backoff_db, bits=model.W_ADC):
            codes, scale = quantize(lanes, backoff_db, bits)
            captured.update(lanes=lanes, scale=scale)
            return codes, scale

        with patched(top.channel, quantize=capture):
            self.chan = top.make_channel(snr=snr, cfo=CHANNEL["cfo"], linewidth=CHANNEL["linewidth"],
                                         carrier_deg=CHANNEL["carrier_deg"], **args)
        self.lanes = captured["lanes"]
        self.adc_scale = captured["scale"]
        assert np.array_equal(self.adc_codes(model.W_ADC), self.chan["adc"])
        self.fe_re, self.fe_im, _ = model.FrontEnd(b, self.cfg.fe).run(self.chan["adc"])
        self.count = None
        self.package = None

    def adc_codes(self, bits):
        words = self.chan["adc"].shape[0]
        codes = adc_codes(self.lanes, self.adc_scale, bits)
        return codes.reshape(4, words, self.b.p).transpose(1, 0, 2)

    def index(self, count):
        """Channel symbol of each output stream position."""
        delay = sm.CPR_H + sm.eq_delay(EQ_TAPS)
        return (np.arange(count) - delay + self.offset) % self.chan["count"]

    def window(self, count):
        return slice(self.skip * self.b.s, count - SKIP_WORDS * self.b.s)

    def points(self, count):
        return self.chan["points"][self.index(count)].T

    # Float chains
    def float_chain(self, reference="float"):
        count = self.count
        points = self.chan["points"][(np.arange(count) - sm.eq_delay(EQ_TAPS) + self.offset)
                                     % self.chan["count"]].T
        fe_re, fe_im, coef = self.fe_re, self.fe_im, self.coef
        if reference == "analog":
            # Unrounded, unclipped samples on the front-end output scale
            gain = self.adc_scale * 2 ** (self.b.wd - model.W_ADC)
            words = self.chan["adc"].shape[0]
            lanes = (self.lanes * gain).reshape(4, words, self.b.p).transpose(1, 0, 2)
            fe_re, fe_im = lanes[:, 0::2], lanes[:, 1::2]
        elif reference == "response":
            taps = model.cd_compensation_taps(self.b, CHANNEL["disp"])
            response = np.fft.fft(np.stack([taps, taps]), n=self.b.n, axis=-1)
            response = response * 2 ** (self.b.wf - 1) * BANK_SCALE
            coef = np.stack([response.real, response.imag], axis=-1)
        return sm.run_float(self.b, fe_re, fe_im, coef, self.cfg, count, points)

    # Fixed chain
    def symbols(self, widths):
        """Gearbox output at the widths of the front end, CDC and interpolator."""
        # WD is set after the build's range check, so that 8 bits can be swept
        b = model.Build(n=N, wt=widths["wt"], wf=widths["wf"])
        b.wd = widths["wd"]
        coef = self.coef if b.wf == self.b.wf else model.cd_bank(b, CHANNEL["disp"], BANK_SCALE)
        adc = self.chan["adc"]
        fe_cfg = self.cfg.fe
        # A wider ADC code is scaled back by the gain preset, a power of two, so
        # the front-end output keeps its scale
        if widths["w_adc"] != model.W_ADC:
            adc = self.adc_codes(widths["w_adc"])
            shift = widths["w_adc"] - model.W_ADC
            gain = fe_cfg.agc_init[0] >> shift if shift > 0 else fe_cfg.agc_init[0] << -shift
            fe_cfg = model.FeConfig(agc_init=[gain] * 4)
        if (b.wd, widths["w_adc"]) == (self.b.wd, model.W_ADC):
            fe_re, fe_im = self.fe_re, self.fe_im
        else:
            fe_re, fe_im, _ = model.FrontEnd(b, fe_cfg).run(adc)
        coef_words = np.broadcast_to(coef, (fe_re.shape[0],) + coef.shape)
        with patched(model, WE=widths["we"]):
            cdc = model.cdc_run(b, fe_re, fe_im, coef_words)
        table = coef_table(widths["coef"])

        def interpolate(x, mu):
            return farrow(x, mu, table, widths["we"] - BUILT["we"], widths["interp"])

        timing = sm.Timing(b, self.cfg.period, self.cfg.phase)
        with patched(sm, farrow=interpolate):
            tr = timing.run(cdc["out_re"], cdc["out_im"])
        kept, _, _ = timing.gearbox(tr.counts)
        return tr.re[:, kept], tr.im[:, kept]

    def check_interpolator(self):
        """The interpolator above must equal the model's at the built widths."""
        words = self.fe_re.shape[0]
        coef_words = np.broadcast_to(self.coef, (words,) + self.coef.shape)
        cdc = model.cdc_run(self.b, self.fe_re, self.fe_im, coef_words)
        timing = sm.Timing(self.b, self.cfg.period, self.cfg.phase)
        tr = timing.run(cdc["out_re"], cdc["out_im"])
        kept, _, _ = timing.gearbox(tr.counts)
        mine = self.symbols(BUILT)
        assert np.array_equal(mine[0], tr.re[:, kept]) and np.array_equal(mine[1], tr.im[:, kept])

    def back_end(self, sym_re, sym_im, widths, eq=None):
        """Equalizer (unless given), CFO and phase search at the widths."""
        interp_exp = max(widths["interp"] - BUILT["interp"], 0)
        if eq is None:
            eq = sm.equalize(sym_re, sym_im, self.cfg.taps, shift=sm.EQ_SHIFT + interp_exp,
                             w_sym=widths["w_sym"], tap_bits=widths["w_tap"])
        eq_re, eq_im = eq[0], eq[1]
        table = cfo_table(widths["cfo"])
        with patched(sm, CFO_TABLE=table, CFO_SHIFT=sm.CFO_SINE_SHIFT):
            cfo_re, cfo_im, _ = sm.cfo_derotate(eq_re, eq_im, self.cfg.cfo_freq, w_sym=widths["w_sym"])
        cpr = sm.cpr_run(cfo_re, cfo_im, self.b.s, w_sym=widths["w_sym"],
                         phasor_bits=widths["phasor"], dist_bits=widths["dist"],
                         derot_bits=widths["derot"])
        return cpr.re + 1j * cpr.im

    def fixed_chain(self, widths):
        front = ("w_adc", "wd", "wt", "wf", "we", "coef", "interp")
        if all(widths[k] == BUILT[k] for k in front):
            if self.package is None:
                self.package = self.symbols(BUILT)
            sym = self.package
        else:
            sym = self.symbols(widths)
        return self.back_end(*sym, widths)

    # Adaptive equalizer
    def adapt_chain(self, widths, acquire=False):
        """The chain with the equalizer tracking from the trained taps, or acquiring."""
        if self.package is None:
            self.package = self.symbols(BUILT)
        symbols = self.package[0] + 1j * self.package[1]
        s = self.b.s
        window = self.cfg.taps[..., 0] + 1j * self.cfg.taps[..., 1]
        eq = StudyEqAdapt(self.b.n, EQ_TAPS, widths)
        cfg = em.EqConfig(**(ACQUIRE_CFG if acquire else TRACK_CFG))
        eq.step(em.EqInputs(rst_n=0, cfg=cfg, window=window))
        outputs = []
        words = symbols.shape[1] // s
        for k in range(words + em.LATENCY + 2):
            data = symbols[:, k * s:(k + 1) * s] if k < words else None
            snap = eq.step(em.EqInputs(valid=int(k < words), data=data, cfg=cfg, window=window))
            if snap["out"] is not None:
                outputs.append(snap["out"][:2])
        eq_re = np.concatenate([o[0] for o in outputs], axis=1)
        eq_im = np.concatenate([o[1] for o in outputs], axis=1)
        return self.back_end(None, None, widths, eq=(eq_re, eq_im))


class StudyEqAdapt(em.EqAdapt):
    """The adaptive equalizer model with another operand, stored tap and symbol.

    The operand is rounded from the stored tap as the model does it, a
    narrower stored tap rounds every write and update to its own LSB, and a
    narrower symbol drops low bits at the filter's rounding point.
    """

    def __init__(self, n, eq_taps, widths):
        self.widths = widths
        super().__init__(n, eq_taps)

    def filter_word(self, k, data):
        # The filter's own rounding and saturation are swapped for the study's
        operand = self.widths["w_tap"]
        shift = em.EQ_SHIFT + operand - em.W_TAP_OP
        with patched(em, W_TAP_OP=operand, EQ_SHIFT=shift, W_SYM=64, round_shift=self.symbol_round):
            return super().filter_word(k, data)

    def symbol_round(self, x, shift):
        """Filter rounding and saturation at the study's symbol width."""
        y, _ = sm.requantize_symbol(x, shift, self.widths["w_sym"])
        return y

    def set_taps(self, w):
        super().set_taps(w)
        drop = em.W_TAP - self.widths["store"]
        if drop > 0:
            self.wr = sm.rs(self.wr, drop) << drop
            self.wi = sm.rs(self.wi, drop) << drop

    def delta(self, word):
        drop = em.W_TAP - self.widths["store"]
        if drop <= 0:
            return super().delta(word)
        self.shift_lms += drop
        try:
            out_r, out_i = super().delta(word)
        finally:
            self.shift_lms -= drop
        return out_r << drop, out_i << drop


# -----------------------------------------------------------------------------
# Measures
# -----------------------------------------------------------------------------
def rotations(z, points):
    """Quadrant of the fixed output per block, found against the transmitted points."""
    count = z.shape[-1]
    rot = np.zeros(z.shape, dtype=np.int64)
    for pol in range(sm.NPOL):
        for start in range(0, count, ROTATION_BLOCK):
            part = slice(start, start + ROTATION_BLOCK)
            err = [np.sum(np.abs(z[pol, part] / sm.SYM_UNIT - points[pol, part] * 1j**r) ** 2)
                   for r in range(4)]
            rot[pol, part] = int(np.argmin(err))
    return rot


def gray_bits(points):
    """Bits b0 to b3 of grid points (NPOL, J), (NPOL, J, 4)."""
    out = np.zeros(points.shape + (4,), dtype=np.int8)
    for level, (first, second) in sm.GRAY.items():
        for dim, part in enumerate((points.real, points.imag)):
            hit = np.round(part).astype(np.int64) == level
            out[..., 2 * dim][hit] = first
            out[..., 2 * dim + 1][hit] = second
    return out


def gmi(llr, bits, nats=None):
    """Bitwise GMI per bit, llr positive for bit 0.

    nats is the value of an LLR step in natural-log units, as the decoder
    reads it. Without it the best scalar scale is taken.
    """
    signed = (1 - 2 * bits.astype(float)) * llr.astype(float)

    def rate(log_scale):
        return 1 - np.mean(np.logaddexp(0, -math.exp(log_scale) * signed)) / math.log(2)

    if nats is not None:
        return rate(math.log(nats))

    low, high = -8.0, 4.0
    golden = (math.sqrt(5) - 1) / 2
    for _ in range(60):
        a = high - golden * (high - low)
        c = low + golden * (high - low)
        if rate(a) > rate(c):
            high = c
        else:
            low = a
    return rate(0.5 * (low + high))


def llr_scale(z, points):
    """Scale g = 2 / E in Q4.12, E the mean squared distance to the decisions."""
    x = z / sm.SYM_UNIT
    decided = (np.clip(2 * np.floor(x.real / 2) + 1, -3, 3)
               + 1j * np.clip(2 * np.floor(x.imag / 2) + 1, -3, 3))
    e = np.mean(np.abs(x - decided) ** 2)
    return min(int(round(2.0 / e * 2**sm.SCALE_FRAC)), 0xFFFF)


def true_scale(z, points):
    """Scale g = 2 / E as a real number, E the mean squared distance to the sent points.

    Near the lock threshold the decisions are wrong often enough to make the
    decided distance about 1 dB short, and the SNR estimate removes that bias,
    so the lock rows take the distance to the sent points.
    """
    return 2.0 / np.mean(np.abs(z / sm.SYM_UNIT - points) ** 2)


class Measure:
    """Symbol SNR, BER and GMI of one chain output over every record."""

    def __init__(self):
        self.signal = 0.0
        self.noise = 0.0
        self.errors = 0
        self.bits = 0
        self.llr = []
        self.ref = []
        self.slips = 0
        self.nats = None
        self.rate = None
        self.scales = []

    def add_symbols(self, z, points):
        self.signal += float(np.sum(np.abs(points) ** 2))
        self.noise += float(np.sum(np.abs(z / sm.SYM_UNIT - points) ** 2))

    def add_llr(self, llr, bits):
        self.errors += int(np.sum((llr < 0) != (bits == 1)))
        self.bits += bits.size
        self.llr.append(llr.reshape(-1))
        self.ref.append(bits.reshape(-1))

    def merge(self, other):
        self.signal += other.signal
        self.noise += other.noise
        self.errors += other.errors
        self.bits += other.bits
        self.llr += other.llr
        self.ref += other.ref
        self.slips += other.slips
        self.nats = other.nats
        self.rate = None
        self.scales += other.scales

    def snr(self):
        return 10 * math.log10(self.signal / self.noise)

    def ber(self):
        return self.errors / self.bits

    def gmi(self):
        if self.rate is None:
            self.rate = gmi(np.concatenate(self.llr), np.concatenate(self.ref), self.nats)
        return self.rate


def float_measure(rec, reference="float"):
    result = Measure()
    z = rec.float_chain(reference)
    points = rec.points(rec.count)
    part = rec.window(rec.count)
    result.add_symbols(z[:, part], points[:, part])
    result.add_llr(sm.float_llr(z[:, part], 1 << sm.SCALE_FRAC), gray_bits(points[:, part]))
    return result


def fixed_measure(rec, z, llr=None, place=None):
    """Fixed chain output z; llr = (w_llr, llr_shift, scale fraction) or the built LLR path.

    With place the scale is taken against the sent points, and an operand of
    place = +1 or -1 sits half an operand step above or below it, which is
    the worst rounding that the fraction allows. place = 0 rounds the scale
    as the demapper does.
    """
    result = Measure()
    count = z.shape[-1]
    part = rec.window(count)
    points = rec.points(count)
    rot = rotations(z, points)
    rotated = points * 1j ** rot
    result.slips += int(np.count_nonzero(np.diff(rot[:, part][:, ::ROTATION_BLOCK], axis=1)))
    result.add_symbols(z[:, part], rotated[:, part])
    w_llr, shift, fraction = llr if llr is not None else (BUILT["w_llr"], sm.LLR_SHIFT, BUILT["scale"])
    result.nats = 0.5 * 2.0 ** (shift - sm.LLR_SHIFT)
    if place is None:
        scale = llr_scale(z[:, part], rotated[:, part])
    else:
        g = true_scale(z[:, part], rotated[:, part])
        result.scales.append(g)
        if place:
            # Full-precision operand at the worst placement
            g += place * 2.0 ** -(fraction + 1)
            fraction = sm.SCALE_FRAC
        scale = int(round(g * 2**sm.SCALE_FRAC))
    zi = np.round(z.real).astype(np.int64), np.round(z.imag).astype(np.int64)
    values, _ = sm.demap(*zi, scale, w_llr=w_llr, llr_shift=shift, scale_frac=fraction)
    result.add_llr(values[:, part].astype(np.int8), gray_bits(rotated[:, part]))
    return result


# -----------------------------------------------------------------------------
# Work per channel draw
# -----------------------------------------------------------------------------
def float_point(task):
    """Float chain BER and GMI of one draw at one SNR."""
    seed, snr = task
    rec = Record(seed, snr)
    rec.count = rec.fixed_chain(BUILT).shape[-1]
    return float_measure(rec)


def draw(task):
    """Every row of one draw: measures keyed by (row, width) and the references."""
    seed, snr, adaptive = task
    rec = Record(seed, snr)
    rec.check_interpolator()
    package = rec.fixed_chain(BUILT)
    rec.count = package.shape[-1]
    out = {("reference", name): float_measure(rec, name) for name in ("float", "analog", "response")}
    for row in ROWS:
        if row.measure != SNR or row.key == "store" or (row.adaptive and not adaptive):
            continue
        for bits in row.values:
            widths = dict(BUILT, **{row.key: bits})
            if row.adaptive:
                z = rec.adapt_chain(widths)
            elif widths == BUILT:
                z = package
            else:
                z = rec.fixed_chain(widths)
            out[(row.key, row.adaptive, bits)] = fixed_measure(rec, z)
    for bits in ROWS_BY_KEY["w_llr"].values:
        for shift in LLR_SHIFTS:
            out[("w_llr", shift, bits)] = fixed_measure(rec, package, (bits, shift, BUILT["scale"]))
    for fraction in ROWS_BY_KEY["scale"].values:
        out[("scale", False, fraction)] = fixed_measure(rec, package, (BUILT["w_llr"], sm.LLR_SHIFT, fraction))
    return out


def tap_draw(task):
    """Stored tap row of one acquisition draw."""
    seed, snr = task
    acq = Record(seed, snr, ACQUIRE_WORDS, ACQUIRE_SKIP)
    acq.package = acq.symbols(BUILT)
    acq.count = acq.fixed_chain(BUILT).shape[-1]
    out = {("reference", "acquire"): float_measure(acq)}
    for bits in ROWS_BY_KEY["store"].values:
        z = acq.adapt_chain(dict(BUILT, store=bits), acquire=True)
        out[("store", True, bits)] = fixed_measure(acq, z)
    return out


def lock_point(task):
    """Package chain of one draw at one channel SNR, scale against the sent points."""
    seed, snr = task
    rec = Record(seed, snr)
    z = rec.fixed_chain(BUILT)
    return fixed_measure(rec, z, place=0)


def scale_draw(task):
    """Scale operand fractions of one draw at the lock threshold: rounded, half a step over and under."""
    seed, snr = task
    rec = Record(seed, snr)
    z = rec.fixed_chain(BUILT)
    rec.count = z.shape[-1]
    out = {("lock", "float"): float_measure(rec)}
    for fraction in ROWS_BY_KEY["lock"].values:
        for place in (0, 1, -1):
            llr = (BUILT["w_llr"], sm.LLR_SHIFT, fraction)
            out[("lock", place, fraction)] = fixed_measure(rec, z, llr, place)
    return out


def together(task):
    """The chain of one draw with the given widths together, and with the built ones."""
    seed, snr, chosen = task
    rec = Record(seed, snr)
    widths = dict(BUILT, **chosen)
    z = rec.fixed_chain(widths)
    return {"chosen": fixed_measure(rec, z, (widths["w_llr"], sm.LLR_SHIFT, widths["scale"])),
            "built": fixed_measure(rec, rec.fixed_chain(BUILT))}


ROWS_BY_KEY = {row.key: row for row in ROWS if not row.adaptive and not row.lock}
ROWS_BY_KEY["store"] = next(row for row in ROWS if row.key == "store")
ROWS_BY_KEY["lock"] = next(row for row in ROWS if row.lock)


def merge(parts):
    total = {}
    for part in parts:
        for key, value in part.items():
            total.setdefault(key, Measure()).merge(value)
    return total


# -----------------------------------------------------------------------------
# Study
# -----------------------------------------------------------------------------
def secant_search(measure, target, starts, steps, tolerance):
    """Channel SNR, to 0.01 dB, at which measure(snr) reaches target, by secant."""
    points = [(snr, measure(snr)) for snr in starts]
    for _ in range(steps):
        (s0, l0), (s1, l1) = points[-2:]
        snr = round(s1 + (target - l1) * (s1 - s0) / (l1 - l0), 2)
        points.append((snr, measure(snr)))
        if abs(points[-1][1] - target) < tolerance:
            break
    return points[-1][0]


def operating_snr(pool, seeds):
    """Channel SNR at which the float chain gives the target BER, by secant on log BER."""
    def log_ber(snr):
        return math.log10(merge([{0: m} for m in pool.map(float_point, [(s, snr) for s in seeds])])[0].ber())

    return secant_search(log_ber, math.log10(TARGET_BER), (16.0, 17.0), 3, 0.02)


def lock_snr(pool, seeds):
    """Channel SNR at which the package gives the lock threshold at the demapper input."""
    def symbol_snr(snr):
        return merge([{0: m} for m in pool.map(lock_point, [(s, snr) for s in seeds])])[0].snr()

    return secant_search(symbol_snr, LOCK_SNR_DB, (LOCK_SNR_DB + 0.5, LOCK_SNR_DB + 1.0), 5, 0.03)


def choose(results, measure):
    """Smallest width whose penalty is within the budget of the widest one swept."""
    widest = results[max(results)]
    for bits in sorted(results):
        if measure(results[bits]) - measure(widest) <= BUDGET_DB:
            return bits
    return max(results)


def we_floor():
    """Smallest CDC output width within the budget at N = 448, by the CDC's own study."""
    import we_study
    rows = we_study.penalties(448)
    if sorted(rows) != sorted(we_study.WIDTHS) or not all(math.isfinite(p) for p, _ in rows.values()):
        raise SystemExit(f"CDC output study at N = 448 gave no penalty for every width: {rows}")
    return choose({width: penalty for width, (penalty, _) in rows.items()}, lambda p: p), rows


def print_table(lines):
    sizes = [max(len(line[i]) for line in lines) for i in range(len(lines[0]))]
    rule = "  ".join("=" * size for size in sizes)
    print(rule)
    for i, line in enumerate(lines):
        print("  ".join(cell.ljust(size) for cell, size in zip(line, sizes)).rstrip())
        if i == 0:
            print(rule)
    print(rule)


def paired_spread(parts, key, bits, widest):
    """Mean, deviation and standard error over draws of the SNR of widest less that of bits."""
    gaps = np.array([part[(key, True, widest)].snr() - part[(key, True, bits)].snr() for part in parts])
    deviation = float(gaps.std(ddof=1)) if gaps.size > 1 else math.inf
    return float(gaps.mean()), deviation, deviation / math.sqrt(gaps.size)


def main():
    parser = argparse.ArgumentParser(description="word-length study of the chain from ADC to LLR")
    parser.add_argument("--snr", type=float, default=None, help="channel SNR; found if omitted")
    parser.add_argument("--lock-snr", type=float, default=None,
                        help="channel SNR of the lock threshold rows; found if omitted")
    parser.add_argument("--seeds", type=int, default=SEEDS, help="channel draws")
    parser.add_argument("--tap-seeds", type=int, default=TAP_SEEDS, help="acquisition draws of the stored tap row")
    parser.add_argument("--first-seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2, help="worker processes")
    parser.add_argument("--no-adaptive", action="store_true",
                        help="leave out the rows with the equalizer adapting")
    args = parser.parse_args()
    seeds = tuple(range(args.first_seed, args.first_seed + args.seeds))
    tap_seeds = tuple(range(args.first_seed, args.first_seed + args.tap_seeds))
    adaptive = not args.no_adaptive

    # The CDC output floor goes first, so that a failing study stops the run early
    floor_we, we_rows = we_floor()
    FLOORS["we"] = floor_we

    with Pool(args.jobs) as pool:
        snr = args.snr if args.snr is not None else operating_snr(pool, seeds[:2])
        higher = merge([{0: m} for m in pool.map(float_point, [(s, snr + SLOPE_STEP_DB) for s in seeds])])[0]
        results = merge(pool.map(draw, [(s, snr, adaptive) for s in seeds]))

        lock = args.lock_snr if args.lock_snr is not None else lock_snr(pool, seeds)
        lock_higher = merge([{0: m} for m in pool.map(float_point, [(s, lock + SLOPE_STEP_DB)
                                                                       for s in seeds])])[0]
        results.update(merge(pool.map(scale_draw, [(s, lock) for s in seeds])))

        tap_parts = pool.map(tap_draw, [(s, snr) for s in tap_seeds]) if adaptive else []
        results.update(merge(tap_parts))

        # Reference chains
        reference = results[("reference", "float")]
        slope = (higher.gmi() - reference.gmi()) / SLOPE_STEP_DB
        lock_reference = results[("lock", "float")]
        lock_slope = (lock_higher.gmi() - lock_reference.gmi()) / SLOPE_STEP_DB
        symbols = reference.bits // (4 * sm.NPOL)
        print(f"channel SNR {snr:.2f} dB, {symbols} symbols per polarization, N = {N}, "
              f"seeds {seeds[0]} to {seeds[-1]}")
        for name in ("float", "analog", "response") + (("acquire",) if adaptive else ()):
            ref = results[("reference", name)]
            print(f"float chain ({name}): symbol SNR {ref.snr():.3f} dB, BER {ref.ber():.3e}, "
                  f"GMI {ref.gmi():.5f}")
        if adaptive:
            print(f"stored tap row: {len(tap_seeds)} acquisition draws, seeds {tap_seeds[0]} to {tap_seeds[-1]}")
        print(f"GMI slope {slope:.5f} per dB")
        lock_package = results[("lock", 0, BUILT["scale"])]
        print(f"lock threshold: channel SNR {lock:.2f} dB, package symbol SNR {lock_package.snr():.3f} dB, "
              f"scale {min(lock_package.scales):.3f} to {max(lock_package.scales):.3f}, "
              f"float chain GMI {lock_reference.gmi():.5f}, GMI slope {lock_slope:.5f} per dB")
        print()

        def penalty(row, result):
            ref = results[("reference", REFERENCE.get(row.key, "float"))]
            if row.measure == GMI:
                return (ref.gmi() - result.gmi()) / slope
            return ref.snr() - result.snr()

        # Sweeps, the lock threshold first because it sets the scale floor
        print(f"{'stage':<38} {'bits':>5} {'SNR pen.':>9} {'GMI pen.':>9} {'BER':>10} {'slips':>6}")
        lock_row = ROWS_BY_KEY["lock"]
        order = [lock_row] + [row for row in ROWS if not row.lock and (adaptive or not row.adaptive)]
        table = {}
        chosen_all = {}
        spreads = {}
        for row in order:
            if row.lock:
                sweep = {bits: [results[("lock", place, bits)] for place in (0, 1, -1)] for bits in row.values}
                penalties = {bits: max((lock_reference.gmi() - r.gmi()) / lock_slope for r in sweep[bits])
                             for bits in row.values}
                for bits, (rounded, over, under) in sweep.items():
                    mark = "*" if bits == BUILT[row.key] else " "
                    print(f"{row.stage:<38} {bits:>4}{mark} GMI pen. rounded "
                          f"{(lock_reference.gmi() - rounded.gmi()) / lock_slope:6.3f} dB, half a step over "
                          f"{(lock_reference.gmi() - over.gmi()) / lock_slope:6.3f} dB, under "
                          f"{(lock_reference.gmi() - under.gmi()) / lock_slope:6.3f} dB", flush=True)
            else:
                if row.key == "w_llr":
                    sweep = {bits: max((results[("w_llr", shift, bits)] for shift in LLR_SHIFTS),
                                       key=lambda r: r.gmi()) for bits in row.values}
                else:
                    sweep = {bits: results[(row.key, row.adaptive, bits)] for bits in row.values}
                penalties = {bits: penalty(row, result) for bits, result in sweep.items()}
                ref = results[("reference", REFERENCE.get(row.key, "float"))]
                for bits, result in sweep.items():
                    mark = "*" if bits == BUILT[row.key] else " "
                    print(f"{row.stage:<38} {bits:>4}{mark} {ref.snr() - result.snr():6.3f} dB "
                          f"{(ref.gmi() - result.gmi()) / slope:6.3f} dB {result.ber():10.3e} "
                          f"{result.slips:6d}", flush=True)

            widest = max(penalties)
            if row.key == "store":
                # Within the budget only by two standard errors of the paired gap
                spreads = {bits: paired_spread(tap_parts, "store", bits, widest) for bits in penalties}
                smallest = next(bits for bits in sorted(penalties)
                                if spreads[bits][0] + 2 * spreads[bits][2] <= BUDGET_DB)
            else:
                smallest = choose(penalties, lambda p: p)
            if row.lock:
                chosen = smallest
                FLOORS["scale"] = chosen
            else:
                chosen = FIXED.get(row.key, max(smallest, FLOORS.get(row.key, 0)))
            less = penalties.get(chosen - 1)
            table[row.stage] = (row, smallest, chosen, penalties, less, widest)
            if not row.adaptive:
                chosen_all[row.key] = chosen

        # Chosen widths together
        both = merge(pool.map(together, [(s, snr, chosen_all) for s in seeds]))

    print()
    print("CDC output study at N = 448 (make we-study): " + ", ".join(
        f"{width} bits {penalty:.3f} dB" for width, (penalty, _) in we_rows.items()))
    if adaptive:
        store_widest = max(spreads)
        print(f"Stored tap, acquisition, gap to {store_widest} bits over {len(tap_seeds)} draws "
              "(mean, deviation of one draw, standard error): " + ", ".join(
                  f"{bits} bits {mean:.4f} {deviation:.4f} {error:.4f} dB"
                  for bits, (mean, deviation, error) in sorted(spreads.items()) if bits != store_widest))
    print()
    print(f"Penalties in dB against the float chain, budget {BUDGET_DB} dB per width over the widest swept.")
    print("The ADC row is against the float chain from the unrounded samples, the coefficient row")
    print("against the float chain with the unrounded response, the stored tap row against the")
    print("float chain on the longer draws of the acquisition. The lock threshold row gives the")
    print("worst of the rounded scale and an operand half a step over or under it, with its own")
    print("float chain and GMI slope.")
    print()

    def reason(row, smallest, chosen):
        built = BUILT[row.key]
        if row.key in FIXED:
            return "fixed by the specification" if smallest != chosen else ""
        if row.key == "store":
            mean, _, error = spreads[built - 1] if built - 1 in spreads else (math.nan, 0, math.nan)
            gap = f"{built - 1} bits {mean:.3f} +/- {error:.3f} dB behind, {len(tap_seeds)} draws"
            if chosen == built and mean <= BUDGET_DB:
                return gap + ", inside the budget by less than two standard errors"
            return gap
        if row.key == "we" and chosen > smallest:
            widest_we = max(we_rows)
            over = we_rows[chosen - 1][0] - we_rows[widest_we][0]
            return f"N = 448 floor, {chosen - 1} bits {over:.3f} dB over {widest_we} (make we-study)"
        if row.key == "w_sym" and chosen > smallest:
            return "phase search grid unit of 64"
        if row.key == "w_llr" and chosen > smallest:
            return "LLR port width"
        if row.key == "scale" and not row.lock and chosen > smallest:
            return "lock threshold row"
        if built > chosen:
            return HELD.get(row.key, "no measured reason")
        if built < chosen:
            return "over the budget at the package width"
        return ""

    header = ("Stage", "Width", "Measure", "Package", "Chosen", "Chosen less one bit", "Chosen",
              "Widest swept", "Make target", "Reason")
    lines = [header]
    for row in ROWS:
        if row.stage not in table:
            continue
        _, smallest, chosen, penalties, less, widest = table[row.stage]
        lines.append((row.stage, row.name, row.measure, str(BUILT[row.key]), str(chosen),
                      f"{less:.3f}" if less is not None else "not swept", f"{penalties[chosen]:.3f}",
                      f"{penalties[widest]:.3f} ({widest})", TARGET, reason(row, smallest, chosen)))
    print_table(lines)
    print()
    for row in ROWS:
        if row.stage in table and table[row.stage][1] != table[row.stage][2]:
            print(f"{row.stage}: smallest width within the budget {table[row.stage][1]}, "
                  f"held at {table[row.stage][2]}")
    for name, label in (("built", "package widths together"), ("chosen", "chosen widths together")):
        result = both[name]
        print(f"{label}: symbol SNR penalty {reference.snr() - result.snr():.3f} dB, "
              f"GMI penalty {(reference.gmi() - result.gmi()) / slope:.3f} dB, BER {result.ber():.3e}")


if __name__ == "__main__":
    main()
