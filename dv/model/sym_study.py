#!/usr/bin/env python3
# =============================================================================
# sym_study.py : symbol path penalty against each word length
# =============================================================================

import argparse
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "dv", "tests", "top_common"))

import gen as top  # noqa: E402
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
CHANNEL = dict(disp=400.0, theta=35.0, phi=25.0, phase=0.3, linewidth=100e3, carrier_deg=27.0)
ROTATION_BLOCK = 256
SLOPE_STEP_DB = 0.5

PACKAGE = dict(we=10, w_tap=16, w_sym=12, phasor=9, dist=5, derot=14)
SWEEPS = dict(
    we=(8, 9, 10, 11, 12),
    w_tap=(8, 9, 10, 11, 12, 14, 16),
    w_sym=(8, 9, 10, 11, 12),
    phasor=(6, 7, 8, 9, 10),
    dist=(3, 4, 5, 6),
    derot=(6, 7, 8, 9, 10, 12, 14),
)
LLR_WIDTHS = (3, 4, 5, 6, 7, 8)
LLR_SHIFTS = (18, 19, 20, 21, 22)
SCALE_FRACTIONS = (2, 3, 4, 5, 6, 8, 12)
NAMES = dict(we="WE (equalizer input)", w_tap="W_TAP (equalizer tap)",
             w_sym="W_SYM (symbol)", phasor="CPR test phasor", dist="CPR distance",
             derot="CPR derotation phasor", w_llr="W_LLR (at best LSB)",
             scale="DM_SCALE fraction bits")
BUDGET_DB = 0.02

# Floors set outside this path: WE by the CDC output penalty at N = 448, W_SYM
# by the grid unit of at least 64 that the phase search needs, W_LLR by the port
FLOORS = dict(we=10, w_sym=10, w_llr=6)


# -----------------------------------------------------------------------------
# Records
# -----------------------------------------------------------------------------
class Record:
    """One channel draw with its trained taps and float chain."""

    def __init__(self, seed, snr):
        b = model.Build(n=N)
        self.b = b
        self.coef = model.cd_bank(b, CHANNEL["disp"])
        period, phase, self.offset = top.timing_preset(b, CHANNEL["phase"])
        self.cfg = sm.ChainConfig(period=period, phase=phase)
        args = dict(words=WORDS, disp=CHANNEL["disp"], seed=seed, theta=CHANNEL["theta"],
                    phi=CHANNEL["phi"], phase=CHANNEL["phase"])
        clean = top.make_channel(snr=None, **args)
        self.cfg.taps = top.train_taps(b, self.coef, self.cfg, clean, self.offset)
        self.chan = top.make_channel(snr=snr, linewidth=CHANNEL["linewidth"],
                                     carrier_deg=CHANNEL["carrier_deg"], **args)
        self.fe_re, self.fe_im, _ = model.FrontEnd(b, self.cfg.fe).run(self.chan["adc"])
        self.timing_cache = {}
        self.fixed_cache = {}

    def index(self, count):
        """Channel symbol of each output stream position."""
        delay = sm.CPR_H + sm.eq_delay(EQ_TAPS)
        return (np.arange(count) - delay + self.offset) % self.chan["count"]

    def window(self, count):
        return slice(SKIP_WORDS * self.b.s, count - SKIP_WORDS * self.b.s)

    def float_chain(self, count):
        reference = self.chan["points"][(np.arange(count) - sm.eq_delay(EQ_TAPS) + self.offset)
                                        % self.chan["count"]].T
        return sm.run_float(self.b, self.fe_re, self.fe_im, self.coef, self.cfg, count, reference)

    def symbols(self, we):
        """Gearbox output at equalizer input width we."""
        if we not in self.timing_cache:
            saved = (model.WE, sm.WE)
            model.WE = sm.WE = we
            try:
                words = self.fe_re.shape[0]
                coefs = np.broadcast_to(self.coef, (words,) + self.coef.shape)
                cdc = model.cdc_run(self.b, self.fe_re, self.fe_im, coefs)
                timing = sm.Timing(self.b, self.cfg.period, self.cfg.phase)
                tr = timing.run(cdc["out_re"], cdc["out_im"])
                kept, _, _ = timing.gearbox(tr.counts)
            finally:
                model.WE, sm.WE = saved
            self.timing_cache[we] = (tr.re[:, kept], tr.im[:, kept])
        return self.timing_cache[we]

    def fixed_chain(self, widths):
        """CPR output at the given widths, on the 12-bit symbol scale."""
        key = tuple(sorted(widths.items()))
        if key not in self.fixed_cache:
            self.fixed_cache[key] = self.run_fixed(widths)
        return self.fixed_cache[key]

    def run_fixed(self, widths):
        sym_re, sym_im = self.symbols(widths["we"])
        drop = 16 - widths["w_tap"]
        taps = np.asarray(self.cfg.taps, dtype=np.int64)
        if drop:
            taps, _ = sm.sat(sm.rs(taps, drop), widths["w_tap"])
            taps = taps << drop
        eq_re, eq_im, _ = sm.equalize(sym_re, sym_im, taps, shift=widths["we"] + 2,
                                      w_sym=widths["w_sym"])
        cfo_re, cfo_im, _ = sm.cfo_derotate(eq_re, eq_im, 0, w_sym=widths["w_sym"])
        cpr = sm.cpr_run(cfo_re, cfo_im, self.b.s, w_sym=widths["w_sym"],
                         phasor_bits=widths["phasor"], dist_bits=widths["dist"],
                         derot_bits=widths["derot"])
        return cpr.re + 1j * cpr.im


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
    out = np.zeros(points.shape + (4,), dtype=np.int64)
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
    return min(int(round(2.0 / e * 4096)), 0xFFFF)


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

    def add_symbols(self, z, points):
        self.signal += float(np.sum(np.abs(points) ** 2))
        self.noise += float(np.sum(np.abs(z / sm.SYM_UNIT - points) ** 2))

    def add_llr(self, llr, bits):
        self.errors += int(np.sum((llr < 0) != (bits == 1)))
        self.bits += bits.size
        self.llr.append(llr.reshape(-1))
        self.ref.append(bits.reshape(-1))

    def snr(self):
        return 10 * math.log10(self.signal / self.noise)

    def ber(self):
        return self.errors / self.bits

    def gmi(self):
        return gmi(np.concatenate(self.llr), np.concatenate(self.ref), self.nats)


