#!/usr/bin/env python3
# =============================================================================
# gen.py : stimulus, register script and expected values of top tests
# =============================================================================

import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import channel  # noqa: E402
import ib_model  # noqa: E402
import ib_sym_model as sm  # noqa: E402

sys.path.insert(0, str(ROOT / "dv" / "tests" / "demap_common"))
import snr_model  # noqa: E402

# Build size and equalizer taps, set from the command line
N = 64
EQ_TAPS = 15
BAUD = channel.BAUD
SPS = channel.SPS

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
A_CTRL = 0x010
A_STATUS = 0x014
A_IRQ_STATUS = 0x018
A_FE_CTRL = 0x040
A_FE_AGC_PRE_X = 0x058
A_FE_AGC_PRE_Y = 0x05C
A_CD_CTRL = 0x080
A_CD_WIN_INDEX = 0x08C
A_CD_WIN_DATA = 0x090
A_TR_CTRL = 0x0C0
A_TR_PERIOD = 0x0C8
A_TR_PHASE = 0x0CC
A_TR_PERIOD_RD = 0x0D0
A_EQ_CTRL = 0x100
A_EQ_TAP_INDEX = 0x118
A_EQ_TAP_DATA = 0x11C
A_CFO_CTRL = 0x140
A_CFO_FREQ = 0x144
A_CPR_CTRL = 0x180
A_DM_CTRL = 0x1C0
A_DM_SCALE = 0x1C4
A_STATS_CTRL = 0x240
A_SNR_EST = 0x260
A_DROP_COUNT = 0x258
A_SAT = 0x280

CTRL_ENABLE = 0x001
CTRL_DP_RESET = 0x002
CTRL_COMMIT = 0x100
STATUS_BANK = 0x010
STATUS_DP_ACTIVE = 0x100
IRQ_SAT = 0x0001
IRQ_GB_OVERFLOW = 0x0002
IRQ_COMMIT_DONE = 0x2000

FE_CTRL_FROZEN = 0x77 | (6 << 8) | (6 << 12) | (6 << 16)
TR_CTRL_PRESET = 0x3 | (4 << 8) | (10 << 12)
EQ_CTRL_LOADED = 0x3 | (10 << 8) | (12 << 12) | (6 << 20)
CFO_CTRL_PRESET = 0x3 | (4 << 8) | (4 << 12)
DM_SCALE = 0x1800
LLR_LATENCY_MAX = 320
CDC_LATENCY_MAX = 96
WARMUP_WORDS = 4
FLOAT_MARGIN_DB = 1.0

# Channel dispersion in ps/nm, two thirds of each build's limit or less
DISPERSION = {64: 400.0, 256: 2000.0, 448: 3500.0}

# ADC back-off in dB, with the front-end gain held at its reset preset
BACKOFF = {64: 12.0, 256: 12.0, 448: 12.0}

# Words per case, fewer at the larger builds to keep the run short
WORDS = {64: 1.0, 256: 0.35, 448: 0.2}


def scaled(words):
    """Word count of a case written for N = 64, at least enough for the warm-up."""
    return max(int(round(words * WORDS[N])), 4 * WARMUP_WORDS)


def u16(v):
    return int(v) & 0xFFFF


def u32(v):
    return int(v) & 0xFFFFFFFF


def register_writes(build, coef, cfg, diff=False):
    """Settings for a chain with every loop preset, written while disabled.

    The gain preset is written only where it differs from the reset value of
    the build, so that the chain cases run on the reset value.
    """
    writes = [(A_CTRL, 0), (A_FE_CTRL, FE_CTRL_FROZEN), (A_CD_WIN_INDEX, 0)]
    gain = [int(g) & 0xFFFF for g in cfg.fe.agc_init]
    if any(g != ib_model.agc_init_reset(build) for g in gain):
        writes += [(A_FE_AGC_PRE_X, gain[1] << 16 | gain[0]), (A_FE_AGC_PRE_Y, gain[3] << 16 | gain[2])]
    for pol in range(2):
        for k in range(build.n):
            writes.append((A_CD_WIN_DATA, (u16(coef[pol, k, 1]) << 16) | u16(coef[pol, k, 0])))
    writes.append((A_CD_CTRL, 0x200))
    writes += [(A_TR_CTRL, TR_CTRL_PRESET), (A_TR_PERIOD, u32(cfg.period)), (A_TR_PHASE, u32(cfg.phase))]
    writes.append((A_EQ_TAP_INDEX, 0))
    for f in range(4):
        for t in range(EQ_TAPS):
            writes.append((A_EQ_TAP_DATA, (u16(cfg.taps[f, t, 1]) << 16) | u16(cfg.taps[f, t, 0])))
    writes += [(A_EQ_CTRL, EQ_CTRL_LOADED), (A_CFO_CTRL, CFO_CTRL_PRESET), (A_CFO_FREQ, u32(cfg.cfo_freq)),
               (A_CPR_CTRL, (cfg.cpr_phase << 16) | (cfg.slip_thr << 8) | int(cfg.cpr_bypass)), (A_DM_CTRL, 0x1 | (0x4 if diff else 0)),
               (A_DM_SCALE, cfg.scale), (A_CTRL, CTRL_COMMIT)]
    return writes


