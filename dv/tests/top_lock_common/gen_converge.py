#!/usr/bin/env python3
# =============================================================================
# gen_converge.py : lock after the equalizer has converged, from reset
# =============================================================================

import importlib.util
import sys
from dataclasses import dataclass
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
# Registers
# -----------------------------------------------------------------------------
A_IRQ_ENABLE = 0x01C
A_CD_DISP = 0x084
A_EQ_STATUS = 0x12C
A_DROP_COUNT = 0x258

IRQ_ALL = 0x3FFF
STATUS_GEN_BUSY = 0x004
CD_SRC = 0x001
CD_GEN = 0x100
ACQ_RUN = 0x001
ACQ_KEEP_BANK = 0x004
EQ_MODE_RDE = 2
EQ_MODE_WIDTH = 2
LOCK_MASK = lock.STATUS_LOCK_X | lock.STATUS_LOCK_Y

# -----------------------------------------------------------------------------
# Links
# -----------------------------------------------------------------------------
# The sampling-clock offset follows top.make_channel, so a negative value
# gives fewer symbols per ADC word and stays inside the symbol rate limit at
# full duty. A positive one needs the gaps of the operating point. Link E is
# the first case of the lock-time grid at the SNR of BER 1e-3 (launch 0/0,
# 0 Hz, 400 ps/nm).
@dataclass
class Link:
    snr: float
    disp: float
    theta: float
    phi: float
    cfo: float
    ppm: float
    full_duty: bool = False


LINKS = {
    "a": Link(snr=21.4, disp=-450.0, theta=5.0, phi=-59.0, cfo=-0.14e9, ppm=-60.0),
    "b": Link(snr=20.0, disp=250.0, theta=45.0, phi=0.0, cfo=0.35e9, ppm=0.0, full_duty=True),
    "d": Link(snr=19.4, disp=24.0, theta=64.0, phi=135.0, cfo=1.97e9, ppm=0.0),
    "e": Link(snr=lock.LOCK_SNRS[0], disp=400.0, theta=0.0, phi=0.0, cfo=0.0, ppm=0.0),
}

# Valid pattern of the operating point, random gaps
OPERATING_DUTY_PPM = 956522
GAP_NONE = 0
GAP_RANDOM = 2
GAP_SEED_BASE = 1000

# Random links. The first four of every list take the launches and offsets
# at the edges of the range, and the rest are drawn over the whole range.
RANDOM_SNR_DB = (18.0, 22.9)
RANDOM_CFO_HZ = 2.0e9
EDGE_CFO_HZ = (1.95e9, 2.0e9)
RANDOM_DISP_SHARE = 0.8
RANDOM_PPM = 100.0


def random_links(seed, count, n):
    """Links drawn from SEED over the range of the requirement, the
    dispersion within 80 % of the limit of the N-point build."""
    rng = np.random.default_rng(seed)
    limit = ib_model.CD_LIMIT[n]
    links = []
    for k in range(count):
        snr = round(float(rng.uniform(*RANDOM_SNR_DB)), 1)
        theta = round(float(rng.uniform(0.0, 90.0)))
        phi = round(float(rng.uniform(-180.0, 180.0)))
        cfo = round(float(rng.uniform(-RANDOM_CFO_HZ, RANDOM_CFO_HZ)), -7)
        disp = round(float(rng.uniform(-RANDOM_DISP_SHARE, RANDOM_DISP_SHARE) * limit))
        ppm = round(float(rng.uniform(-RANDOM_PPM, RANDOM_PPM)))
        full = bool(rng.integers(2))
        edge = round(float(rng.uniform(*EDGE_CFO_HZ)), -7)
        if k == 0:
            theta, phi = 45.0, 45.0
        elif k == 1:
            theta, phi = 45.0, 0.0
        elif k == 2:
            cfo = edge
        elif k == 3:
            cfo = -edge
        links.append(Link(snr=snr, disp=disp, theta=theta, phi=phi, cfo=cfo, ppm=ppm, full_duty=full and ppm <= 0))
    return links


# Draws of bits, noise, phase noise, sampling phase and carrier phase per
# link, each seeded by its number. Whether a lock comes early depends on the
# window noise on the CMA plateau and on the rise after the switch, so one
# draw is not enough.
DRAWS = (1, 2, 3)
PHASE_SAMPLES = 8.0
DRAW_SEED = 7
PRESET_PHASE_STEP = 0.01
PRESET_PHASE_STEPS = 16

