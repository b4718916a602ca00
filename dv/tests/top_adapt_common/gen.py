#!/usr/bin/env python3
# =============================================================================
# gen.py : adaptive chain stimulus, register script and float bounds
# =============================================================================
"""Write the script, the ADC words and the bounds of one top-level scenario.

Usage: gen.py SCENARIO BUILD_DIR [--n N]

The chain runs with the timing loop, the equalizer and the phase search
adapting from their presets. The demapper scale is set by register, so that
every LLR word gives back the demapper-input symbols: the inner-bit LLR is
14 (|x| - 2) at DM_SCALE = 0x3800, x in level units, and the sign bit gives
the sign. The SNR bound is the float chain's SNR on the same ADC words at the
same loop settings less 0.6 dB, and the convergence bound is the float
chain's convergence time in words (two windows of 32 words in a row within
0.5 dB of the final SNR), with a margin of a quarter plus 64 words.
"""

import argparse
import json
import sys
import warnings
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import channel  # noqa: E402
import ib_model  # noqa: E402
import ib_eq_adapt_model as em  # noqa: E402
import ib_loop_model as lm  # noqa: E402
import ib_sym_model as sm  # noqa: E402

warnings.simplefilter("ignore")

N = 64
P = N // 2
S = 7 * P // 8
EQ_TAPS = 15
WINDOW_WORDS = 32
CHAIN_MARGIN_DB = 0.6
CONV_FACTOR = 1.25
CONV_EXTRA = 64
DUTY_PPM = 957000

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
A_FE_CTRL = 0x040
A_FE_AGC_PRE_X = 0x058
A_FE_AGC_PRE_Y = 0x05C
A_CFO_CTRL = 0x140
A_CFO_FREQ = 0x144
A_CTRL = 0x010
A_STATUS = 0x014
A_IRQ_STATUS = 0x018
A_CD_CTRL = 0x080
A_CD_WIN_INDEX = 0x08C
A_CD_WIN_DATA = 0x090
A_TR_CTRL = 0x0C0
A_TR_BINS = 0x0C4
A_TR_PERIOD = 0x0C8
A_TR_PHASE = 0x0CC
A_TR_PERIOD_RD = 0x0D0
A_EQ_CTRL = 0x100
A_EQ_SWITCH = 0x104
A_EQ_SING = 0x114
A_EQ_TAP_INDEX = 0x118
A_EQ_TAP_DATA = 0x11C
A_EQ_SNAP_CTRL = 0x120
A_EQ_STATUS = 0x12C
A_DM_CTRL = 0x1C0
A_DM_SCALE = 0x1C4
A_ACQ_CTRL = 0x200
A_STATS_CTRL = 0x240
A_SING_COUNT = 0x254
A_DROP_COUNT = 0x258

CTRL_ENABLE = 0x001
CTRL_DP_RESET = 0x002
CTRL_COMMIT = 0x100
STATUS_DP_ACTIVE = 0x100
IRQ_GB_OVERFLOW = 0x0002
IRQ_SINGULAR = 0x0080
IRQ_COMMIT_DONE = 0x2000
DM_SCALE = 0x3800
FE_CTRL_FROZEN = 0x77 | 6 << 8 | 6 << 12 | 6 << 16
# The gain loops are frozen at their register value of 1.0, because a frozen
# loop never takes the statistics preset, and everything else in the front
# end is at its reset value. The scenarios other than converge hold the gain
# and frequency loops, so that they test the timing and equalizer loops.
FE_CTRL_AGC_HELD = 0x4 | 8 << 8 | 8 << 12 | 6 << 16
# Gain preset of 1.0 in both lanes of a register. It is written, because the
# reset value depends on the build.
FE_AGC_PRE_UNIT = 0x1000_1000
PERIOD_DEFAULT = 0x12492492


def tr_ctrl(freeze=0, preset=1, kp=4, ki=10):
    return freeze | preset << 1 | kp << 8 | ki << 12


def eq_ctrl(freeze=0, load=0, mode=0, mu_cma=9, mu_rde=11, leak=0, sing_k=6):
    return freeze | load << 1 | mode << 4 | mu_cma << 8 | mu_rde << 12 | leak << 16 | sing_k << 20


# -----------------------------------------------------------------------------
# Settings shared by the design and the float chain
# -----------------------------------------------------------------------------
LOOP = dict(kp=4, ki=10, bin_lo=25, bin_hi=31, mu_cma=9, mu_rde=11, switch_words=256, switch_err=0.0)

EQ_MODE_CMA = 1
EQ_MODE_RDE = 2


def set_size(n):
    global N, P, S
    N, P, S = n, n // 2, 7 * (n // 2) // 8


def float_config(loop=None):
    return lm.LoopConfig(n=N, eq_taps=EQ_TAPS, **(loop or LOOP))