# -----------------------------------------------------------------------------
# Channel
# -----------------------------------------------------------------------------
def make_channel(words, disp=0.0, seed=1, snr=None, cfo=0.0, linewidth=0.0, theta=0.0, phi=0.0,
                 phase=0.0, ppm=0.0, carrier_deg=0.0, backoff=12.0, diff=False):
    """ADC codes of a periodic DP-16QAM block, with a static carrier phase."""
    rng = np.random.default_rng(seed)
    p = N // 2
    samples = words * p
    span = samples / SPS * (1 + abs(ppm) * 1e-6)
    count = 2 * (int(math.ceil(span)) // 2 + 8)
    bits = channel.random_bits(rng, count)
    points = sm.differential_points(bits) if diff else channel.qam16_gray(bits)
    field = channel.jones(theta, phi) @ points.T
    fine = channel.shape_fine(field, 0.1, disp)
    times = (np.arange(samples) + phase) / SPS * (1 + ppm * 1e-6)
    rx = channel.sample_periodic(fine, times)
    rx = rx * channel.carrier(rx.shape[1], cfo, linewidth, rng) * np.exp(1j * np.deg2rad(carrier_deg))
    rx = channel.add_noise(rx, snr, rng)
    lanes = np.stack([rx[0].real, rx[0].imag, rx[1].real, rx[1].imag])
    codes, _ = channel.quantize(lanes, backoff)
    adc = codes.reshape(4, words, p).transpose(1, 0, 2)
    return dict(adc=adc, bits=bits, points=points, count=count)


def write_adc(path, adc):
    p = adc.shape[2]
    digits = 4 * p * 6 // 4
    codes = adc.transpose(1, 0, 2).reshape(4, -1)
    with open(path, "w") as f:
        for word in channel.pack_words(codes, p):
            f.write(f"{word:0{digits}x}\n")


# -----------------------------------------------------------------------------
# Alignment and taps
# -----------------------------------------------------------------------------
def timing_preset(build, phase, ppm=0.0):
    """NCO period and phase that put symbol j on channel symbol j + offset."""
    sps = SPS / (1 + ppm * 1e-6)
    period = int(round(sps * 2**28))
    start = -sm.TR_DELAY - build.n / 4 + phase
    offset = math.ceil(start / sps)
    frac = offset * sps - start
    if frac >= 1.0:
        offset -= 1
        frac -= sps
    assert 0.0 <= frac < 1.0, frac
    return period, int(round(frac * 2**32)) & 0xFFFFFFFF, offset


def train_taps(build, coef, cfg, chan, offset):
    """Least-squares 2x2 taps on the noiseless float chain, quantized to Q2.14."""
    fe = ib_model.FrontEnd(build, cfg.fe)
    fe_re, fe_im, _ = fe.run(chan["adc"])
    words = fe_re.shape[0]
    cdc = ib_model.cdc_run(build, fe_re, fe_im, np.broadcast_to(coef, (words,) + coef.shape), exact=True)
    x = (cdc["out_re"] + 1j * cdc["out_im"]).transpose(1, 0, 2).reshape(2, -1)
    timing = sm.Timing(build, cfg.period, cfg.phase)
    count = int((x.shape[1] - 40) / SPS)
    pos = timing.exact_positions(count)
    y = sm.sinc_interpolate(x, np.stack([pos, pos + timing.period / 2.0**29], axis=-1).reshape(-1))
    # The equalizer input is the interpolant, which drops the low bits of the
    # CDC output scale
    u = y.reshape(2, -1) / 2.0 ** (sm.WE - sm.W_INTERP)
    c = (EQ_TAPS - 1) // 2
    n = np.arange(200, count - 40)
    rows = np.concatenate([np.stack([u[pol, 2 * n + c - t] for t in range(EQ_TAPS)], axis=1)
                           for pol in range(2)], axis=1) / 2.0 ** sm.eq_shift(sm.W_TAP)
    target = chan["points"][(n + offset) % chan["count"]].T * sm.SYM_UNIT
    # The half-symbol samples leave the band edge empty, so a small ridge
    # keeps the taps bounded on a noiseless record.
    gram = rows.conj().T @ rows
    gram += 1e-3 * np.trace(gram).real / gram.shape[0] * np.eye(gram.shape[0])
    taps = np.zeros((4, EQ_TAPS, 2), dtype=np.int64)
    for out in range(2):
        w = np.linalg.solve(gram, rows.conj().T @ target[out])
        for inp in range(2):
            wi = w[inp * EQ_TAPS:(inp + 1) * EQ_TAPS]
            taps[2 * out + inp, :, 0] = np.round(wi.real)
            taps[2 * out + inp, :, 1] = np.round(wi.imag)
    assert np.abs(taps).max() < 1 << (sm.W_TAP - 1), np.abs(taps).max()
    return taps


def align(llr, chan, offset, first, diff):
    """Check the symbol offset by correlation and find the quadrant rotations.

    Output stream symbol m carries TR symbol m - H - D, so channel symbol
    m - H - D + offset. The offset is confirmed by the best match over a
    range of shifts, and the phase search leaves each polarization with its
    own multiple of 90 degrees, found as the best of the four.
    """
    delay = sm.CPR_H + sm.eq_delay(EQ_TAPS)
    j = llr.shape[1]
    m = np.arange(first, j)
    decided = (llr < 0).astype(np.int64)
    best = None
    for shift in range(-3, 4):
        k = (m - delay + offset + shift) % chan["count"]
        errors = 0
        rotation = []
        ref = []
        for pol in range(2):
            options = []
            for rot in range(1 if diff else 4):
                if diff:
                    bits = chan["bits"][k, pol]
                else:
                    pts = chan["points"][k, pol] * (1j ** rot)
                    bits = np.array([sm.point_bits(v) for v in pts])
                options.append((int(np.sum(decided[pol, m] != bits)), rot, bits))
            e, rot, bits = min(options, key=lambda o: o[0])
            errors += e
            rotation.append(rot)
            ref.append(bits)
        if best is None or errors < best[0]:
            best = (errors, shift, rotation, np.stack(ref))
    return best


# -----------------------------------------------------------------------------
# Scenario pieces
# -----------------------------------------------------------------------------
class Scenario:
    def __init__(self, out, name):
        self.out = Path(out)
        self.name = name
        self.script = []
        self.log = {}
        self.build = ib_model.Build(n=N)
        self.bank = 0

    def line(self, text):
        self.script.append(text)

    def write(self):
        (self.out / "script.txt").write_text("\n".join(self.script) + "\n")
        (self.out / "summary.json").write_text(json.dumps(self.log, indent=2))
        for key, value in self.log.items():
            print(f"{key}: {value}")


def chain_case(sc, tag, words, disp=None, seed=1, snr=25.0, cfo=0.0, linewidth=0.0, theta=35.0,
               phi=25.0, phase=0.3, ppm=0.0, carrier_deg=27.0, diff=False, period_override=None,
               cfo_preset=None, backoff=None, adc=None):
    """One programmed stimulus with its expected files, prefixed by tag."""
    b = sc.build
    if disp is None:
        disp = DISPERSION[N]
    if backoff is None:
        backoff = BACKOFF[N]
    assert abs(disp) <= b.cd_limit, (disp, b.cd_limit)
    coef = ib_model.cd_bank(b, disp)
    period, tr_phase, offset = timing_preset(b, phase, ppm)
    cfg = sm.ChainConfig(period=period, phase=tr_phase, scale=DM_SCALE, diff=diff, fe=ib_model.FeConfig.held(b))
    clean = make_channel(words, disp, seed, None, 0.0, 0.0, theta, phi, phase, ppm, 0.0, backoff, diff)
    cfg.taps = train_taps(b, coef, cfg, clean, offset)
    chan = make_channel(words, disp, seed, snr, cfo, linewidth, theta, phi, phase, ppm, carrier_deg,
                        backoff, diff)
    if adc is not None:
        chan["adc"] = adc
    cfg.cfo_freq = 0 if cfo_preset is None else cfo_preset
    if period_override is not None:
        cfg.period = period_override
    fixed = sm.run_fixed(b, chan["adc"], coef, cfg, eq_taps=EQ_TAPS)
    case = dict(coef=coef, cfg=cfg, chan=chan, fixed=fixed, offset=offset)
    write_adc(sc.out / f"{tag}_adc.hex", chan["adc"])
    with open(sc.out / f"{tag}_regs.txt", "w") as f:
        for addr, data in register_writes(b, coef, cfg, diff):
            f.write(f"{addr:03x} {data:08x}\n")
    with open(sc.out / f"{tag}_llr.hex", "w") as f:
        digits = 2 * b.s * 4 * 6 // 4
        for word in fixed["words"]:
            f.write(f"{word:0{digits}x}\n")
    sc.log[f"{tag}.llr_words"] = len(fixed["words"])
    sc.log[f"{tag}.drops"] = int(fixed["drops"])
    sc.log[f"{tag}.sat"] = [int(v) for v in fixed["sat"]]
    return case


def quality_files(sc, tag, case, diff=False):
    """Hard-decision bits, noiseless LLRs and the SNR floor from the float chain."""
    b = sc.build
    fixed = case["fixed"]
    chan = case["chan"]
    llr = fixed["llr"]
    first = WARMUP_WORDS * b.s
    errors, shift, rot, ref = align(llr, chan, case["offset"], first, diff)
    sc.log[f"{tag}.model_bit_errors"] = errors
    sc.log[f"{tag}.alignment"] = dict(offset=case["offset"], shift=shift, rotation=rot)
    if shift != 0:
        raise SystemExit(f"{tag}: correlation peak at shift {shift}, the documented delays give 0")
    if errors:
        raise SystemExit(f"{tag}: the model itself makes {errors} bit errors, so the case is not a valid check")
    j = llr.shape[1]
    m = np.arange(first, j)
    with open(sc.out / f"{tag}_bits.txt", "w") as f:
        for i, mm in enumerate(m):
            bx = "".join(str(v) for v in ref[0, i])
            by = "".join(str(v) for v in ref[1, i])
            f.write(f"{mm} {bx} {by}\n")
    if diff:
        return
    delay = sm.CPR_H + sm.eq_delay(EQ_TAPS)
    k_all = (np.arange(j) - delay + case["offset"]) % chan["count"]
    points = chan["points"][k_all].T * (1j ** np.array(rot))[:, None]
    ref_llr = sm.reference_llr(points, DM_SCALE)
    with open(sc.out / f"{tag}_snr.txt", "w") as f:
        for mm in m:
            f.write(f"{mm} {ref_llr[0, mm, 0]} {ref_llr[0, mm, 2]} {ref_llr[1, mm, 0]} {ref_llr[1, mm, 2]}\n")

    # Float chain with the same settings, on the unrotated reference
    reference = chan["points"][(np.arange(j) - sm.eq_delay(EQ_TAPS) + case["offset"]) % chan["count"]].T
    z = sm.run_float(b, fixed["fe_re"], fixed["fe_im"], case["coef"], case["cfg"], j, reference, EQ_TAPS)
    z = z * (1j ** np.array(rot))[:, None]
    float_llr = sm.float_llr(z, DM_SCALE)
    float_q, _ = sm.demap(np.round(z.real).astype(np.int64), np.round(z.imag).astype(np.int64), DM_SCALE)
    snr_float = sm.sign_llr_snr(float_llr[:, first:], ref_llr[:, first:])
    snr_float_q = sm.sign_llr_snr(float_q[:, first:], ref_llr[:, first:])
    snr_fixed = sm.sign_llr_snr(llr[:, first:], ref_llr[:, first:])
    sym_float = sm.symbol_snr(z[:, first:], points[:, first:])
    cpr = fixed["cpr"]
    sym_fixed = sm.symbol_snr(cpr.re[:, first:] + 1j * cpr.im[:, first:], points[:, first:])
    sc.log[f"{tag}.snr_llr_float_db"] = round(float(snr_float), 2)
    sc.log[f"{tag}.snr_llr_float_rounded_db"] = round(float(snr_float_q), 2)
    sc.log[f"{tag}.snr_llr_fixed_model_db"] = round(float(snr_fixed), 2)
    sc.log[f"{tag}.snr_symbol_float_db"] = round(float(sym_float), 2)
    sc.log[f"{tag}.snr_symbol_fixed_model_db"] = round(float(sym_fixed), 2)
    sc.log[f"{tag}.snr_floor_db"] = round(float(snr_float_q - FLOAT_MARGIN_DB), 2)
    if snr_fixed < snr_float_q - FLOAT_MARGIN_DB:
        raise SystemExit(f"{tag}: the model itself is below the SNR floor")
    return snr_float_q - FLOAT_MARGIN_DB


def latency_file(sc, tag, case):
    fixed = case["fixed"]
    s = sc.build.s
    source = fixed["source"]
    with open(sc.out / f"{tag}_lat.txt", "w") as f:
        for w in range(len(fixed["words"])):
            f.write(f"{w} {source[w * s + s - 1]}\n")


def cdc_file(sc, tag, case):
    """CDC output words of the model, packed as the port of the dispersion compensator."""
    cdc = case["fixed"]["cdc"]
    b = sc.build
    we = ib_model.WE
    mask = (1 << we) - 1
    digits = 2 * b.p * 2 * we // 4
    with open(sc.out / f"{tag}_cdc.hex", "w") as f:
        for w in range(cdc["out_re"].shape[0]):
            word = 0
            for pol in range(2):
                for k in range(b.p):
                    pair = ((int(cdc["out_im"][w, pol, k]) & mask) << we) | (int(cdc["out_re"][w, pol, k]) & mask)
                    word |= pair << (2 * we * (pol * b.p + k))
            f.write(f"{word:0{digits}x}\n")
    sc.log[f"{tag}.cdc_words"] = int(cdc["out_re"].shape[0])


def start_case(sc, tag, gap=(0, 0, 0), program=True):
    """Program from reset, enable with a status read in the first cycle after."""
    mask = STATUS_BANK | STATUS_DP_ACTIVE
    if program:
        sc.line(f"load {tag}_adc.hex")
        sc.line(f"prog {tag}_regs.txt")
        sc.bank ^= 1
        sc.line(f"r {A_IRQ_STATUS:03x} {IRQ_COMMIT_DONE:08x} {IRQ_COMMIT_DONE:08x}")
    bank = STATUS_BANK if sc.bank else 0
    sc.line(f"r {A_STATUS:03x} {bank:08x} {mask:08x}")
    sc.line("clear")
    sc.line(f"w {A_CTRL:03x} {CTRL_ENABLE:08x}")
    sc.line(f"r {A_STATUS:03x} {bank | STATUS_DP_ACTIVE:08x} {mask:08x}")
    sc.line("gap {} {} {}".format(*gap))


def finish_case(sc, tag, case, words, snr_floor=None, latency=False):
    sc.line(f"play {words}")
    sc.line("flush 800")
    sc.line(f"dump {tag}_design.hex")
    sc.line(f"llr {tag}_llr.hex {len(case['fixed']['words'])}")
    sc.line(f"ber {tag}_bits.txt")
    if snr_floor is not None:
        sc.line(f"snr {tag}_snr.txt {snr_floor:.2f}")
    if latency:
        sc.line(f"lat {tag}_lat.txt {LLR_LATENCY_MAX}")
        sc.line(f"cdc {tag}_cdc.hex {CDC_LATENCY_MAX}")


def disable(sc):
    sc.line(f"w {A_CTRL:03x} 00000000")


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
def scenario_chain(sc):
    words = scaled(120)
    case = chain_case(sc, "chain", words)
    floor = quality_files(sc, "chain", case)
    latency_file(sc, "chain", case)
    cdc_file(sc, "chain", case)
    gaps = [(0, 0, 0), (1, 22, 23), (2, 7, 900000), (3, 5, 3), (2, 11, 600000)]
    sc.line("rst 8")
    for i, gap in enumerate(gaps):
        if i:
            disable(sc)
        start_case(sc, "chain", gap, program=(i == 0))
        finish_case(sc, "chain", case, words, floor, latency=(i == 0))
    sc.line(f"w {A_STATS_CTRL:03x} 00000001")
    sc.line(f"r {A_DROP_COUNT:03x} 00000000 ffffffff")
    sc.line(f"r {A_IRQ_STATUS:03x} 00000000 {IRQ_GB_OVERFLOW:08x}")


def scenario_rate(sc):
    words = scaled(120)
    exact = chain_case(sc, "exact", words, ppm=0.0)
    period_exact = exact["cfg"].period
    sc.log["exact.period"] = hex(period_exact)
    floor = quality_files(sc, "exact", exact)
    latency_file(sc, "exact", exact)
    cdc_file(sc, "exact", exact)
    slow = chain_case(sc, "slow", words, ppm=-400.0)
    sc.log["slow.period"] = hex(slow["cfg"].period)
    quality_files(sc, "slow", slow)
    # Below the limit: the same ADC words with a period 1.5 percent short
    short = int(round(SPS * (1 - 0.015) * 2**28))
    over = chain_case(sc, "over", words, ppm=0.0, period_override=short, adc=exact["chan"]["adc"])
    sc.log["over.period"] = hex(short)
    if over["fixed"]["drops"] == 0:
        raise SystemExit("overflow case gives no drop in the model")

    sc.line("rst 8")
    start_case(sc, "exact")
    finish_case(sc, "exact", exact, words, floor, latency=True)
    sc.line(f"w {A_STATS_CTRL:03x} 00000001")
    sc.line(f"r {A_DROP_COUNT:03x} 00000000 ffffffff")
    sc.line(f"r {A_IRQ_STATUS:03x} 00000000 {IRQ_GB_OVERFLOW:08x}")
    disable(sc)
    start_case(sc, "slow")
    finish_case(sc, "slow", slow, words)
    sc.line(f"w {A_STATS_CTRL:03x} 00000001")
    sc.line(f"r {A_DROP_COUNT:03x} 00000000 ffffffff")
    sc.line(f"r {A_IRQ_STATUS:03x} 00000000 {IRQ_GB_OVERFLOW:08x}")
    disable(sc)
    start_case(sc, "over")
    sc.line(f"play {words}")
    sc.line("flush 800")
    sc.line(f"llr over_llr.hex {len(over['fixed']['words'])}")
    sc.line(f"w {A_STATS_CTRL:03x} 00000001")
    sc.line(f"r {A_DROP_COUNT:03x} {over['fixed']['drops']:08x} ffffffff")
    sc.line(f"r {A_IRQ_STATUS:03x} {IRQ_GB_OVERFLOW:08x} {IRQ_GB_OVERFLOW:08x}")


def scenario_cfo(sc):
    words = 150
    b = sc.build
    cfo_hz = 1.95e9
    base = cfo_hz / BAUD
    chosen = None
    for residual_deg in np.arange(0.20, 0.45, 0.01):
        preset = int(round((base - residual_deg / 360) * 2**32))
        case = chain_case(sc, "cfo", words, disp=0.0, snr=25.0, cfo=cfo_hz, linewidth=100e3, carrier_deg=40.0,
                          diff=True, cfo_preset=preset)
        step = case["fixed"]["cpr"].step
        lanes = np.nonzero(step[:, WARMUP_WORDS * b.s:])
        seam = [(int(p), int(c) + WARMUP_WORDS * b.s) for p, c in zip(*lanes)
                if (int(c) + WARMUP_WORDS * b.s) % b.s == 0]
        if seam:
            chosen = (residual_deg, preset, case, seam)
            break
    if chosen is None:
        raise SystemExit("no residual frequency puts a quadrant step at a word seam")
    residual_deg, preset, case, seam = chosen
    sc.log["cfo.residual_deg_per_symbol"] = round(float(residual_deg), 3)
    sc.log["cfo.preset"] = hex(preset)
    sc.log["cfo.seam_steps"] = seam
    sc.log["cfo.steps"] = int(np.count_nonzero(case["fixed"]["cpr"].step))
    quality_files(sc, "cfo", case, diff=True)
    sc.line("rst 8")
    start_case(sc, "cfo")
    finish_case(sc, "cfo", case, words)


def scenario_fullscale(sc):
    words = scaled(60)
    b = sc.build
    rng = np.random.default_rng(11)
    adc = np.where(rng.integers(0, 2, size=(words, 4, b.p)) > 0, 31, -32).astype(np.int64)
    adc[::7] = -32
    case = chain_case(sc, "full", words, adc=adc)
    sat = case["fixed"]["sat"]
    sc.line("rst 8")
    start_case(sc, "full")
    sc.line(f"play {words}")
    sc.line("flush 800")
    sc.line(f"llr full_llr.hex {len(case['fixed']['words'])}")
    sc.line(f"r {A_IRQ_STATUS:03x} {IRQ_SAT:08x} {IRQ_SAT:08x}")
    sc.line(f"w {A_STATS_CTRL:03x} 00000001")
    for k in range(10):
        sc.line(f"r {A_SAT + 4 * k:03x} {int(sat[k]):08x} ffffffff")
    if not sat.any():
        raise SystemExit("full-scale words saturate no stage in the model")


def scenario_reset(sc):
    words = scaled(80)
    case = chain_case(sc, "rs", words)
    quality_files(sc, "rs", case)
    sc.line("rst 8")
    start_case(sc, "rs")
    finish_case(sc, "rs", case, words)

    # Chip reset in mid-traffic, an ID read held across it
    sc.line(f"playbg {words}")
    sc.line("wait 40")
    sc.line("rst 6")
    sc.line("waitdone")
    sc.bank = 0
    start_case(sc, "rs")
    finish_case(sc, "rs", case, words)

    # Datapath reset, then the enable, each in mid-traffic
    for hold in (CTRL_ENABLE | CTRL_DP_RESET, 0):
        sc.line(f"playbg {words}")
        sc.line("wait 45")
        sc.line(f"w {A_CTRL:03x} {hold:08x}")
        sc.line("clear")
        sc.line("waitdone")
        sc.line("wait 300")
        sc.line("nollr")
        sc.line(f"r {A_TR_PERIOD:03x} {case['cfg'].period:08x} ffffffff")
        sc.line(f"w {A_CTRL:03x} {CTRL_ENABLE:08x}")
        sc.line(f"r {A_STATUS:03x} {STATUS_BANK | STATUS_DP_ACTIVE:08x} {STATUS_BANK | STATUS_DP_ACTIVE:08x}")
        finish_case(sc, "rs", case, words)

    # ADC words running into each release. The play starts one clock before
    # the write to CTRL, whose access phase ends two clocks later, so words 0
    # and 1 fall in reset and word 2 is taken in the first clock after it.
    dropped = 2
    b = sc.build
    first = sm.run_fixed(b, case["chan"]["adc"][dropped:], case["coef"], case["cfg"], eq_taps=EQ_TAPS)
    with open(sc.out / "rs_release_llr.hex", "w") as f:
        for word in first["words"]:
            f.write(f"{word:0{2 * b.s * 4 * 6 // 4}x}\n")
    for hold in (CTRL_ENABLE | CTRL_DP_RESET, 0):
        sc.line(f"w {A_CTRL:03x} {hold:08x}")
        sc.line("wait 300")
        sc.line("clear")
        sc.line(f"playbg {words}")
        sc.line(f"w {A_CTRL:03x} {CTRL_ENABLE:08x}")
        sc.line("waitdone")
        sc.line("flush 800")
        sc.line(f"llr rs_release_llr.hex {len(first['words'])}")


def scenario_timing(sc):
    """Small codes, a pure-delay bank, centre spike, CFO zero and the phase
    search bypassed at zero, so that at the largest LLR scale each sign-bit
    LLR is the negated on-time interpolant of the timing unit, times the gain
    of the equalizer from the interpolant to the symbol scale."""
    words = 40
    b = sc.build
    rng = np.random.default_rng(5)
    adc = rng.integers(-1, 2, size=(words, 4, b.p))
    coef = ib_model.delay_bank(b, 29)
    for tag, period, phase in (("preset", 0x13333333, 0x40000000), ("default", sm.TR_DEFAULT_PERIOD, 0)):
        cfg = sm.ChainConfig(period=period, phase=phase, scale=0xFFFF, cpr_bypass=True,
                             taps=sm.spike_taps(EQ_TAPS))
        fixed = sm.run_fixed(b, adc, coef, cfg)
        tr = fixed["tr"]
        delay = sm.CPR_H + sm.eq_delay(EQ_TAPS)
        llr = fixed["llr"]
        j = llr.shape[1] - delay
        gain = 1 << (sm.W_SYM - sm.W_INTERP)
        if not (np.all(-llr[:, delay:, 0] == gain * tr.re[:, fixed["kept"][:j], 0])
                and np.all(-llr[:, delay:, 2] == gain * tr.im[:, fixed["kept"][:j], 0])):
            raise SystemExit("the LLRs do not carry the interpolants exactly; reduce the codes")
        write_adc(sc.out / f"{tag}_adc.hex", adc)
        with open(sc.out / f"{tag}_regs.txt", "w") as f:
            for addr, data in register_writes(b, coef, cfg):
                f.write(f"{addr:03x} {data:08x}\n")
        with open(sc.out / f"{tag}_llr.hex", "w") as f:
            for word in fixed["words"]:
                f.write(f"{word:0{2 * b.s * 4 * 6 // 4}x}\n")
        sc.log[f"{tag}.first_symbol_sample"] = round(float(tr.positions[0]), 4)
        sc.log[f"{tag}.llr_words"] = len(fixed["words"])
        sc.line("rst 8")
        sc.line(f"load {tag}_adc.hex")
        sc.line(f"prog {tag}_regs.txt")
        # the period status follows a commit made in reset within 5 clocks
        sc.line("wait 8")
        sc.line(f"r 0d0 {period:08x} ffffffff")
        sc.line("clear")
        sc.line(f"w {A_CTRL:03x} {CTRL_ENABLE:08x}")
        sc.line(f"r 0d0 {period:08x} ffffffff")
        sc.line(f"play {words}")
        sc.line("flush 800")
        sc.line(f"r 0d0 {period:08x} ffffffff")
        sc.line(f"llr {tag}_llr.hex {len(fixed['words'])}")


def scenario_commit_enable(sc):
    """Commit in datapath reset, then ENABLE in the very next transfer.

    The register file ends with the commit, so the write of ENABLE follows it
    back to back and the release comes two clocks after the commit. The
    timing preset differs from the reset period and phase, and every LLR
    word must follow the committed preset.
    """
    words = scaled(120)
    case = chain_case(sc, "ce", words, ppm=-400.0)
    period = case["cfg"].period
    phase = case["cfg"].phase
    sc.log["ce.period"] = hex(period)
    sc.log["ce.phase"] = hex(phase)
    if period == sm.TR_DEFAULT_PERIOD or phase == 0:
        raise SystemExit("the preset equals the reset period or phase, so a lost commit would not show")
    quality_files(sc, "ce", case)
    sc.line("rst 8")
    sc.line("load ce_adc.hex")
    sc.line("clear")
    sc.line("prog ce_regs.txt")
    sc.line(f"w {A_CTRL:03x} {CTRL_ENABLE:08x}")
    sc.line(f"playbg {words}")
    # TR_PERIOD_RD shows a commit 5 clocks after it (register description,
    # section 4.7), so the read waits for that before it samples
    sc.line("wait 4")
    sc.line(f"r {A_TR_PERIOD_RD:03x} {period:08x} ffffffff")
    sc.line("waitdone")
    sc.line("flush 800")
    sc.line(f"r {A_TR_PERIOD_RD:03x} {period:08x} ffffffff")
    sc.line(f"llr ce_llr.hex {len(case['fixed']['words'])}")
    sc.line("ber ce_bits.txt")


# Windows of the SNR estimate at the demapper input, in words
SNR_WINDOW_WORDS = 16


def scenario_snr_release(sc):
    """SNR_EST after a release, once window 1 has ended and before window 2.

    The release is a start, so window 0 is stale and SNR_EST holds the
    estimate over window 1 alone, with the integer conversion of the
    demapper model.
    """
    words = 36
    b = sc.build
    case = chain_case(sc, "sr", words)
    fixed = case["fixed"]
    count = len(fixed["words"])
    if not 2 * SNR_WINDOW_WORDS <= count < 3 * SNR_WINDOW_WORDS:
        raise SystemExit(f"{count} LLR words, window 1 must end and window 2 must not")
    cpr = fixed["cpr"]
    part = slice(SNR_WINDOW_WORDS * b.s, 2 * SNR_WINDOW_WORDS * b.s)
    expected = 0
    both = 0
    for p in range(2):
        y = cpr.re[p, part] + 1j * cpr.im[p, part]
        esum, psum, csum = snr_model.powers(y)
        expected |= (snr_model.snr_db(psum, esum, csum) & 0xFFFF) << (16 * p)
        y = cpr.re[p, :part.stop] + 1j * cpr.im[p, :part.stop]
        esum, psum, csum = snr_model.powers(y)
        both |= (snr_model.snr_db(psum, esum, csum) & 0xFFFF) << (16 * p)
    sc.log["sr.llr_words"] = count
    sc.log["sr.snr_est_window1"] = f"{expected:08x}"
    sc.log["sr.snr_est_windows01"] = f"{both:08x}"
    if expected == both:
        raise SystemExit("windows 0 and 1 give the estimate of window 1 alone, so the case shows nothing")
    sc.line("rst 8")
    start_case(sc, "sr", gap=(2, 19, 600000))
    sc.line(f"play {words}")
    sc.line("flush 800")
    sc.line(f"llr sr_llr.hex {count}")
    sc.line(f"w {A_STATS_CTRL:03x} 00000001")
    sc.line(f"r {A_SNR_EST:03x} {expected:08x} ffffffff")


def scenario_reset_word(sc):
    """Chip reset from a clock in which an LLR word is due.

    A first run keeps the clock of every LLR word from the start of its
    play. The second run repeats it from the chip reset and drives i_rst_n
    low for four clocks from the clock of the middle word, with an ID read
    held across, and the chain then runs again from a new enable.

    From the release to the new enable the datapath stays in reset, because
    ENABLE resets to 0, and no LLR word may leave (Interface specification,
    sections 5.2 and 5.3). The word that a write resetting the datapath can
    let through in its first cycle does not arise, because the reset comes
    from i_rst_n. The span is checked up to the play after the enable.
    """
    words = scaled(80)
    case = chain_case(sc, "rw", words)
    quality_files(sc, "rw", case)
    count = len(case["fixed"]["words"])
    index = count // 2
    sc.log["rw.reset_word"] = index
    for run in range(2):
        sc.line("rst 8")
        sc.bank = 0
        start_case(sc, "rw")
        sc.line(f"playbg {words}")
        if run == 0:
            sc.line("waitdone")
            sc.line("flush 800")
            sc.line(f"llr rw_llr.hex {count}")
            sc.line("keeptimes")
        else:
            sc.line(f"rstword {index} 4")
            sc.line("waitdone")
    sc.bank = 0
    start_case(sc, "rw")
    sc.line("quiet rw_release")
    finish_case(sc, "rw", case, words)


SCENARIOS = dict(timing=scenario_timing, chain=scenario_chain, rate=scenario_rate, cfo=scenario_cfo,
                 fullscale=scenario_fullscale, reset=scenario_reset, commitenable=scenario_commit_enable,
                 resetword=scenario_reset_word, snrrelease=scenario_snr_release)


def main():
    global N, EQ_TAPS
    parser = argparse.ArgumentParser(description="top-level test stimulus")
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("out")
    parser.add_argument("--n", type=int, default=N, choices=sorted(DISPERSION))
    parser.add_argument("--taps", type=int, default=EQ_TAPS, choices=(7, 15, 21))
    args = parser.parse_args()
    N = args.n
    EQ_TAPS = args.taps
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    sc = Scenario(out, args.scenario)
    SCENARIOS[args.scenario](sc)
    sc.write()


if __name__ == "__main__":
    main()
