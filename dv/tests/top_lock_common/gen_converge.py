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
# full duty. Link E is the first case of the lock-time grid at the SNR of
# BER 1e-3 (launch 0/0, 0 Hz, 400 ps/nm).
@dataclass
class Link:
    snr: float
    disp: float
    theta: float
    phi: float
    cfo: float
    ppm: float


LINKS = {
    "a": Link(snr=21.4, disp=-450.0, theta=5.0, phi=-59.0, cfo=-0.14e9, ppm=-60.0),
    "b": Link(snr=20.0, disp=250.0, theta=45.0, phi=0.0, cfo=0.35e9, ppm=0.0),
    "d": Link(snr=19.4, disp=24.0, theta=64.0, phi=135.0, cfo=1.97e9, ppm=0.0),
    "e": Link(snr=lock.LOCK_SNRS[0], disp=400.0, theta=0.0, phi=0.0, cfo=0.0, ppm=0.0),
}

# Draws of bits, noise and phase noise per link, each seeded by its number.
# Whether a lock comes early depends on the window noise on the CMA plateau
# and on the rise after the switch, so one draw is not enough.
DRAWS = (1, 2, 3)

PHASE = 0.3
CARRIER_DEG = 27.0
BACKOFF = 12.0

# Run length in lock-time targets. The estimate is final well before the
# end, also at 21 taps, where the equalizer converges last.
TARGETS = 2
PROBE_WORDS = 64
GEN_WAIT_CLOCKS = 2000


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
class ConvergeModel(lock.Case):
    """Bit-exact chain of the build on the ADC words of a link with every
    loop preset: taps trained on the noiseless link with the offset
    present, the timing period of the sampling-clock offset and the NCO at
    the channel offset."""

    def __init__(self, b, taps, link, seed, chan):
        self.b = b
        self.taps = taps
        self.diff = True
        self.cfo = link.cfo
        self.snr = link.snr
        self.coef = ib_model.cd_bank(b, link.disp)
        period, tr_phase, self.offset = top.timing_preset(b, PHASE, link.ppm)
        self.cfg = sm.ChainConfig(period=period, phase=tr_phase, diff=True)
        clean = top.make_channel(lock.TRAIN_WORDS, link.disp, seed, None, link.cfo, 0.0, link.theta, link.phi, PHASE,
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


def converge_link(sc, b, taps, name, seed):
    """Acquisition from reset on one draw of a link, the bank generated in reset."""
    link = LINKS[name]
    tag = f"{name}{seed}"
    target = -(-lock.TARGET_SYMBOLS // b.s)
    words = TARGETS * target
    tail = (lock.FINAL_WINDOWS + 2) * acq.WINDOW
    chan = lock.impaired_channel(words, link.disp, seed, link.snr, link.cfo, lock.LOCK_LINEWIDTH, link.theta,
                                 link.phi, PHASE, CARRIER_DEG, BACKOFF, True, ppm=link.ppm)
    model = ConvergeModel(b, taps, link, seed, chan)
    truth = model.truth()
    sc.log[f"{tag}.link"] = dict(snr_db=link.snr, disp_ps_nm=link.disp, theta=link.theta, phi=link.phi,
                                 cfo_hz=link.cfo, ppm=link.ppm, seed=seed)
    sc.log[f"{tag}.demapper_input_snr_db"] = [round(float(v), 2) for v in truth]
    sc.log[f"{tag}.words"] = words
    lock.write_adc_fast(sc.out / f"{tag}_adc.hex", chan["adc"])
    write_bits(sc.out / f"{tag}_ber.txt", chan)
    writes = [(A_IRQ_ENABLE, IRQ_ALL), (A_CD_DISP, int(link.disp)), (top.A_CD_CTRL, CD_SRC),
              (top.A_CD_CTRL, CD_SRC | CD_GEN)]
    with open(sc.out / f"{tag}_regs.txt", "w") as f:
        for addr, data in writes:
            f.write(f"{addr:03x} {hexw(data)}\n")

    sc(f"group {name}")
    sc("rst 8")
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
    # read once its sums hold only words that entered after the lock
    sc(f"waitrel {(cm.snr_avg_windows(b.s) + 1) * acq.WINDOW + lock.SNR_DELAY}")
    sc(f"snrmark {lock.MARK_WINDOWS}")
    sc(f"waitw {words - tail}")
    sc(f"snrcmp {lock.FINAL_WINDOWS} {cm.q88(lock.LOCK_TOLERANCE_DB)} {tag}_snr_mark")
    sc(f"w {lock.A_STATS_CTRL:03x} 00000001")
    for addr, name in ((lock.A_ACQ_STATUS, "acq_status"), (A_EQ_STATUS, "eq_status"), (lock.A_CFO_EST, "cfo_est"),
                       (lock.A_SING_COUNT, "sing_count"), (lock.A_SLIP_X, "slip_x"), (lock.A_SLIP_Y, "slip_y"),
                       (lock.A_LOSS_COUNT, "loss_count"), (A_DROP_COUNT, "drop_count")):
        sc(f"show {addr:03x} {tag}_{name}")
    sc("waitdone")
    sc("flush 400")
    lo, hi = (w * b.s for w in acq.BER_SHIFT_WORDS)
    sc(f"berlock {tag}_ber.txt {acq.BER_WORDS} {lo} {hi} {acq.BER_MARGIN} {min(truth):.2f}")


def scenario_converge(sc, links, taps=15, wd=11, wt=9, wf=6):
    """Both LOCK bits inside 2^17 symbols from reset, EQ_STATUS.MODE at RDE
    when they are first seen, the SNR estimate after the lock within 0.5 dB
    of the final one, and the bit errors after the lock in keeping with the
    demapper-input SNR of the model of the build on the same link."""
    b = ib_model.Build(n=top.N, wd=wd, wt=wt, wf=wf)
    sc.log["build"] = dict(n=top.N, taps=taps, wd=wd, wt=wt, wf=wf)
    for name in links:
        for seed in DRAWS:
            converge_link(sc, b, taps, name, seed)
    sc("locksummary")


SCENARIOS = dict(converge=lambda sc: scenario_converge(sc, "ade"),
                 converge_t7=lambda sc: scenario_converge(sc, "ade", taps=7),
                 converge_t21=lambda sc: scenario_converge(sc, "abe", taps=21, wd=14, wt=12, wf=8),
                 converge_wd9=lambda sc: scenario_converge(sc, "a", wd=9))


def main():
    lock.run(SCENARIOS, "lock after convergence stimulus")


if __name__ == "__main__":
    main()
