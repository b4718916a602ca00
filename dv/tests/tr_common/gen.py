#!/usr/bin/env python3
# =============================================================================
# gen.py : stimulus and expected values of the timing recovery tests
# =============================================================================
"""Usage: gen.py N BUILD_DIR

Writes, for each scenario, into BUILD_DIR/seedK (K = 1 interp, 2 rate,
3 overflow, 4 gaps), sched.hex (one line per clock), cfg.hex, and the expected output
words, drops, tones and periods of the model, all in BUILD_DIR. The
scenario interp also measures the interpolation error of every mu code and
fails if any code is above -30 dB.
"""

import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import tr_model as tm  # noqa: E402

WD = tm.WD_DEFAULT
WE = tm.WE
W_INTERP = tm.W_INTERP
PERIOD_NOMINAL = 0x12492492
LIMIT_DB = -30.0


# -----------------------------------------------------------------------------
# Packing
# -----------------------------------------------------------------------------
def pack(values, width):
    mask = (1 << width) - 1
    word = 0
    for i, v in enumerate(values):
        word |= (int(v) & mask) << (i * width)
    return word


def hexline(word, bits):
    return format(word, "0{}x".format((bits + 3) // 4))


def cfg_word(cfg):
    fields = [(cfg["phase"], 32), (cfg["period"], 32), (cfg["bin_hi"], 10), (cfg["bin_lo"], 10),
              (cfg["ki"], 4), (cfg["kp"], 4), (cfg["preset"], 1), (cfg["freeze"], 1)]
    word = 0
    shift = 0
    for value, width in fields:
        word |= (value & ((1 << width) - 1)) << shift
        shift += width
    return word, shift


def complex_word(arr, width):
    """arr [pol][re/im][k] -> packed {im, re} per element, element index fastest after pol."""
    values = []
    for p in range(arr.shape[0]):
        for k in range(arr.shape[2]):
            values.append(arr[p, 0, k])
            values.append(arr[p, 1, k])
    return pack(values, width)


# -----------------------------------------------------------------------------
# Signals
# -----------------------------------------------------------------------------
def bandlimited(rng, nsamp, rms):
    spec = (rng.standard_normal(nsamp) + 1j * rng.standard_normal(nsamp))
    spec *= np.sqrt(tm.coef_gen.signal_psd(np.fft.fftfreq(nsamp)))
    x = np.fft.ifft(spec)
    return x * rms / np.sqrt(np.mean(x.real ** 2))


def words_from(rng, count, p, kind):
    """count words [pol][re/im][P] of int64."""
    out = np.zeros((count, 2, 2, p), dtype=np.int64)
    for pol in range(2):
        if kind == "band":
            x = bandlimited(rng, count * p, 110.0)
            out[:, pol, 0, :] = np.clip(np.round(x.real), -512, 511).reshape(count, p)
            out[:, pol, 1, :] = np.clip(np.round(x.imag), -512, 511).reshape(count, p)
        else:
            out[:, pol] = rng.integers(-512, 512, size=(count, 2, p))
    return out


def spectrum(rng, n):
    return rng.integers(-(1 << (WD - 1)), 1 << (WD - 1), size=(2, 2, n)).astype(np.int64)


# -----------------------------------------------------------------------------
# Interpolation error per mu code
# -----------------------------------------------------------------------------
def interp_error(out_dir):
    rng = np.random.default_rng(7)
    nsamp = 8192
    x = bandlimited(rng, nsamp, 110.0)
    spec = np.fft.fft(x)
    freq = np.fft.fftfreq(nsamp)
    xr = np.round(x.real).astype(np.int64)
    xi = np.round(x.imag).astype(np.int64)
    base = np.arange(16, nsamp - 16, 3)
    idx = base[:, None] + np.arange(tm.TAPS)[None, :] - (tm.HALF - 1)
    rows = []
    worst = (-1e9, 0)
    for code in range(1 << tm.MU_BITS):
        mu = code / (1 << tm.MU_BITS)
        yr, _ = tm.interpolate(xr[idx], np.full(len(base), code))
        yi, _ = tm.interpolate(xi[idx], np.full(len(base), code))
        y = (yr + 1j * yi) * 2.0 ** (WE - W_INTERP)
        ideal = np.fft.ifft(spec * np.exp(2j * np.pi * freq * mu))[base]
        err = np.mean(np.abs(y - ideal) ** 2) / np.mean(np.abs(ideal) ** 2)
        db = 10 * np.log10(err)
        rows.append((code, db))
        worst = max(worst, (db, code))
    with open(out_dir / "interp_error.txt", "w") as f:
        f.write("# mu code, error to signal in dB\n")
        for code, db in rows:
            f.write("%3d %7.2f\n" % (code, db))
    print("interpolation error: worst %.2f dB at code %d" % worst)
    if worst[0] > LIMIT_DB:
        raise SystemExit("interpolation error above %.0f dB at code %d" % (LIMIT_DB, worst[1]))


# -----------------------------------------------------------------------------
# Schedules
# -----------------------------------------------------------------------------
def base_cfg(n):
    return dict(freeze=0, preset=1, kp=4, ki=10, bin_lo=0, bin_hi=n - 1,
                period=PERIOD_NOMINAL, phase=0)


class Schedule:
    def __init__(self, n, seed):
        self.n = n
        self.b = tm.build(n)
        self.rng = np.random.default_rng(seed)
        self.cycles = []
        self.cfgs = []
        self.pending = None
        self.pend_epoch = 0
        self.epoch = 0

    def cfg_index(self, cfg):
        if cfg not in self.cfgs:
            self.cfgs.append(dict(cfg))
        return self.cfgs.index(cfg)

    def cycle(self, rst_n, valid, data=None, spec=None):
        b = self.b
        c = dict(rst_n=rst_n, valid=valid, cfg=dict(self.pending), cfg_index=self.cfg_index(self.pending),
                 epoch=self.pend_epoch, side=dict(epoch=self.epoch, bank=int(self.rng.integers(2))),
                 data=data if data is not None else np.zeros((2, 2, b["P"]), dtype=np.int64),
                 spec_valid=spec is not None,
                 spec=spec if spec is not None else np.zeros((2, 2, self.n), dtype=np.int64))
        self.cycles.append(c)

    def reset(self, cfg, cycles=4):
        self.pending = dict(cfg)
        for _ in range(cycles):
            self.cycle(0, 0)
        self.epoch = self.pend_epoch
        self.idle(4, rst_n=1)

    def idle(self, cycles, rst_n=1):
        for _ in range(cycles):
            self.cycle(rst_n, 0)

    def commit(self, cfg):
        """New pending settings, then words of the new epoch after 4 clocks."""
        self.pending = dict(cfg)
        self.pend_epoch ^= 1
        self.idle(4)
        self.epoch = self.pend_epoch

    def words(self, data, gaps):
        for w in range(len(data)):
            while not gaps():
                self.cycle(1, 0)
            self.cycle(1, 1, data[w], spectrum(self.rng, self.n))

    def flush(self):
        self.idle(24)


def gap_none():
    return lambda: True


def gap_periodic(on, period):
    state = dict(c=0)

    def f():
        v = (state["c"] % period) < on
        state["c"] += 1
        return v
    return f


def gap_random(seed, duty_ppm):
    state = dict(x=seed)

    def f():
        x = state["x"]
        x ^= (x << 13) & 0xFFFFFFFF
        x ^= x >> 17
        x ^= (x << 5) & 0xFFFFFFFF
        state["x"] = x
        return (x % 1000000) < duty_ppm
    return f


def gap_list(gaps):
    state = dict(c=0)

    def f():
        v = state["c"] not in gaps
        state["c"] += 1
        return v
    return f


def scenario(name, n):
    sch = Schedule(n, {"interp": 1, "rate": 2, "overflow": 3, "gaps": 4}[name])
    b = sch.b
    cfg = base_cfg(n)
    if name == "interp":
        # 37/256 of a sample above one steps through every mu code
        cfg.update(period=(1 << 28) + (37 << 20), phase=0x1234_5678)
        sch.reset(cfg)
        sch.words(words_from(sch.rng, 60, b["P"], "band"), gap_none())
        sch.flush()
        cfg.update(bin_lo=n // 2 - n // 8, bin_hi=n // 2 + 2, phase=0x8000_0000)
        sch.commit(cfg)
        sch.words(words_from(sch.rng, 30, b["P"], "full"), gap_none())
        sch.flush()
    elif name == "rate":
        # Exactly 8/7, full duty, loud data
        sch.reset(cfg)
        sch.words(words_from(sch.rng, 80, b["P"], "full"), gap_none())
        sch.flush()
        # Slightly slow symbols, full duty, new window with the commit
        cfg.update(period=PERIOD_NOMINAL + 0x4000, phase=0x4000_0000, bin_lo=5, bin_hi=3 * n // 4)
        sch.commit(cfg)
        sch.words(words_from(sch.rng, 60, b["P"], "band"), gap_none())
        # Slightly fast symbols within the rate limit at the operating duty
        cfg.update(period=PERIOD_NOMINAL - 0x40000, phase=0xC000_0000, bin_lo=n - 3, bin_hi=2)
        sch.commit(cfg)
        sch.words(words_from(sch.rng, 80, b["P"], "band"), gap_periodic(22, 23))
        # Commit without preset keeps the NCO running
        cfg.update(preset=0, period=0x1300_0000, bin_lo=3, bin_hi=3)
        sch.commit(cfg)
        sch.words(words_from(sch.rng, 30, b["P"], "full"), gap_periodic(22, 23))
        # Reset in mid-traffic after a short idle
        sch.idle(20)
        cfg.update(preset=1, period=PERIOD_NOMINAL + 1, phase=0x0FFF_FFFF, bin_lo=0, bin_hi=n - 1)
        sch.reset(cfg)
        sch.words(words_from(sch.rng, 40, b["P"], "full"), gap_none())
        sch.flush()
    elif name == "overflow":
        # Below the limit at full duty, then back to 8/7 with gaps
        cfg.update(period=(b["P"] << 28) // (b["S"] + 1) - 0x10000, phase=0x2000_0000)
        sch.reset(cfg)
        sch.words(words_from(sch.rng, 120, b["P"], "full"), gap_none())
        cfg.update(period=PERIOD_NOMINAL, phase=0)
        sch.commit(cfg)
        sch.words(words_from(sch.rng, 40, b["P"], "full"), gap_periodic(22, 23))
        # A period below the clamp limit
        cfg.update(period=0x0800_0000)
        sch.commit(cfg)
        sch.words(words_from(sch.rng, 40, b["P"], "full"), gap_none())
        sch.flush()
    elif name == "gaps":
        data = words_from(sch.rng, 60, b["P"], "band")
        patterns = [gap_none(), gap_periodic(22, 23), gap_periodic(1, 2), gap_random(12345, 957000),
                    gap_random(777, 300000), gap_periodic(5, 12), gap_list({0, 1, 7, 30, 31, 32, 58})]
        for pattern in patterns:
            sch.reset(cfg)
            sch.words(data, pattern)
            sch.flush()
    else:
        raise SystemExit("unknown scenario " + name)
    return sch


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def write(sch, out_dir, name):
    b = sch.b
    n = sch.n
    model = tm.TrModel(n)
    words, drops, tones, periods = model.run(sch.cycles)

    input_cycles = [t for t, c in enumerate(sch.cycles) if c["rst_n"] and c["valid"]]
    for w in words:
        if w["regular"] and w["cycle"] != input_cycles[w["newest"]] + tm.LAT_OUT:
            raise SystemExit("model latency differs from the specification")

    data_bits = 2 * b["P"] * 2 * WE
    spec_bits = 2 * n * 2 * WD
    with open(out_dir / "sched.hex", "w") as f:
        for c in sch.cycles:
            ctrl = (c["rst_n"] | c["valid"] << 1 | c["side"]["epoch"] << 2 | c["side"]["bank"] << 3
                    | c["epoch"] << 4 | int(c["spec_valid"]) << 5 | c["cfg_index"] << 8)
            word = ctrl | complex_word(c["data"], WE) << 16 | complex_word(c["spec"], WD) << (16 + data_bits)
            f.write(hexline(word, 16 + data_bits + spec_bits) + "\n")

    with open(out_dir / "cfg.hex", "w") as f:
        for cfg in sch.cfgs:
            word, bits = cfg_word(cfg)
            f.write(hexline(word, bits) + "\n")

    out_bits = 2 * b["S"] * 2 * 2 * W_INTERP
    with open(out_dir / "exp_words.hex", "w") as f:
        for w in words:
            values = []
            for p in range(2):
                for s in range(b["S"]):
                    for h in range(2):
                        values += [w["symbols"][s]["values"][p, h, 0], w["symbols"][s]["values"][p, h, 1]]
            side = w["side"]["epoch"] | w["side"]["bank"] << 1
            word = pack(values, W_INTERP) | w["sat"] << out_bits | side << (out_bits + 16) | w["cycle"] << (out_bits + 18)
            f.write(hexline(word, out_bits + 18 + 32) + "\n")

    with open(out_dir / "exp_events.txt", "w") as f:
        for t, count in drops:
            f.write("D %d %d\n" % (t, count))
        for t, tone in tones:
            f.write("T %d %d\n" % (t, tone))
        for t, period in periods:
            f.write("P %d %d\n" % (t, period))

    summary = dict(scenario=name, n=n, cycles=len(sch.cycles), words_in=len(input_cycles),
                   words_out=len(words), drops=sum(c for _, c in drops),
                   clipped=sum(w["sat"] for w in words))
    (out_dir / "summary.json").write_text(json.dumps(summary, indent=1))
    print(json.dumps(summary))
    with open(out_dir / "counts.txt", "w") as f:
        f.write("%d %d %d\n" % (len(sch.cycles), len(words), len(sch.cfgs)))


SCENARIOS = ["interp", "rate", "overflow", "gaps"]


def main():
    n, out_dir = int(sys.argv[1]), Path(sys.argv[2])
    out_dir.mkdir(parents=True, exist_ok=True)
    interp_error(out_dir)
    for k, name in enumerate(SCENARIOS):
        sub = out_dir / ("seed%d" % (k + 1))
        sub.mkdir(exist_ok=True)
        write(scenario(name, n), sub, name)


if __name__ == "__main__":
    main()
