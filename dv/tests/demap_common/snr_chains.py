#!/usr/bin/env python3
# =============================================================================
# snr_chains.py : SNR_EST reads over chains, builds and symbol levels
# =============================================================================
"""Single SNR_EST reads against the demapper-input SNR over a set of chains.

Usage: snr_chains.py CHAIN OUT_JSON
       snr_chains.py --fit JSON...
       snr_chains.py --table JSON...

Each chain runs records from the ADC codes to the demapper input through the
bit-exact chain model, with the frequency NCO at the channel's zero offset
and the phase search running. A trained chain has 400 ps/nm of dispersion
and a 35/25 degree launch, with taps trained by least squares on a noiseless
record. A clean chain has no dispersion and no rotation, a zero-dispersion
bank, centre-spike taps and the front-end gain preset that puts the
noiseless symbols on the grid, scaled by the level offset of the chain.
Both lose the level of the noise at the ADC, which scales the signal with
the noise to its back-off, so their symbols lie below the grid at low SNR.
A signal chain is a clean chain whose gain also makes up that loss, so that
its symbols lie on the grid at every SNR.

Every window end at which the sliding sums hold A windows, none of them
among the first four of the record, gives one read of the integer estimate
of the design, whose bias table is indexed by the logarithm difference with
the level term. Its reference is the demapper-input SNR of the symbols of its
windows, against the transmitted points with the best quadrant rotation per
block of 64 symbols. The second form prints the correction points of the
bias table, fitted over the chains, and the third the reads of each chain
with the table of the model.
"""

import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tests" / "top_common"))
sys.path.insert(0, str(HERE))
import gen as top  # noqa: E402
import ib_model  # noqa: E402
import ib_sym_model as sm  # noqa: E402
import snr_model  # noqa: E402

# -----------------------------------------------------------------------------
# Chains
# -----------------------------------------------------------------------------
TOLERANCE_DB = 0.5
SKIP_WINDOWS = 4
TRUTH_BLOCK = 64
SEEDS = 9
RECORD_WORDS = {64: 1200, 256: 420, 448: 300}
BACKOFF_DB = 12.0
SAMPLE_PHASE = 0.3
CARRIER_DEG = 27.0
TRAIN_WORDS = 400
TRAINED_DISP = 400.0
TRAINED_LAUNCH = (35.0, 25.0)
TRAINED_SNRS = (10.8, 11.1, 11.4, 11.8, 12.2, 12.6, 13.2, 14.2, 15.5, 18.0, 21.0, 26.0)
CLEAN_SNRS = (11.4, 11.8, 12.2, 12.6, 13.0, 13.5, 14.2, 15.5, 18.0, 21.0, 26.0)
# Front-end gain search for the clean chains, from a start that no build clips
GAIN_START = 5000
GAIN_STEPS = 4

WIDTHS = {"wd9": dict(wd=9, wt=6, wf=4, taps=7), "wd14": dict(wd=14, wt=12, wf=8, taps=21)}


def chain(name):
    """Settings of a chain name: link_nN[_lwK][_wdW][_levelL][_signal]."""
    parts = name.split("_")
    cfg = dict(link=parts[0], n=64, wd=11, wt=9, wf=6, taps=15, linewidth=100e3, level_db=0.0, signal=False)
    for part in parts[1:]:
        if part == "signal":
            cfg["signal"] = True
        elif part.startswith("n"):
            cfg["n"] = int(part[1:])
        elif part.startswith("lw"):
            cfg["linewidth"] = 1e3 * int(part[2:])
        elif part in WIDTHS:
            cfg.update(WIDTHS[part])
        elif part.startswith("level"):
            cfg["level_db"] = float(part[5:].replace("m", "-").replace("p", "+")) / 10
        else:
            raise SystemExit(f"unknown chain part {part}")
    if cfg["link"] not in ("trained", "clean") or (cfg["signal"] and cfg["link"] != "clean"):
        raise SystemExit(f"unknown link {cfg['link']}")
    return cfg


