#!/usr/bin/env python3
# =============================================================================
# gen.py : adaptive chain stimulus, register script and float bounds
# =============================================================================
"""Write the script, the ADC words and the bounds of one top-level scenario.

Usage: gen.py SCENARIO BUILD_DIR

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
A_EQ_TAP_INDEX = 0x118
A_EQ_TAP_DATA = 0x11C
A_EQ_SNAP_CTRL = 0x120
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
IRQ_COMMIT_DONE = 0x2000
DM_SCALE = 0x3800
FE_CTRL_FROZEN = 0x77 | 6 << 8 | 6 << 12 | 6 << 16
# The gain loops are preset from the first word and then held, everything
# else at its reset value. With the gain loops tracking at their reset step
# the chain loses about 5 dB, and with the frequency loop running it
# converges 350 to 700 words later on these offset-free channels. The
# converge scenario keeps both visible, and the others hold both so that
# they test the timing and equalizer loops.
FE_CTRL_AGC_HELD = 0x4 | 8 << 8 | 8 << 12 | 6 << 16
PERIOD_DEFAULT = 0x12492492


def tr_ctrl(freeze=0, preset=1, kp=4, ki=10):
    return freeze | preset << 1 | kp << 8 | ki << 12


def eq_ctrl(freeze=0, load=0, mode=0, mu_cma=9, mu_rde=11, leak=0, sing_k=6):
    return freeze | load << 1 | mode << 4 | mu_cma << 8 | mu_rde << 12 | leak << 16 | sing_k << 20


# -----------------------------------------------------------------------------
# Settings shared by the design and the float chain
# -----------------------------------------------------------------------------
LOOP = dict(kp=4, ki=10, bin_lo=25, bin_hi=31, mu_cma=9, mu_rde=11, switch_words=256, switch_err=0.0)


def float_config():
    return lm.LoopConfig(n=N, eq_taps=EQ_TAPS, **LOOP)


def program(build, eq=None, window=None, fe=None, cfo_hold=False):
    """Register writes from the chip reset, datapath disabled, ending with a commit."""
    writes = [(A_CTRL, 0), (A_CD_WIN_INDEX, 0)]
    if fe is not None:
        writes.append((A_FE_CTRL, fe))
    if cfo_hold:
        writes += [(A_CFO_CTRL, 0x3), (A_CFO_FREQ, 0)]
    coef = ib_model.delay_bank(build)
    for pol in range(2):
        for k in range(build.n):
            writes.append((A_CD_WIN_DATA, (int(coef[pol, k, 1]) & 0xFFFF) << 16 | (int(coef[pol, k, 0]) & 0xFFFF)))
    writes.append((A_CD_CTRL, 0x200))
    writes += [(A_TR_CTRL, tr_ctrl(kp=LOOP["kp"], ki=LOOP["ki"])),
               (A_TR_BINS, LOOP["bin_lo"] | LOOP["bin_hi"] << 16),
               (A_TR_PERIOD, PERIOD_DEFAULT), (A_TR_PHASE, 0)]
    if window is not None:
        writes.append((A_EQ_TAP_INDEX, 0))
        for f in range(4):
            for t in range(EQ_TAPS):
                writes.append((A_EQ_TAP_DATA, (int(window[f, t, 1]) & 0xFFFF) << 16 | (int(window[f, t, 0]) & 0xFFFF)))
    writes += [(A_EQ_CTRL, eq if eq is not None else eq_ctrl(mu_cma=LOOP["mu_cma"], mu_rde=LOOP["mu_rde"])),
               (A_EQ_SWITCH, LOOP["switch_words"] | int(LOOP["switch_err"] * 256) << 16),
               (A_DM_CTRL, 0x1), (A_DM_SCALE, DM_SCALE), (A_ACQ_CTRL, 0), (A_CTRL, CTRL_COMMIT)]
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
    """Mean squared equalizer input in level units, with the gain loops preset.

    The step of the equalizer scales with its input power, which the gain
    target of the front end sets, so the float chain runs at the same power.
    """
    fe = ib_model.FeConfig(dc_freeze=0, iq_freeze=0, dc_preset=0, iq_preset=0, dc_mu=8, iq_mu=8,
                           agc_freeze=1, agc_preset=0, agc_mu=6)
    words = min(len(adc), 200)
    fe_re, fe_im, _ = ib_model.FrontEnd(build, fe).run(adc[:words])
    coef = ib_model.delay_bank(build)
    cdc = ib_model.cdc_run(build, fe_re, fe_im, np.broadcast_to(coef, (words,) + coef.shape), exact=True)
    x = cdc["out_re"][8:] + 1j * cdc["out_im"][8:]
    return float(np.mean(np.abs(x) ** 2)) / 64.0 ** 2


def channel_case(sc, tag, words, **kw):
    """ADC words and the float chain's bounds for them."""
    chan = lm.make_channel(n=N, words=words, backoff=12.0, phase=0.3, snr=20.0, **kw)
    write_adc(sc.out / f"{tag}_adc.hex", chan["adc"])
    power = chain_input_power(sc.build, chan["adc"])
    sc.log[f"{tag}.eq_input_power"] = round(power, 3)
    # The NCO of the design starts DELAY + N/4 samples ahead of the ADC stream
    # (interpolator window and the delay of the compensator bank), plus the
    # half code of the load
    start = -(9 + N // 4) + 2.0 ** -9
    result = lm.run(lm.adc_stream(chan["adc"]), float_config(), window_words=WINDOW_WORDS, input_power=power,
                    start_phase=start)
    summary = lm.summary(result)
    sc.log[f"{tag}.channel"] = chan["params"]
    sc.log[f"{tag}.float"] = summary
    snr_bound = summary["snr_final_db"] - CHAIN_MARGIN_DB
    conv_bound = int(CONV_FACTOR * summary["converge_words"] + CONV_EXTRA)
    if summary["converge_words"] > words - 6 * WINDOW_WORDS:
        raise SystemExit(f"{tag}: the float chain converges too late in this run to bound the design")
    sc.log[f"{tag}.snr_bound_db"] = round(snr_bound, 2)
    sc.log[f"{tag}.converge_bound_words"] = conv_bound
    return dict(chan=chan, float=summary, snr=snr_bound, conv=conv_bound, words=words)


def measure(sc, case, tail_words=512):
    """SNR over the tail and the convergence time, on the captured LLR words."""
    words = case["words"]
    sc.line(f"symsnr {words - tail_words - 8} {words - 8} {case['snr']:.2f}")
    sc.line(f"conv {WINDOW_WORDS} {words - 8} {case['conv']}")


def drop_zero(sc):
    sc.line(f"w {A_STATS_CTRL:03x} 00000001")
    sc.line(f"r {A_DROP_COUNT:03x} 00000000 ffffffff")
    sc.line(f"r {A_IRQ_STATUS:03x} 00000000 {IRQ_GB_OVERFLOW:08x}")


def converge_run(sc, tag, case, snapshots=(), held=True):
    """Program, enable and play one case, with snapshots at chosen words."""
    sc.line(f"load {tag}_adc.hex")
    sc.line(f"gap 2 7 {DUTY_PPM}")
    sc.regs(tag, program(sc.build, fe=FE_CTRL_AGC_HELD if held else None, cfo_hold=held))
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
def scenario_converge(sc):
    """45-degree launch with 45 degrees between the polarizations, every loop
    running at its reset settings apart from the programmed ones."""
    case = channel_case(sc, "conv", 2400, theta=45.0, phi=45.0, seed=1)
    sc.line("rst 8")
    converge_run(sc, "conv", case, snapshots=(300, 900, 2000), held=False)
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


def model_taps(build, adc, phase, words, eq_cfg):
    """Taps of the clock-exact equalizer model after the given ADC words.

    The front end, the compensator and the interpolator are the bit-exact
    chain model with the NCO preset and frozen, and the gearbox gives the
    clock of each equalizer word at full duty, which fixes which updates
    every word is filtered with.
    """
    fe_re, fe_im, _ = ib_model.FrontEnd(build, ib_model.FeConfig()).run(adc[:words])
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
    return model.taps(), count


def scenario_exact(sc):
    """Snapshot after a stopped stream against the clock-exact model.

    The front-end loops are frozen at their presets, the timing NCO is preset
    and frozen and the frequency loop is held, so the equalizer input is the
    bit-exact chain model's. Once the stream stops
    every update in flight completes, so the snapshot must equal the model's
    taps after the same words, tap for tap.
    """
    b = sc.build
    words = 400
    phase = 0xBF800000
    chan = lm.make_channel(n=N, words=words, backoff=12.0, phase=0.3, snr=20.0, theta=30.0, phi=20.0, seed=6)
    write_adc(sc.out / "exact_adc.hex", chan["adc"])
    eq_cfg = em.EqConfig(mu_cma=LOOP["mu_cma"], mu_rde=LOOP["mu_rde"], switch_words=LOOP["switch_words"],
                         switch_err=0)
    taps, count = model_taps(b, chan["adc"], phase, words, eq_cfg)
    sc.log["exact.eq_words"] = count
    with open(sc.out / "exact_taps.txt", "w") as f:
        for fl in range(4):
            for t in range(EQ_TAPS):
                f.write(f"{taps[fl, t, 0]} {taps[fl, t, 1]}\n")
    writes = program(b, fe=FE_CTRL_FROZEN, cfo_hold=True)
    writes = [(A_TR_CTRL, tr_ctrl(freeze=1)) if a == A_TR_CTRL else (a, d) for a, d in writes]
    writes = [(A_TR_PHASE, phase) if a == A_TR_PHASE else (a, d) for a, d in writes]
    sc.line("rst 8")
    sc.line("load exact_adc.hex")
    sc.line("gap 0 0 0")
    sc.regs("exact", writes)
    sc.enable()
    sc.line(f"playbg {words}")
    sc.line("waitdone")
    sc.line("wait 200")
    sc.line("snap")
    sc.line("snapfile exact_taps.txt")


SCENARIOS = dict(exact=scenario_exact, converge=scenario_converge, sco=scenario_sco, snapshot=scenario_snapshot, reset=scenario_reset)


def main():
    parser = argparse.ArgumentParser(description="adaptive chain test files")
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("out")
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    sc = Scenario(out)
    SCENARIOS[args.scenario](sc)
    sc.write()


if __name__ == "__main__":
    main()