def program(build, eq=None, window=None, fe=None, cfo_hold=False, loop=None):
    """Register writes from the chip reset, datapath disabled, ending with a commit."""
    loop = loop or LOOP
    writes = [(A_CTRL, 0), (A_CD_WIN_INDEX, 0), (A_FE_AGC_PRE_X, FE_AGC_PRE_UNIT), (A_FE_AGC_PRE_Y, FE_AGC_PRE_UNIT)]
    if fe is not None:
        writes.append((A_FE_CTRL, fe))
    if cfo_hold:
        writes += [(A_CFO_CTRL, 0x3), (A_CFO_FREQ, 0)]
    coef = ib_model.delay_bank(build)
    for pol in range(2):
        for k in range(build.n):
            writes.append((A_CD_WIN_DATA, (int(coef[pol, k, 1]) & 0xFFFF) << 16 | (int(coef[pol, k, 0]) & 0xFFFF)))
    writes.append((A_CD_CTRL, 0x200))
    writes += [(A_TR_CTRL, tr_ctrl(kp=loop["kp"], ki=loop["ki"])),
               (A_TR_BINS, loop["bin_lo"] | loop["bin_hi"] << 16),
               (A_TR_PERIOD, PERIOD_DEFAULT), (A_TR_PHASE, 0)]
    if window is not None:
        writes.append((A_EQ_TAP_INDEX, 0))
        for f in range(4):
            for t in range(EQ_TAPS):
                writes.append((A_EQ_TAP_DATA, (int(window[f, t, 1]) & 0xFFFF) << 16 | (int(window[f, t, 0]) & 0xFFFF)))
    if eq is None:
        eq = eq_ctrl(mu_cma=loop["mu_cma"], mu_rde=loop["mu_rde"], leak=loop.get("leak", 0),
                     sing_k=loop.get("sing_k", 6))
    writes += [(A_EQ_CTRL, eq),
               (A_EQ_SWITCH, loop["switch_words"] | int(loop["switch_err"] * 256) << 16),
               (A_DM_CTRL, 0x1), (A_DM_SCALE, DM_SCALE), (A_ACQ_CTRL, 0), (A_CTRL, CTRL_COMMIT)]
    return writes


def program_reset(build):
    """Register writes that leave every loop register at its reset value: the
    delay bank, the demapper scale and the commit."""
    writes = [(A_CTRL, 0), (A_CD_WIN_INDEX, 0)]
    coef = ib_model.delay_bank(build)
    for pol in range(2):
        for k in range(build.n):
            writes.append((A_CD_WIN_DATA, (int(coef[pol, k, 1]) & 0xFFFF) << 16 | (int(coef[pol, k, 0]) & 0xFFFF)))
    writes += [(A_CD_CTRL, 0x200), (A_DM_CTRL, 0x1), (A_DM_SCALE, DM_SCALE), (A_CTRL, CTRL_COMMIT)]
    return writes


def write_adc(path, adc):
    digits = 4 * P * 6 // 4
    codes = adc.transpose(1, 0, 2).reshape(4, -1)
    with open(path, "w") as f:
        for word in channel.pack_words(codes, P):
            f.write(f"{word:0{digits}x}\n")


# -----------------------------------------------------------------------------
# Scenario pieces
# -----------------------------------------------------------------------------
class Scenario:
    def __init__(self, out):
        self.out = Path(out)
        self.script = []
        self.log = {}
        self.build = ib_model.Build(n=N)

    def line(self, text):
        self.script.append(text)

    def regs(self, tag, writes):
        with open(self.out / f"{tag}_regs.txt", "w") as f:
            for addr, data in writes:
                f.write(f"{addr:03x} {data:08x}\n")
        self.line(f"prog {tag}_regs.txt")

    def enable(self):
        """Enable with a status read in the first cycle after the release."""
        self.line("clear")
        self.line(f"w {A_CTRL:03x} {CTRL_ENABLE:08x}")
        self.line(f"r {A_STATUS:03x} {STATUS_DP_ACTIVE:08x} {STATUS_DP_ACTIVE:08x}")

    def write(self):
        (self.out / "script.txt").write_text("\n".join(self.script) + "\n")
        (self.out / "summary.json").write_text(json.dumps(self.log, indent=2))
        for key, value in self.log.items():
            print(f"{key}: {value}")


def chain_input_power(build, adc):
    """Mean squared equalizer input in level units, with the gain loops frozen
    at 1.0 as FE_CTRL_AGC_HELD holds them.

    The step of the equalizer scales with its input power, so the float chain
    runs at the same power.
    """
    fe = ib_model.FeConfig(dc_freeze=0, iq_freeze=0, dc_preset=0, iq_preset=0, dc_mu=8, iq_mu=8,
                           agc_freeze=1, agc_preset=0, agc_mu=6)
    words = min(len(adc), 200)
    fe_re, fe_im, _ = ib_model.FrontEnd(build, fe).run(adc[:words])
    coef = ib_model.delay_bank(build)
    cdc = ib_model.cdc_run(build, fe_re, fe_im, np.broadcast_to(coef, (words,) + coef.shape), exact=True)
    x = cdc["out_re"][8:] + 1j * cdc["out_im"][8:]
    return float(np.mean(np.abs(x) ** 2)) / 64.0 ** 2