def float_measure(records):
    result = Measure()
    for rec in records:
        count = rec.fixed_count
        z = rec.float_chain(count)
        points = rec.chan["points"][rec.index(count)].T
        part = rec.window(count)
        result.add_symbols(z[:, part], points[:, part])
        result.add_llr(sm.float_llr(z[:, part], 0x1000), gray_bits(points[:, part]))
    return result


def fixed_measure(records, widths, llr=None):
    """Fixed chain at widths; llr = (w_llr, llr_shift, scale fraction bits) or None."""
    result = Measure()
    for rec in records:
        z = rec.fixed_chain(widths)
        count = z.shape[-1]
        part = rec.window(count)
        points = rec.chan["points"][rec.index(count)].T
        rot = rotations(z, points)
        rotated = points * 1j ** rot
        result.slips += int(np.count_nonzero(np.diff(rot[:, ::ROTATION_BLOCK], axis=1)))
        result.add_symbols(z[:, part], rotated[:, part])
        w_llr, shift, fraction = llr if llr is not None else (sm.W_LLR, 20, 12)
        result.nats = 0.5 * 2.0 ** (shift - 20)
        scale = llr_scale(z[:, part], rotated[:, part])
        scale = (scale >> (12 - fraction)) << (12 - fraction)
        zi = np.round(z.real).astype(np.int64), np.round(z.imag).astype(np.int64)
        values, _ = sm.demap(*zi, scale, w_llr=w_llr, llr_shift=shift)
        result.add_llr(values[:, part], gray_bits(rotated[:, part]))
    return result


# -----------------------------------------------------------------------------
# Study
# -----------------------------------------------------------------------------
def float_ber(snr, seeds):
    records = [Record(seed, snr) for seed in seeds]
    for rec in records:
        rec.fixed_count = rec.fixed_chain(PACKAGE).shape[-1]
    return float_measure(records), records


def operating_snr(seeds):
    """Channel SNR at which the float chain gives the target BER, by secant on log BER."""
    points = []
    for snr in (16.0, 17.0):
        points.append((snr, math.log10(float_measure_cached(snr, seeds).ber())))
    for _ in range(3):
        (s0, l0), (s1, l1) = points[-2:]
        snr = s1 + (math.log10(TARGET_BER) - l1) * (s1 - s0) / (l1 - l0)
        snr = round(snr, 2)
        points.append((snr, math.log10(float_measure_cached(snr, seeds).ber())))
        if abs(points[-1][1] - math.log10(TARGET_BER)) < 0.02:
            break
    return points[-1][0]