def record(cfg, snr, seed, words, gain=None):
    """Demapper input and the transmitted points of each of its symbols."""
    top.N = cfg["n"]
    top.EQ_TAPS = cfg["taps"]
    b = ib_model.Build(n=cfg["n"], wd=cfg["wd"], wt=cfg["wt"], wf=cfg["wf"])
    trained = cfg["link"] == "trained"
    disp = TRAINED_DISP if trained else 0.0
    theta, phi = TRAINED_LAUNCH if trained else (0.0, 0.0)
    coef = ib_model.cd_bank(b, disp)
    period, phase, offset = top.timing_preset(b, SAMPLE_PHASE)
    fe = ib_model.FeConfig.held(b)
    if gain is not None:
        fe.agc_init = [int(gain)] * ib_model.NLANE
    chain_cfg = sm.ChainConfig(period=period, phase=phase, diff=True, fe=fe)
    if trained:
        clean = top.make_channel(min(words, TRAIN_WORDS), disp, seed, None, 0.0, 0.0, theta, phi, SAMPLE_PHASE,
                                 0.0, 0.0, BACKOFF_DB, True)
        chain_cfg.taps = top.train_taps(b, coef, chain_cfg, clean, offset)
    else:
        chain_cfg.taps = sm.spike_taps(cfg["taps"])
    chan = top.make_channel(words, disp, seed, snr, 0.0, cfg["linewidth"] if snr is not None else 0.0, theta, phi,
                            SAMPLE_PHASE, 0.0, CARRIER_DEG, BACKOFF_DB, True)
    fixed = sm.run_fixed(b, chan["adc"], coef, chain_cfg, eq_taps=cfg["taps"])
    cpr = fixed["cpr"]
    delay = sm.CPR_H + sm.eq_delay(cfg["taps"])
    k = (np.arange(cpr.re.shape[1]) - delay + offset) % chan["count"]
    return b, cpr.re + 1j * cpr.im, chan["points"][k].T


def grid_gain(cfg):
    """Front-end gain that puts the noiseless demapper input on the grid."""
    gain = GAIN_START
    level = 0.0
    for _ in range(GAIN_STEPS):
        b, y, points = record(cfg, None, 1, TRAIN_WORDS, gain)
        first = 2 * snr_model.WINDOW * b.s
        z = y[:, first:] / sm.SYM_UNIT
        x = points[:, first:]
        level = np.mean([max(np.vdot(x[p] * 1j**r, z[p]).real for r in range(4)) / np.vdot(x[p], x[p]).real
                         for p in range(2)])
        gain = int(round(gain / level))
    if abs(level - 1) > 0.005:
        raise SystemExit(f"the gain search ends at a level of {level:.4f}")
    return gain


def window_rows(b, y, points):
    """Per polarization and window: error, signal and correlation sums, and
    the reference signal and error powers of the window."""
    size = snr_model.WINDOW * b.s
    first = SKIP_WINDOWS * size
    z = y / sm.SYM_UNIT
    out = []
    for p in range(2):
        rows = []
        for start in range(first, y.shape[1] - size + 1, size):
            esum, psum, csum = snr_model.powers(y[p, start:start + size])
            signal = error = 0.0
            for block in range(start, start + size, TRUTH_BLOCK):
                part = slice(block, block + TRUTH_BLOCK)
                error += min(float(np.sum(np.abs(z[p, part] - points[p, part] * 1j**r) ** 2)) for r in range(4))
                signal += float(np.sum(np.abs(points[p, part]) ** 2))
            rows.append((esum, psum, csum, signal, error))
        out.append(rows)
    return out


def reads(rows, average):
    """Error of every read against its reference, the reference in dB, the
    logarithm difference D of the read and its table index value."""
    errors, truths, ratios, indices = [], [], [], []
    for k in range(average - 1, len(rows)):
        part = rows[k - average + 1:k + 1]
        esum, psum, csum = (sum(r[j] for r in part) for j in range(3))
        truth = 10 * math.log10(sum(r[3] for r in part) / sum(r[4] for r in part))
        errors.append(snr_model.snr_db(psum, esum, csum) / 256 - truth)
        truths.append(truth)
        ratios.append(snr_model.log2_q12(psum) - snr_model.log2_q12(esum))
        indices.append(snr_model.index_value(psum, esum, csum))
    return errors, truths, ratios, indices