BACKOFF = 12.0

# Run length in lock-time targets. The estimate is final well before the
# end, also at 21 taps, where the equalizer converges last.
TARGETS = 2
PROBE_WORDS = 64
GEN_WAIT_CLOCKS = 2000


def draw_phases(seed):
    """Sampling phase in samples and carrier phase in degrees of one draw."""
    rng = np.random.default_rng((DRAW_SEED, seed))
    return float(rng.uniform(0.0, PHASE_SAMPLES)), float(rng.uniform(0.0, 360.0))


def dispersion_delay(link):
    """Lead in samples that the dispersion gives the signal at the carrier
    offset, seen after the CDC."""
    return ib_model.spread_per_psnm() * link.disp * link.cfo / ib_model.SAMPLE_RATE


def preset_phase(b, phase, ppm):
    """Sampling phase of the timing preset of the model, the drawn one where
    the preset can hold it.

    The preset holds a phase within one sample of a fixed start, so it
    cannot place the symbol grid when the first symbol falls in the last
    1/8 of a symbol period past a sample. The model then samples up to that
    1/8 period earlier, and its taps, trained on the link as drawn, take up
    the difference.
    """
    for step in range(PRESET_PHASE_STEPS + 1):
        try:
            top.timing_preset(b, phase - step * PRESET_PHASE_STEP, ppm)
        except AssertionError:
            continue
        return phase - step * PRESET_PHASE_STEP
    raise ValueError(f"no timing preset near sampling phase {phase}")


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
class ConvergeModel(lock.Case):
    """Bit-exact chain of the build on the ADC words of a link with every
    loop preset: taps trained on the noiseless link with the offset
    present, the timing period of the sampling-clock offset and the NCO at
    the channel offset."""

    def __init__(self, b, taps, link, seed, phase, chan, delay_preset=False):
        self.b = b
        self.taps = taps
        self.diff = True
        self.cfo = link.cfo
        self.snr = link.snr
        self.coef = ib_model.cd_bank(b, link.disp)
        # A 7-tap equalizer spans 1.5 symbols either side, less than this
        # delay on the edge links at N = 448 (up to three samples), so there
        # the sampling phase of the preset takes it instead of the taps.
        shift = dispersion_delay(link) if delay_preset else 0.0
        period, tr_phase, self.offset = top.timing_preset(b, preset_phase(b, phase + shift, link.ppm), link.ppm)
        self.cfg = sm.ChainConfig(period=period, phase=tr_phase, diff=True)
        clean = top.make_channel(lock.TRAIN_WORDS, link.disp, seed, None, link.cfo, 0.0, link.theta, link.phi, phase,
                                 link.ppm, 0.0, BACKOFF, True)
        ramp = np.exp(2j * np.pi * cm.turns(link.cfo) * np.arange(clean["count"]))
        clean["points"] = clean["points"] * ramp[:, None]
        top.EQ_TAPS = taps
        self.cfg.taps = top.train_taps(b, self.coef, self.cfg, clean, self.offset)
        self.chan = chan
        self.fixed = sm.run_fixed(b, chan["adc"], self.coef, self.cfg, eq_taps=taps)
        self.words = self.fixed["eq_re"].shape[1] // b.s

    def reference(self, count):
        delay = sm.CPR_H + sm.eq_delay(self.taps)
        k = (np.arange(count) - delay + self.offset) % self.chan["count"]
        return self.chan["points"][k].T, self.chan["bits"][k]

    def truth(self):
        """Demapper-input SNR per polarization past the first four windows."""
        cpr, _, _ = self.downstream(np.full(self.words, cm.turns(self.cfo)))
        return acq.block_truth(self, cpr, 4 * acq.WINDOW * self.b.s, cpr.re.shape[1])


# -----------------------------------------------------------------------------
# Scenario
# -----------------------------------------------------------------------------
def write_bits(path, chan):
    with open(path, "w") as f:
        f.write(f"{chan['count']}\n")
        for bits in chan["bits"][:chan["count"]]:
            f.write("".join(str(int(v)) for v in bits[0]) + " " + "".join(str(int(v)) for v in bits[1]) + "\n")


