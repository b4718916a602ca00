#!/usr/bin/env python3
# =============================================================================
# gen.py : acquisition from reset over a grid of launches
# =============================================================================

import argparse
import importlib.util
import math
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tests" / "top_common"))

import gen as top  # noqa: E402
import ib_carrier_model as cm  # noqa: E402
import ib_model  # noqa: E402
import ib_sym_model as sm  # noqa: E402

# The lock generator shares the module name of the top one
_spec = importlib.util.spec_from_file_location("top_lock_gen", ROOT / "dv" / "tests" / "top_lock_common" / "gen.py")
lock = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(lock)

# -----------------------------------------------------------------------------
# Grid and settings
# -----------------------------------------------------------------------------
THETAS = (0.0, 22.5, 45.0, 67.5)
PHIS = (0.0, 45.0, 90.0)
CFOS = (0.0, 1.0e9, -1.0e9)
HOLD_WORDS = 256
A_LOSS_COUNT = 0x25C
LOCK_MASK = lock.STATUS_LOCK_X | lock.STATUS_LOCK_Y


def scenario_grid(sc, n, seed):
    """Every launch of the grid from reset, the loops at the settings of the
    lock-time test: lock inside 2^17 symbols, kept to the end, and the
    frequency loop on the channel's offset."""
    top.N = n
    b = ib_model.Build(n=n)
    target = -(-lock.TARGET_SYMBOLS // b.s)
    coef = ib_model.cd_bank(b, 400.0)
    period, _, _ = top.timing_preset(b, 0.3)
    cfg = sm.ChainConfig(period=period, phase=0, diff=True, taps=sm.spike_taps(lock.EQ_TAPS))
    words = target + HOLD_WORDS
    sigma = lock.sigma_turns_pairs(2 * (b.s // 2) * 2**cm.AVG_MIN, 16.0)
    tolerance = 4 * sigma / math.sqrt(2 ** (lock.LOCK_TIME_GAIN + 1))
    sc.log["target_words"] = target
    launches = [(t, p) for t in THETAS for p in PHIS]
    for index, (theta, phi) in enumerate(launches):
        cfo = CFOS[index % len(CFOS)]
        tag = f"grid{index}"
        chan = top.make_channel(words, 400.0, seed + index, 20.0, cfo, 100e3, theta, phi, 0.3, 0.0,
                                27.0, 12.0, True)
        top.write_adc(sc.out / f"{tag}_adc.hex", chan["adc"])
        writes = top.register_writes(b, coef, cfg, True)[:-1]
        writes += [(top.A_FE_CTRL, lock.FE_CTRL_RUN), (top.A_TR_CTRL, lock.TR_CTRL_RUN),
                   (top.A_EQ_CTRL, lock.EQ_CTRL_RUN), (lock.A_CFO_CTRL, lock.cfo_ctrl()),
                   (lock.A_CFO_FREQ, 0), (lock.A_DM_CTRL, lock.DM_DIFF),
                   (lock.A_LOCK_CFG, lock.lock_cfg()), (top.A_CTRL, lock.CTRL_COMMIT)]
        with open(sc.out / f"{tag}_regs.txt", "w") as f:
            for addr, data in writes:
                f.write(f"{addr:03x} {data & 0xFFFFFFFF:08x}\n")
        sc.log[f"{tag}.channel"] = dict(theta=theta, phi=phi, cfo_hz=cfo)
        sc.start(tag, acq_run=1)
        sc(f"playbg {words}")
        sc(f"poll {lock.A_STATUS:03x} {LOCK_MASK:08x} {LOCK_MASK:08x} {target} {tag}_lock 0")
        sc(f"waitw {words - 8}")
        sc(f"r {lock.A_STATUS:03x} {LOCK_MASK:08x} {LOCK_MASK:08x}")
        sc(f"w {lock.A_STATS_CTRL:03x} 00000001")
        sc(f"r {A_LOSS_COUNT:03x} 00000000 ffffffff")
        for addr, name in ((lock.A_SNR_EST, "snr_est"), (lock.A_SING_COUNT, "sing_count"),
                           (lock.A_SLIP_X, "slip_x"), (lock.A_SLIP_Y, "slip_y")):
            sc(f"show {addr:03x} {tag}_{name}")
        sc.freq_range(lock.A_CFO_EST, cm.turns(cfo), tolerance, f"{tag}_cfo_tracked")
        sc("waitdone")


def main():
    parser = argparse.ArgumentParser(description="acquisition grid stimulus")
    parser.add_argument("--n", type=int, default=64)
    parser.add_argument("--seed", type=int, default=60)
    parser.add_argument("out")
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    sc = lock.Script(out)
    scenario_grid(sc, args.n, args.seed)
    sc.write()


if __name__ == "__main__":
    main()