CACHE = {}


def float_measure_cached(snr, seeds):
    key = (snr, tuple(seeds))
    if key not in CACHE:
        CACHE[key] = float_ber(snr, seeds)
    return CACHE[key][0]


def choose(results, measure):
    """Smallest width whose penalty is within the budget of the widest one swept."""
    widest = results[max(results)]
    for bits in sorted(results):
        if measure(results[bits]) - measure(widest) <= BUDGET_DB:
            return bits
    return max(results)


def main():
    parser = argparse.ArgumentParser(description="word-length study of the symbol path")
    parser.add_argument("--snr", type=float, default=None, help="channel SNR; found if omitted")
    parser.add_argument("--seeds", type=int, default=SEEDS, help="channel draws")
    parser.add_argument("--first-seed", type=int, default=1)
    args = parser.parse_args()
    seeds = tuple(range(args.first_seed, args.first_seed + args.seeds))

    snr = args.snr if args.snr is not None else operating_snr(seeds[:2])
    reference, records = float_ber(snr, seeds)
    higher, _ = float_ber(snr + SLOPE_STEP_DB, seeds)
    slope = (higher.gmi() - reference.gmi()) / SLOPE_STEP_DB
    ref_snr = reference.snr()
    ref_gmi = reference.gmi()
    symbols = sum(rec.window(rec.fixed_count).stop - rec.window(rec.fixed_count).start
                  for rec in records)
    print(f"channel SNR {snr:.2f} dB, {symbols} symbols per polarization, N = {N}, "
          f"seeds {seeds[0]} to {seeds[-1]}")
    print(f"float chain: symbol SNR {ref_snr:.3f} dB, BER {reference.ber():.3e}, "
          f"GMI {ref_gmi:.5f}, GMI slope {slope:.5f} per dB")
    print()
    print(f"{'width':<24} {'bits':>4} {'SNR pen.':>9} {'GMI pen.':>9} {'BER':>10} {'slips':>6}")

    def snr_penalty(result):
        return ref_snr - result.snr()

    def gmi_penalty(result):
        return (ref_gmi - result.gmi()) / slope

    def row(name, bits, result, package):
        mark = "*" if bits == package else " "
        print(f"{NAMES[name]:<24} {bits:>3}{mark} {snr_penalty(result):6.3f} dB "
              f"{gmi_penalty(result):6.3f} dB {result.ber():10.3e} {result.slips:6d}", flush=True)

    chosen = {}
    for name, values in SWEEPS.items():
        results = {bits: fixed_measure(records, dict(PACKAGE, **{name: bits})) for bits in values}
        for bits, result in results.items():
            row(name, bits, result, PACKAGE[name])
        chosen[name] = choose(results, snr_penalty)

    llr_results = {}
    for bits in LLR_WIDTHS:
        llr_results[bits] = max((fixed_measure(records, PACKAGE, (bits, shift, 12))
                                 for shift in LLR_SHIFTS), key=lambda r: r.gmi())
        row("w_llr", bits, llr_results[bits], sm.W_LLR)
    chosen["w_llr"] = choose(llr_results, gmi_penalty)
    scale_results = {}
    for fraction in SCALE_FRACTIONS:
        scale_results[fraction] = fixed_measure(records, PACKAGE, (sm.W_LLR, 20, fraction))
        row("scale", fraction, scale_results[fraction], 12)
    chosen["scale"] = choose(scale_results, gmi_penalty)

    print()
    print(f"budget {BUDGET_DB} dB per width over the widest swept (symbol SNR; GMI for the LLR path)")
    final = {name: max(bits, FLOORS.get(name, 0)) for name, bits in chosen.items()}
    for name, bits in chosen.items():
        print(f"chosen {NAMES[name]:<24} {bits:3d}, with its floor {final[name]:3d}")
    combined = {name: final[name] for name in PACKAGE}
    together = fixed_measure(records, combined, (final["w_llr"], 20, final["scale"]))
    package = fixed_measure(records, PACKAGE)
    print(f"package widths together: symbol SNR penalty {snr_penalty(package):.3f} dB, "
          f"GMI penalty {gmi_penalty(package):.3f} dB")
    print(f"chosen widths together:  symbol SNR penalty {snr_penalty(together):.3f} dB, "
          f"GMI penalty {gmi_penalty(together):.3f} dB, BER {together.ber():.3e}")


if __name__ == "__main__":
    main()