# Front end at the reset value of FE_CTRL: every loop presets from block
# statistics and then tracks, the gain towards the reset FE_AGC_TGT
FE_RESET = ib_model.FeConfig(dc_freeze=0, iq_freeze=0, agc_freeze=0, dc_preset=0, iq_preset=0, agc_preset=0,
                             dc_mu=8, iq_mu=8, agc_mu=6, agc_target=ib_model.agc_target_reset())


def front_end_stream(build, adc, fe):
    """Front-end output streams (NPOL, samples) of the bit-exact model, and the
    mean squared equalizer input over the whole run in level units.

    The float chain takes the front-end output, so that it sees the gain
    trajectory of the loops, scaled to the power behind the delay bank.
    """
    re, im, _ = ib_model.FrontEnd(build, fe).run(adc)
    coef = ib_model.delay_bank(build)
    cdc = ib_model.cdc_run(build, re, im, np.broadcast_to(coef, (len(adc),) + coef.shape), exact=True)
    power = float(np.mean(np.abs(cdc["out_re"] + 1j * cdc["out_im"]) ** 2)) / 64.0 ** 2
    x = np.asarray(re + 1j * im).transpose(1, 0, 2).reshape(lm.NPOL, -1)
    return x, power


def channel_case(sc, tag, words, loop=None, taps=None, backoff=12.0, fe=None, **kw):
    """ADC words and the float chain's bounds for them.

    loop overrides the loop settings of the float chain, which the design
    must be programmed with too, and taps are the starting taps in Q2.14.
    With fe, a front-end setting, the float chain takes the bit-exact front
    end's output instead of the ADC words at the power of a gain of 1.0.
    """
    chan = lm.make_channel(n=N, words=words, backoff=backoff, phase=0.3, snr=20.0, **kw)
    write_adc(sc.out / f"{tag}_adc.hex", chan["adc"])
    if fe is None:
        x = lm.adc_stream(chan["adc"])
        power = chain_input_power(sc.build, chan["adc"])
    else:
        x, power = front_end_stream(sc.build, chan["adc"], fe)
    sc.log[f"{tag}.eq_input_power"] = round(power, 3)
    # The NCO of the design starts DELAY + N/4 samples ahead of the ADC stream
    # (interpolator window and the delay of the compensator bank), plus the
    # half code of the load
    start = -(9 + N // 4) + 2.0 ** -9
    start_taps = None if taps is None else (taps[..., 0] + 1j * taps[..., 1]) / em.TAP_ONE
    result = lm.run(x, float_config(loop), window_words=WINDOW_WORDS, input_power=power, start_phase=start,
                    taps=start_taps)
    summary = lm.summary(result, S)
    sc.log[f"{tag}.channel"] = chan["params"]
    sc.log[f"{tag}.float"] = summary
    snr_bound = summary["snr_final_db"] - CHAIN_MARGIN_DB
    conv_bound = int(CONV_FACTOR * summary["converge_words"] + CONV_EXTRA)
    if summary["converge_words"] > words - 6 * WINDOW_WORDS:
        raise SystemExit(f"{tag}: the float chain converges too late in this run to bound the design")
    sc.log[f"{tag}.snr_bound_db"] = round(snr_bound, 2)
    sc.log[f"{tag}.converge_bound_words"] = conv_bound
    return dict(chan=chan, float=summary, snr=snr_bound, conv=conv_bound, words=words, result=result)


def measure(sc, case, tail_words=512):
    """SNR over the tail and the convergence time, on the captured LLR words."""
    words = case["words"]
    sc.line(f"symsnr {words - tail_words - 8} {words - 8} {case['snr']:.2f}")
    sc.line(f"conv {WINDOW_WORDS} {words - 8} {case['conv']}")


def drop_zero(sc):
    sc.line(f"w {A_STATS_CTRL:03x} 00000001")
    sc.line(f"r {A_DROP_COUNT:03x} 00000000 ffffffff")
    sc.line(f"r {A_IRQ_STATUS:03x} 00000000 {IRQ_GB_OVERFLOW:08x}")


def converge_run(sc, tag, case, snapshots=(), held=True, loop=None, window=None, eq=None):
    """Program, enable and play one case, with snapshots at chosen words."""
    sc.line(f"load {tag}_adc.hex")
    sc.line(f"gap 2 7 {DUTY_PPM}")
    sc.regs(tag, program(sc.build, fe=FE_CTRL_AGC_HELD if held else None, cfo_hold=held, loop=loop, window=window,
                         eq=eq))
    sc.enable()
    sc.line(f"playbg {case['words']}")
    for word in snapshots:
        sc.line(f"waitllr {word}")
        sc.line("snap")
    sc.line("waitdone")
    sc.line("flush 400")
    measure(sc, case)


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
CONVERGE_CFO = 1.0e9


def scenario_converge(sc):
    """45-degree launch with 45 degrees between the polarizations, every loop
    at its reset settings.

    No loop register is written. The float chain runs at the reset values
    of the register specification on the output of the bit-exact front end
    at the reset FE_CTRL, with its frequency loop from the switch. The second
    case adds a frequency offset, which the float chain's loop pulls in
    without the phase-search term of the design.
    """
    for tag, cfo, words in (("conv", 0.0, 2400), ("convcfo", CONVERGE_CFO, 3200)):
        case = channel_case(sc, tag, words, loop=spec_loop(cfo_loop=True), fe=FE_RESET, theta=45.0, phi=45.0,
                            seed=1, cfo=cfo)
        sc.line("rst 8")
        sc.line(f"load {tag}_adc.hex")
        sc.line(f"gap 2 7 {DUTY_PPM}")
        sc.regs(tag, program_reset(sc.build))
        sc.enable()
        sc.line(f"playbg {case['words']}")
        for word in (300, 900, 2000):
            sc.line(f"waitllr {word}")
            sc.line("snap")
        sc.line("waitdone")
        sc.line("flush 400")
        measure(sc, case)
        sc.line("snapne")
        sc.line("snaprows 0.1")
        drop_zero(sc)


def scenario_sco(sc):
    """Sampling-clock offset at both ends of the range, with jitter."""
    words = 2600
    for sign, tag in ((1, "fast"), (-1, "slow")):
        case = channel_case(sc, tag, words, theta=30.0, phi=10.0, ppm=100.0 * sign, jitter_ui=0.01,
                            sj_ui=0.05, sj_period=1024 * P, seed=2)
        period = lm.SPS / (1 + 100e-6 * sign) * 2**28
        sc.line("rst 8")
        converge_run(sc, tag, case)
        drop_zero(sc)
        # the loop period, averaged over the proportional kicks, within 40 ppm
        sc.line(f"period {int(period)} 40")


def scenario_snapshot(sc):
    """Snapshot consistency on a leak-only decay, then while adapting.

    With zero ADC words every gradient is zero, so each kept word moves every
    tap by the leakage alone, w = w - trunc(w / 2^LEAK). A snapshot of one
    update equals the loaded window after some number j of such steps, the
    same j for every tap.
    """
    b = sc.build
    rng = np.random.default_rng(3)
    window = rng.integers(-30000, 30000, size=(4, EQ_TAPS, 2))
    # The Y row is the time-reversed conjugate orthogonal of the X row, so the
    # rows are uncorrelated at every lag and the singularity check never
    # rewrites them. The leakage keeps that relation, because it truncates
    # toward zero.
    window[2, :, 0] = -window[1, ::-1, 0]
    window[2, :, 1] = window[1, ::-1, 1]
    window[3, :, 0] = window[0, ::-1, 0]
    window[3, :, 1] = -window[0, ::-1, 1]
    with open(sc.out / "snap_window.txt", "w") as f:
        for fl in range(4):
            for t in range(EQ_TAPS):
                f.write(f"{window[fl, t, 0]} {window[fl, t, 1]}\n")
    zero = np.zeros((1600, 4, P), dtype=np.int64)
    write_adc(sc.out / "zero_adc.hex", zero)
    # a tap of 30000 takes about 2000 words to decay at this shift
    leak = 9

    sc.line("rst 8")
    sc.line("load zero_adc.hex")
    sc.line(f"gap 2 5 {DUTY_PPM}")
    # loaded and frozen: the snapshot is the window itself
    sc.regs("frozen", program(b, eq=eq_ctrl(freeze=1, load=1, leak=leak), window=window, fe=FE_CTRL_AGC_HELD,
                              cfo_hold=True))
    sc.enable()
    sc.line("playbg 40")
    sc.line("wait 60")
    sc.line("snap")
    sc.line(f"snapleak {leak} snap_window.txt 0")
    sc.line("waitdone")
    # running with leakage only, from the window again
    sc.line(f"w {A_CTRL:03x} {CTRL_DP_RESET | CTRL_ENABLE:08x}")
    sc.line(f"werr {A_EQ_SNAP_CTRL:03x} 00000001")
    sc.line(f"w {A_EQ_CTRL:03x} {eq_ctrl(load=1, leak=leak):08x}")
    sc.line(f"w {A_CTRL:03x} {CTRL_DP_RESET | CTRL_ENABLE | CTRL_COMMIT:08x}")
    sc.enable()
    sc.line("playbg 1500")
    sc.line("wait 20")
    sc.line("snap")
    sc.line(f"snapleak {leak} snap_window.txt 1")
    for wait in (30, 7, 50, 1, 90, 3):
        sc.line(f"wait {wait}")
        sc.line("snap")
        sc.line(f"snapleak {leak} snap_window.txt 2")
    sc.line("waitdone")

    # adapting on a real channel: snapshots stable and moving
    case = channel_case(sc, "live", 2000, theta=20.0, phi=0.0, seed=4)
    sc.line("rst 8")
    converge_run(sc, "live", case, snapshots=(100, 101, 400, 800))
    sc.line("snapne")


def scenario_reset(sc):
    """Each reset alone in mid-adaptation, an APB access in the first cycle after."""
    case = channel_case(sc, "rs", 2000, theta=35.0, phi=25.0, seed=5)
    half = 900

    sc.line("rst 8")
    converge_run(sc, "rs", case)

    # datapath reset, then the enable cleared, each in mid-adaptation
    for hold in (CTRL_ENABLE | CTRL_DP_RESET, 0):
        sc.line(f"playbg {half}")
        sc.line(f"waitllr {half // 2}")
        sc.line(f"w {A_CTRL:03x} {hold:08x}")
        sc.line(f"werr {A_EQ_SNAP_CTRL:03x} 00000001")
        sc.line("waitdone")
        sc.line("wait 300")
        sc.line("clear")
        sc.line("nollr")
        sc.line(f"r {A_TR_PERIOD_RD:03x} {PERIOD_DEFAULT:08x} ffffffff")
        sc.enable()
        sc.line("snap")
        sc.line("snapspike")
        sc.line(f"playbg {case['words']}")
        sc.line("waitdone")
        sc.line("flush 400")
        measure(sc, case)

    # chip reset in mid-adaptation, an ID read held across the release
    sc.line(f"playbg {half}")
    sc.line(f"waitllr {half // 2}")
    sc.line("rst 6")
    sc.line("waitdone")
    sc.regs("rs2", program(sc.build, fe=FE_CTRL_AGC_HELD, cfo_hold=True))
    sc.enable()
    sc.line("snap")
    sc.line("snapspike")
    sc.line(f"playbg {case['words']}")
    sc.line("waitdone")
    sc.line("flush 400")
    measure(sc, case)
    drop_zero(sc)


def model_taps(build, adc, phase, words, eq_cfg, gain=0x1000):
    """Taps of the clock-exact equalizer model after the given ADC words.

    The front end, the compensator and the interpolator are the bit-exact
    chain model with the NCO preset and frozen, and the gearbox gives the
    clock of each equalizer word at full duty, which fixes which updates
    every word is filtered with.
    """
    fe_cfg = ib_model.FeConfig(agc_init=[gain] * 4)
    fe_re, fe_im, _ = ib_model.FrontEnd(build, fe_cfg).run(adc[:words])
    coef = ib_model.delay_bank(build)
    cdc = ib_model.cdc_run(build, fe_re, fe_im, np.broadcast_to(coef, (words,) + coef.shape))
    timing = sm.Timing(build, PERIOD_DEFAULT, phase)
    tr = timing.run(cdc["out_re"], cdc["out_im"])
    kept, emit_clock, drops = timing.gearbox(tr.counts)
    assert drops == 0
    symbols = tr.re[:, kept] + 1j * tr.im[:, kept]                  # (NPOL, J, 2)
    count = len(emit_clock)
    model = em.EqAdapt(build.n, EQ_TAPS)
    model.step(em.EqInputs(rst_n=0, cfg=eq_cfg))
    clock = 0
    for k in range(count):
        while clock < emit_clock[k]:
            model.step(em.EqInputs(cfg=eq_cfg))
            clock += 1
        model.step(em.EqInputs(valid=1, data=symbols[:, k * S:(k + 1) * S], cfg=eq_cfg))
        clock += 1
    for _ in range(16):
        model.step(em.EqInputs(cfg=eq_cfg))
    return model.taps(), count, model.gear()


EQ_CTRL_EST = 1 << 24


def exact_case(sc, tag, gain=0x1000, est=False, theta=30.0, phi=20.0):
    """Snapshot after a stopped stream against the clock-exact model.

    The front-end loops are frozen at their presets, the timing NCO is preset
    and frozen and the frequency loop is held, so the equalizer input is the
    bit-exact chain model's. Once the stream stops
    every update in flight completes, so the snapshot must equal the model's
    taps after the same words, tap for tap. gain is the front-end gain preset
    of every lane in Q4.12. With est the taps start from the polarization
    estimate instead of the centre spike.
    """
    b = sc.build
    words = 400
    phase = 0xBF800000
    chan = lm.make_channel(n=N, words=words, backoff=12.0, phase=0.3, snr=20.0, theta=theta, phi=phi, seed=6)
    write_adc(sc.out / f"{tag}_adc.hex", chan["adc"])
    eq_cfg = em.EqConfig(mu_cma=LOOP["mu_cma"], mu_rde=LOOP["mu_rde"], switch_words=LOOP["switch_words"],
                         switch_err=0, est=int(est))
    taps, count, gear = model_taps(b, chan["adc"], phase, words, eq_cfg, gain)
    sc.log[f"{tag}.eq_words"] = count
    if gain != 0x1000:
        sc.log[f"{tag}.final_gear"] = gear
    with open(sc.out / f"{tag}_taps.txt", "w") as f:
        for fl in range(4):
            for t in range(EQ_TAPS):
                f.write(f"{taps[fl, t, 0]} {taps[fl, t, 1]}\n")
    writes = program(b, fe=FE_CTRL_FROZEN, cfo_hold=True)
    writes = [(A_TR_CTRL, tr_ctrl(freeze=1)) if a == A_TR_CTRL else (a, d) for a, d in writes]
    writes = [(A_TR_PHASE, phase) if a == A_TR_PHASE else (a, d) for a, d in writes]
    if est:
        writes = [(a, d | EQ_CTRL_EST) if a == A_EQ_CTRL else (a, d) for a, d in writes]
    if gain != 0x1000:
        writes = writes[:-1] + [(A_FE_AGC_PRE_X, gain | gain << 16), (A_FE_AGC_PRE_Y, gain | gain << 16)] + writes[-1:]
    sc.line("rst 8")
    sc.line(f"load {tag}_adc.hex")
    sc.line("gap 0 0 0")
    sc.regs(tag, writes)
    sc.enable()
    sc.line(f"playbg {words}")
    sc.line("waitdone")
    sc.line("wait 200")
    sc.line("snap")
    sc.line(f"snapfile {tag}_taps.txt")


def scenario_exact(sc):
    exact_case(sc, "exact")


def scenario_exact_est(sc):
    exact_case(sc, "exactest", est=True, theta=45.0, phi=45.0)


def scenario_exact_gear(sc):
    """As exact, at a front-end gain of 0.6875, which puts the equalizer input
    near 3.6 squared level units and so raises the step by one gear."""
    exact_case(sc, "gear", gain=0x0B00)


# -----------------------------------------------------------------------------
# Loop features through the chain
# -----------------------------------------------------------------------------
# Sinusoidal jitter that the timing loop is specified to track: 0.25 symbol
# peak at 1/1024 of the word rate
SJ_UI = 0.25
SJ_WORDS = 1024
# ADC backoff in dB, with the gain loop held at 1.0
BACKOFF = {64: 12.0, 256: 12.0, 448: 12.0}
ROTATIONS = ((0.0, 0.0), (45.0, 45.0), (60.0, -30.0), (90.0, 0.0), (20.0, 70.0))
# Switch error power in squared level units, which a CMA output at 20 dB
# meets within about 100 words
SWITCH_ERR = 1.5
SWITCH_MARGIN = 128
# EQ_SING.SEP of the switch cases
SWITCH_SEP_OFF = 0
LEAK = 8


def reset_bins(n):
    """Detector window at its register reset value."""
    return (63 * n + 159) // 160, 77 * n // 160


def spec_loop(**kw):
    """Loop settings of the scenarios below: the timing detector window and
    every equalizer field at the register reset values (EQ_SING.THR is 0.25
    and EQ_SING.SEP 0.125, which no scenario writes), and the gains of the
    other scenarios. EQ_CTRL.EST is the exception: eq_ctrl writes it as 0, so
    that the design starts from the centre spike without a start estimate, as
    the float chain does."""
    lo, hi = reset_bins(N)
    loop = dict(LOOP, bin_lo=lo, bin_hi=hi, mu_cma=9, mu_rde=11, switch_words=2048, switch_err=1.0, sing_k=4,
                sing_thr=0.25)
    loop.update(kw)
    return loop


def eq_status(sc, mode):
    sc.line(f"r {A_EQ_STATUS:03x} {mode:08x} 00000003")


def stats_range(sc, addr, low, high):
    sc.line(f"w {A_STATS_CTRL:03x} 00000001")
    sc.line(f"rrange {addr:03x} {low} {high}")


def commit_running(sc, writes):
    """Shadowed writes and a commit while the datapath runs.

    TR_CTRL goes first without PRESET, because a commit that carries PRESET
    would load the timing NCO again in mid-stream.
    """
    sc.line(f"w {A_TR_CTRL:03x} {tr_ctrl(preset=0, kp=LOOP['kp'], ki=LOOP['ki']):08x}")
    for addr, data in writes:
        sc.line(f"w {addr:03x} {data:08x}")
    sc.line(f"w {A_CTRL:03x} {CTRL_ENABLE | CTRL_COMMIT:08x}")


def scenario_sco_dgd(sc):
    """Sampling-clock offset at both ends with the specified sinusoidal jitter,
    on a rotation with differential group delay, at the size of the build."""
    words = 2600
    loop = spec_loop()
    for sign, tag in ((1, "fast"), (-1, "slow")):
        case = channel_case(sc, tag, words, loop=loop, backoff=BACKOFF[N], theta=30.0, phi=10.0, dgd_sym=1.0,
                            ppm=100.0 * sign, jitter_ui=0.01, sj_ui=SJ_UI, sj_period=SJ_WORDS * P, seed=7)
        # the loop holds the period of the last words, which the jitter moves
        # by up to 55 ppm at N = 64
        last = 2 * np.pi * words / SJ_WORDS
        rate = (1 + 100e-6 * sign) / lm.SPS + SJ_UI * 2 * np.pi / (SJ_WORDS * P) * np.cos(last)
        period = 2**28 / rate
        sc.line("rst 8")
        converge_run(sc, tag, case, loop=loop)
        drop_zero(sc)
        sc.line(f"period {int(period)} 40")


def scenario_rotation(sc):
    """Grid of rotations with the 45-degree launch, separated rows at the end."""
    loop = spec_loop()
    for index, (theta, phi) in enumerate(ROTATIONS):
        tag = f"rot{index}"
        case = channel_case(sc, tag, 2400, loop=loop, theta=theta, phi=phi, seed=10 + index)
        sc.line("rst 8")
        converge_run(sc, tag, case, loop=loop)
        sc.line("snap")
        sc.line("snaprows 0.1")
        drop_zero(sc)


SINGULAR_DELAYS = (0, 1, 2, 4)


def scenario_singular(sc):
    """Singular starts: the Y row copies the X row, delayed by 0 to 4 taps, so
    both outputs carry the X input. The first check must find each one, the
    recovery rewrites the Y row and both outputs then converge."""
    c = (EQ_TAPS - 1) // 2
    loop = spec_loop()
    for delay in SINGULAR_DELAYS:
        tag = f"sing{delay}"
        window = np.zeros((4, EQ_TAPS, 2), dtype=np.int64)
        window[0, c, 0] = em.TAP_ONE
        window[2, c + delay, 0] = em.TAP_ONE
        case = channel_case(sc, tag, 2000, loop=loop, taps=window, theta=30.0, phi=20.0, seed=20 + delay)
        recoveries = case["float"]["singular"]
        if recoveries < 1:
            raise SystemExit(f"{tag}: the float chain finds no singularity to bound the design with")
        eq = eq_ctrl(load=1, mu_cma=loop["mu_cma"], mu_rde=loop["mu_rde"], sing_k=loop["sing_k"])
        sc.line("rst 8")
        converge_run(sc, tag, case, loop=loop, window=window, eq=eq)
        sc.line("snap")
        sc.line("snaprows 0.1")
        stats_range(sc, A_SING_COUNT, 1, recoveries + 1)
        sc.line(f"r {A_IRQ_STATUS:03x} {IRQ_SINGULAR:08x} {IRQ_SINGULAR:08x}")
        drop_zero(sc)


def scenario_dgd(sc):
    """Differential group delay inside the tap span, two axes."""
    loop = spec_loop()
    # The clock tone of the two axes adds in phase at a whole number of symbols
    # of DGD and cancels at half a symbol, so the whole numbers are taken.
    for index, (dgd, axis) in enumerate(((1.0, 22.5), (2.0, 40.0))):
        tag = f"dgd{index}"
        case = channel_case(sc, tag, 2400, loop=loop, theta=30.0, phi=20.0, dgd_sym=dgd, dgd_axis=axis,
                            seed=30 + index)
        sc.line("rst 8")
        converge_run(sc, tag, case, loop=loop)
        sc.line("snap")
        sc.line("snaprows 0.1")
        drop_zero(sc)


def scenario_switch(sc):
    """CMA to RDE switch by count, by error power, and no switch at all.

    Every case writes EQ_SING.SEP as 0, which holds the separation switch
    level at 0. The switch then comes from the word count or the error power
    alone, as in the float chain, and ERR = 0 with a count of 0xFFFF holds
    the never case in CMA.
    """
    cases = (("count", 256, 0.0), ("error", 0xFFFF, SWITCH_ERR), ("never", 0xFFFF, 0.0))
    for index, (tag, count, err) in enumerate(cases):
        loop = spec_loop(switch_words=count, switch_err=err)
        case = channel_case(sc, tag, 2000, loop=loop, theta=25.0, phi=30.0, seed=40 + index)
        switch_word = case["result"]["eq"]["cma_met"]
        sc.log[f"{tag}.float_switch_word"] = int(switch_word)
        if tag == "error" and not 64 < switch_word < 1000:
            raise SystemExit(f"error: the float chain switches at word {switch_word}")
        sc.line("rst 8")
        sc.line(f"load {tag}_adc.hex")
        sc.line(f"gap 2 7 {DUTY_PPM}")
        writes = program(sc.build, fe=FE_CTRL_AGC_HELD, cfo_hold=True, loop=loop)
        writes.insert(-1, (A_EQ_SING, int(loop["sing_thr"] * 2**15) | SWITCH_SEP_OFF << 16))
        sc.regs(tag, writes)
        sc.enable()
        sc.line(f"playbg {case['words']}")
        # the first LLR word leaves while the equalizer is well inside its
        # first 64 kept words, so no switch condition can hold yet
        sc.line("waitllr 1")
        eq_status(sc, EQ_MODE_CMA)
        if tag == "count":
            sc.line("waitllr 150")
            eq_status(sc, EQ_MODE_CMA)
            sc.line("waitllr 400")
            eq_status(sc, EQ_MODE_RDE)
        if tag == "error":
            # an LLR word trails its equalizer word by about 35 words
            sc.line(f"waitllr {switch_word + SWITCH_MARGIN}")
            eq_status(sc, EQ_MODE_RDE)
        sc.line("waitdone")
        sc.line("flush 400")
        eq_status(sc, EQ_MODE_CMA if tag == "never" else EQ_MODE_RDE)
        measure(sc, case)
        drop_zero(sc)


def noise_adc(words, seed, backoff=12.0):
    """Dual-polarization Gaussian noise in the signal band, as ADC words."""
    rng = np.random.default_rng(seed)
    samples = words * P
    count = 2 * (int(np.ceil(samples / lm.SPS)) // 2 + 8)
    points = (rng.normal(size=(2, count)) + 1j * rng.normal(size=(2, count))) / np.sqrt(2)
    fine = channel.shape_fine(points, 0.1, 0.0)
    rx = channel.sample_periodic(fine, (np.arange(samples) + 0.3) / lm.SPS)
    lanes = np.stack([rx[0].real, rx[0].imag, rx[1].real, rx[1].imag])
    codes, _ = channel.quantize(lanes, backoff)
    return codes.reshape(4, words, P).transpose(1, 0, 2)


def scenario_leak(sc):
    """Leakage bounds the tap energy on a noise-only input.

    The bound at LLR word k is the float chain's tap energy after word k with
    the same leakage and input, plus a quarter, plus the energy of taps below
    2^LEAK LSB, which the truncated leakage leaves alone. The float chain
    without leakage is logged to show that the bound separates the two.
    """
    words = 2400
    adc = noise_adc(words, seed=50)
    write_adc(sc.out / "noise_adc.hex", adc)
    power = chain_input_power(sc.build, adc)
    start = -(9 + N // 4) + 2.0 ** -9
    # The switch by count puts a CMA and an RDE stretch in every run, because
    # the error power of noise never meets ERR
    loop = spec_loop(leak=LEAK, switch_words=768, switch_err=0.0)
    energy = {}
    for name, cfg in (("leak", loop), ("noleak", dict(loop, leak=0))):
        result = lm.run(lm.adc_stream(adc), float_config(cfg), window_words=WINDOW_WORDS, input_power=power,
                        start_phase=start)
        energy[name] = result["eq"]["energy"]
    floor = 4 * EQ_TAPS * 2 * (2.0 ** LEAK / em.TAP_ONE) ** 2
    sc.log["noise.eq_input_power"] = round(power, 3)
    sc.line("rst 8")
    sc.line("load noise_adc.hex")
    sc.line(f"gap 2 7 {DUTY_PPM}")
    sc.regs("noise", program(sc.build, fe=FE_CTRL_AGC_HELD, cfo_hold=True, loop=loop))
    sc.enable()
    sc.line(f"playbg {words}")
    for word in range(200, words - 200, 300):
        bound = 1.25 * float(energy["leak"][word]) + floor
        sc.log[f"noise.word{word}"] = dict(bound=round(bound, 3), leak=round(float(energy["leak"][word]), 3),
                                           noleak=round(float(energy["noleak"][word]), 3))
        sc.line(f"waitllr {word}")
        sc.line("snap")
        sc.line(f"snapenergy {bound:.4f}")
    sc.line("waitdone")
    sc.line("flush 400")
    bound = 1.25 * float(energy["leak"][-1]) + floor
    sc.line("snap")
    sc.line(f"snapenergy {bound:.4f}")
    drop_zero(sc)


def scenario_freeze(sc):
    """Freeze by commit in mid-stream: every tap held until the release."""
    loop = spec_loop()
    case = channel_case(sc, "frz", 3000, loop=loop, theta=25.0, phi=15.0, seed=60)
    frozen = eq_ctrl(freeze=1, mu_cma=loop["mu_cma"], mu_rde=loop["mu_rde"], sing_k=loop["sing_k"])
    running = eq_ctrl(mu_cma=loop["mu_cma"], mu_rde=loop["mu_rde"], sing_k=loop["sing_k"])
    if case["float"]["converge_words"] > 1500:
        raise SystemExit("frz: the float chain converges after the freeze")
    sc.line("rst 8")
    sc.line("load frz_adc.hex")
    sc.line(f"gap 2 7 {DUTY_PPM}")
    sc.regs("frz", program(sc.build, fe=FE_CTRL_AGC_HELD, cfo_hold=True, loop=loop))
    sc.enable()
    sc.line(f"playbg {case['words']}")
    # a snapshot takes about 300 clocks of APB reads
    sc.line("waitllr 1500")
    commit_running(sc, [(A_EQ_CTRL, frozen)])
    sc.line("waitllr 1560")
    sc.line("snap")
    sc.line("waitllr 2000")
    sc.line("snap")
    sc.line("snapeq")
    sc.line("waitllr 2101")
    sc.line(f"symsnr 1560 2100 {case['snr']:.2f}")
    commit_running(sc, [(A_EQ_CTRL, running)])
    sc.line("waitllr 2400")
    sc.line("snap")
    sc.line("snapne")
    sc.line("waitdone")
    sc.line("flush 400")
    measure(sc, case, tail_words=400)
    drop_zero(sc)


SCENARIOS = dict(exact=scenario_exact, exact_est=scenario_exact_est, converge=scenario_converge, sco=scenario_sco, snapshot=scenario_snapshot,
                 reset=scenario_reset, sco_dgd=scenario_sco_dgd, rotation=scenario_rotation,
                 singular=scenario_singular, dgd=scenario_dgd, switch=scenario_switch, leak=scenario_leak,
                 freeze=scenario_freeze, exact_gear=scenario_exact_gear)


def main():
    parser = argparse.ArgumentParser(description="adaptive chain test files")
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("out")
    parser.add_argument("--n", type=int, default=64, choices=(64, 256, 448))
    args = parser.parse_args()
    set_size(args.n)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    sc = Scenario(out)
    SCENARIOS[args.scenario](sc)
    sc.write()


if __name__ == "__main__":
    main()