def run(name, out):
    cfg = chain(name)
    gain = None
    if cfg["link"] == "clean":
        gain = int(round(grid_gain(cfg) * 10 ** (cfg["level_db"] / 20)))
    average = snr_model.avg_windows(snr_model.s_of(cfg["n"]))
    points = []
    for snr in TRAINED_SNRS if cfg["link"] == "trained" else CLEAN_SNRS:
        errors, truths, ratios, indices = [], [], [], []
        # The ADC scales signal and noise together to its back-off
        record_gain = gain
        if cfg["signal"]:
            record_gain = int(round(gain * math.sqrt(1 + top.SPS * 10 ** (-snr / 10))))
        for seed in range(SEEDS):
            b, y, ref = record(cfg, snr, 100 + seed + int(snr * 10) * 7, RECORD_WORDS[cfg["n"]] + 8, record_gain)
            for rows in window_rows(b, y, ref):
                e, t, d, u = reads(rows, average)
                errors += e
                truths += t
                ratios += d
                indices += u
        errors = np.array(errors)
        point = dict(channel=snr, input=float(np.mean(truths)), reads=len(errors),
                     inside=float(np.mean(np.abs(errors) <= TOLERANCE_DB)), mean=float(np.mean(errors)),
                     sd=float(np.std(errors)), ratio=ratios, index=indices, truth=truths)
        points.append(point)
        print(f"{name}: channel {snr:4.1f} dB, input {point['input']:5.2f} dB, {100 * point['inside']:5.1f} % "
              f"within, mean {point['mean']:+.2f} dB, sd {point['sd']:.2f} dB", flush=True)
    out.write_text(json.dumps(dict(chain=name, settings=cfg, gain=gain, points=points)))


def estimate_db(ratio, index):
    """SNR_EST of a logarithm difference D and its index value (section 4.3), dB."""
    step = min(max((index - snr_model.CORR_BASE) // snr_model.CORR_STEP, 0), snr_model.CORR_SIZE - 1)
    return (snr_model.round_shift(12330 * ratio, 16) - snr_model.CR[step]) / 256


def table(files, low=10.0, high=24.0):
    """Per chain, the point from low to high dB with the lowest share of
    reads within the tolerance, the range of the mean error over those
    points, and every point, with the bias table of the model."""
    for path in files:
        result = json.loads(Path(path).read_text())
        rows = []
        for point in result["points"]:
            errors = np.array([estimate_db(d, u) for d, u in zip(point["ratio"], point["index"])]) - np.array(point["truth"])
            inside = float(np.mean(np.abs(errors) <= TOLERANCE_DB))
            rows.append((point["input"], inside, float(np.mean(errors))))
        scored = [r for r in rows if low <= r[0] <= high]
        worst = min(scored, key=lambda r: r[1])
        means = [r[2] for r in scored]
        print(f"{result['chain']:24s} worst {worst[0]:5.2f} dB {100 * worst[1]:5.1f} % mean {worst[2]:+.2f} dB, "
              f"means {min(means):+.2f} to {max(means):+.2f} dB")
        print("    " + " | ".join(f"{x:5.2f} {100 * r:3.0f} % {m:+.2f}" for x, r, m in rows))


# -----------------------------------------------------------------------------
# Bias points
# -----------------------------------------------------------------------------
# Index values at which the correction is fitted, dB
FIT_POINTS = tuple(round(11.0 + 0.25 * k, 2) for k in range(45))
# Chains that must reach a fit point, and the correction taken as zero
FIT_CHAINS = 6
ZERO_DB = 0.5 / 256
DB_PER_UNIT = 10 * math.log10(2) / 4096


def chain_curve(result):
    """Mean index value and mean correction of each SNR point."""
    curve = []
    for point in result["points"]:
        index = np.array(point["index"]) * DB_PER_UNIT
        raw = np.array(point["ratio"]) * DB_PER_UNIT
        curve.append((float(np.mean(index)), float(np.mean(raw - np.array(point["truth"])))))
    curve.sort()
    return curve


def fit(files):
    """Correction at each fit point, halfway between the extreme chain means.

    The chains with a level offset stay out of the fit, so that they check
    the level term of the index."""
    curves = []
    for path in files:
        result = json.loads(Path(path).read_text())
        if result["settings"]["level_db"] == 0.0:
            curves.append(chain_curve(result))
    points = []
    for x in FIT_POINTS:
        values = []
        for curve in curves:
            xs = [c[0] for c in curve]
            if xs[0] <= x <= xs[-1]:
                values.append(float(np.interp(x, xs, [c[1] for c in curve])))
        if len(values) < FIT_CHAINS:
            continue
        centre = (min(values) + max(values)) / 2
        points.append((x, round(centre, 3) if centre >= ZERO_DB else 0.0, max(values) - min(values), len(values)))
        if centre < ZERO_DB:
            break
    for x, c, spread, count in points:
        print(f"    ({x:.2f}, {c:.3f}),  # spread {spread:.3f} dB over {count} chains")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", action="store_true")
    parser.add_argument("--fit", action="store_true")
    parser.add_argument("args", nargs="+")
    args = parser.parse_args()
    if args.table:
        table(args.args)
        return
    if args.fit:
        fit(args.args)
        return
    if len(args.args) != 2:
        raise SystemExit("usage: snr_chains.py CHAIN OUT_JSON")
    run(args.args[0], Path(args.args[1]))


if __name__ == "__main__":
    main()