def converge_link(sc, b, taps, group, tag, link, seed, delay_preset=False):
    """Acquisition from reset on one draw of a link, the bank generated in reset."""
    target = -(-lock.TARGET_SYMBOLS // b.s)
    words = TARGETS * target
    tail = (lock.FINAL_WINDOWS + 2) * acq.WINDOW
    phase, carrier = draw_phases(seed)
    chan = lock.impaired_channel(words, link.disp, seed, link.snr, link.cfo, lock.LOCK_LINEWIDTH, link.theta,
                                 link.phi, phase, carrier, BACKOFF, True, ppm=link.ppm)
    model = ConvergeModel(b, taps, link, seed, phase, chan, delay_preset)
    truth = model.truth()
    sc.log[f"{tag}.link"] = dict(snr_db=link.snr, disp_ps_nm=link.disp, theta=link.theta, phi=link.phi,
                                 cfo_hz=link.cfo, ppm=link.ppm, full_duty=link.full_duty, seed=seed,
                                 phase_samples=round(phase, 3), carrier_deg=round(carrier, 1))
    sc.log[f"{tag}.demapper_input_snr_db"] = [round(float(v), 2) for v in truth]
    sc.log[f"{tag}.words"] = words
    lock.write_adc_fast(sc.out / f"{tag}_adc.hex", chan["adc"])
    write_bits(sc.out / f"{tag}_ber.txt", chan)
    writes = [(A_IRQ_ENABLE, IRQ_ALL), (A_CD_DISP, int(link.disp)), (top.A_CD_CTRL, CD_SRC),
              (top.A_CD_CTRL, CD_SRC | CD_GEN)]
    with open(sc.out / f"{tag}_regs.txt", "w") as f:
        for addr, data in writes:
            f.write(f"{addr:03x} {hexw(data)}\n")

    sc(f"group {group}")
    sc("rst 8")
    if link.full_duty:
        sc(f"gap {GAP_NONE} 0 0")
    else:
        sc(f"gap {GAP_RANDOM} {GAP_SEED_BASE + seed} {OPERATING_DUTY_PPM}")
    sc(f"load {tag}_adc.hex")
    sc(f"prog {tag}_regs.txt")
    sc(f"wait {GEN_WAIT_CLOCKS}")
    sc(f"field {lock.A_STATUS:03x} 2 1 0 0 0 {tag}_gen_done")
    sc(f"w {lock.A_ACQ_CTRL:03x} {hexw(ACQ_RUN | ACQ_KEEP_BANK | (lock.ACQ_SETTLE_RESET << 8))}")
    sc(f"w {lock.A_DM_CTRL:03x} {hexw(lock.DM_DIFF)}")
    sc("clear")
    sc(f"w {lock.A_CTRL:03x} {hexw(lock.CTRL_COMMIT)}")
    sc(f"w {lock.A_CTRL:03x} {hexw(lock.CTRL_ENABLE)}")
    sc(f"playbg {words}")
    sc(f"probe {PROBE_WORDS}")
    # The switch to RDE raises the estimate again, so a lock taken while the
    # equalizer still runs CMA is early. EQ_STATUS.MODE must read RDE in the
    # poll that first sees both bits.
    sc(f"polllockfield {lock.A_STATUS:03x} {hexw(LOCK_MASK)} {hexw(LOCK_MASK)} {target} {tag}_lock "
       f"{A_EQ_STATUS:03x} 0 {EQ_MODE_WIDTH} {EQ_MODE_RDE} {EQ_MODE_RDE} {tag}_mode_at_lock")
    sc("llrmark")
    # SNR_EST averages the last windows, so the estimate after the lock is
    # read once its sums hold only words that entered after the lock. The
    # estimate at the lock-time target is read from that word, or from the
    # end of the poll when no lock came before it.
    sc(f"snrlock {(cm.snr_avg_windows(b.s) + 1) * acq.WINDOW + lock.SNR_DELAY} {lock.MARK_WINDOWS} {target}")
    sc(f"waitw {words - tail}")
    sc(f"snrfinal {lock.FINAL_WINDOWS} {cm.q88(lock.LOCK_TOLERANCE_DB)} {tag}_snr_mark {tag}_snr_target")
    sc(f"w {lock.A_STATS_CTRL:03x} 00000001")
    for addr, name in ((lock.A_ACQ_STATUS, "acq_status"), (A_EQ_STATUS, "eq_status"), (lock.A_CFO_EST, "cfo_est"),
                       (lock.A_SING_COUNT, "sing_count"), (lock.A_SLIP_X, "slip_x"), (lock.A_SLIP_Y, "slip_y"),
                       (lock.A_LOSS_COUNT, "loss_count"), (A_DROP_COUNT, "drop_count")):
        sc(f"show {addr:03x} {tag}_{name}")
    sc("waitdone")
    sc("flush 400")
    lo, hi = (w * b.s for w in acq.BER_SHIFT_WORDS)
    sc(f"berlock {tag}_ber.txt {acq.BER_WORDS} {lo} {hi} {acq.BER_MARGIN} {min(truth):.2f}")


def scenario_converge(sc, links, randoms=(), n=64, taps=15, wd=11, wt=9, wf=6, delay_preset=False):
    """Both LOCK bits inside 2^17 symbols from reset, EQ_STATUS.MODE at RDE
    when they are first seen, the SNR estimate after the lock and at the
    lock-time target within 0.5 dB of the final one, and the bit errors
    after the lock in keeping with the demapper-input SNR of the model of
    the build on the same link.

    links maps a link name to its draws. randoms is a pair of the seed and
    the count of random links, each run on one draw. delay_preset moves the
    delay of dispersion at the carrier offset from the model taps into the
    sampling phase of their preset."""
    top.N = n
    b = ib_model.Build(n=n, wd=wd, wt=wt, wf=wf)
    sc.log["build"] = dict(n=n, taps=taps, wd=wd, wt=wt, wf=wf)
    for name, seeds in links.items():
        for seed in seeds:
            converge_link(sc, b, taps, name, f"{name}{seed}", LINKS[name], seed, delay_preset)
    if randoms:
        seed, count = randoms
        for k, link in enumerate(random_links(seed, count, n)):
            converge_link(sc, b, taps, "r", f"r{k}", link, seed * 100 + k, delay_preset)
    sc("locksummary")


SCENARIOS = dict(
    converge=lambda sc: scenario_converge(sc, dict(a=DRAWS, b=DRAWS, d=DRAWS, e=DRAWS), randoms=(11, 10)),
    converge_t7=lambda sc: scenario_converge(sc, dict(a=(1, 2, 3, 4), b=(1, 2, 3, 4), d=(1, 2, 3, 4), e=(1, 2, 3, 4)),
                                             randoms=(12, 14), taps=7),
    converge_t21=lambda sc: scenario_converge(sc, dict(a=DRAWS, b=DRAWS, d=DRAWS, e=(1, 2, 3, 4, 5, 6)),
                                              randoms=(13, 8), taps=21, wd=14, wt=12, wf=8),
    converge_wd9=lambda sc: scenario_converge(sc, dict(a=(1, 2, 3, 4), b=(1, 2, 3, 4), d=(1, 2), e=(1, 2)),
                                              randoms=(14, 6), wd=9),
    converge_n256=lambda sc: scenario_converge(sc, dict(a=(1, 2), b=(1, 2), d=(1, 2), e=DRAWS), randoms=(15, 2), n=256),
    converge_n256_full=lambda sc: scenario_converge(sc, dict(a=DRAWS, b=DRAWS, d=DRAWS, e=(1, 2, 3, 4, 5, 6, 7, 8)),
                                                    randoms=(15, 8), n=256),
    converge_n256_t21=lambda sc: scenario_converge(sc, dict(a=(1, 2), b=(1, 2), d=(1, 2), e=(1, 2, 3, 4)),
                                                   randoms=(16, 4), n=256, taps=21, wd=14, wt=12, wf=8),
    converge_n448_t7=lambda sc: scenario_converge(sc, dict(a=(1, 2), b=(1, 2), d=(1, 2), e=(1, 2, 3)),
                                                  randoms=(17, 4), n=448, taps=7, delay_preset=True),
    converge_n448_t21=lambda sc: scenario_converge(sc, dict(a=(1, 2), b=(1, 2), d=(1, 2), e=(1, 2, 3)),
                                                   randoms=(18, 4), n=448, taps=21),
)


def main():
    lock.run(SCENARIOS, "lock after convergence stimulus")


if __name__ == "__main__":
    main()
