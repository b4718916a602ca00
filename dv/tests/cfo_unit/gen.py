#!/usr/bin/env python3
# =============================================================================
# gen.py : CFO stimulus and expected symbols
# =============================================================================
"""Write the CFO test files into the build folder.

Usage: gen.py BUILD_DIR

The NCO, sine table, phasor and requantization follow the CFO unit
specification. The table is computed here from its formula. The unit flags
are PRESET in bit 0 and a sequencer restart pulse in bit 1. The preset is
taken in reset and by the first valid word after a restart pulse, from the
active settings, and a new epoch only loads the active settings.
"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "symbol_common"))
import stim  # noqa: E402

N = 64
S = 7 * (N // 2) // 8
NPOL = 2
W_SYM = 10
FULL = 1 << (W_SYM - 1)
CONSTANT = FULL * 700 // 2048
LATENCY = 7
MASK = (1 << 32) - 1

# Quarter-wave sine rounded to 12 bits, then to the 8-bit phasor of unit 2^6
SHIFT = 6
TABLE = [(math.floor(2048 * math.sin(math.pi * i / 512) + 0.5) + 16) >> 5 for i in range(257)]


def phasor(phi):
    m = ((phi + (1 << 21)) >> 22) & 1023
    q, a = m >> 8, m & 255
    lo, hi = TABLE[a], TABLE[256 - a]
    return [(hi, lo), (-lo, hi), (-hi, -lo), (lo, -hi)][q]


def step_tolerance():
    """Bound on the error of a phase step between two outputs of the constant.

    Each output angle is off by at most the phase rounding to the 1024-point
    grid, the angle error of its table phasor and the output rounding of a
    part, and a step takes the difference of two angles.
    """
    lo = np.array(TABLE, dtype=float)
    hi = lo[::-1]
    angle = np.max(np.abs(np.arctan2(lo, hi) - np.pi / 2 * np.arange(257) / 256))
    radius = CONSTANT * np.min(np.hypot(lo, hi)) / (1 << SHIFT)
    rounding = math.asin(math.sqrt(0.5) / (radius - math.sqrt(0.5)))
    return 2 * (math.pi / 1024 + angle + rounding)


def derotate(x, phases):
    """x [pol][S] complex integers, phases [S] -> outputs and clip count."""
    c = np.array([phasor(p)[0] for p in phases], dtype=np.int64)
    s = np.array([phasor(p)[1] for p in phases], dtype=np.int64)
    xr = x.real.astype(np.int64)
    xi = x.imag.astype(np.int64)
    yr, clip_r = stim.saturate(stim.round_shift(xr * c + xi * s, SHIFT), W_SYM)
    yi, clip_i = stim.saturate(stim.round_shift(xi * c - xr * s, SHIFT), W_SYM)
    return yr, yi, clip_r + clip_i


def to_q32(turns):
    return int(round(turns * 2.0 ** 32)) & MASK


def build(seed):
    rng = np.random.default_rng(seed)
    freqs = [
        to_q32(2e9 / 60e9),       # 0 range edge, positive
        to_q32(-2e9 / 60e9),      # 1 range edge, negative
        to_q32(0.001234),         # 2 slow
        int(rng.integers(0, 1 << 32)),   # 3 any value, wraps often
        to_q32(0.125),            # 4 eighth turn, 45 degree steps
    ]
    cycles = []
    state = {"epoch": 0}

    def add(count, rst_n=1, duty=1.0, select=0, preset=0, pending=None, toggle=False, restart=False,
            kind="random"):
        for i in range(count):
            first = toggle and i == 0
            if first:
                state["epoch"] ^= 1
            valid = 1 if first else int(rng.random() < duty)
            pulse = int(restart and i == 0)
            if kind == "full":
                data = rng.choice([-FULL, FULL - 1], (NPOL, S)) + 1j * rng.choice([-FULL, FULL - 1], (NPOL, S))
            elif kind == "constant":
                data = np.full((NPOL, S), CONSTANT + 0j)
            else:
                bound = FULL * 1100 // 2048
                data = rng.integers(-bound, bound, (NPOL, S)) + 1j * rng.integers(-bound, bound, (NPOL, S))
            fields = []
            for p in range(NPOL):
                for k in range(S):
                    fields += [int(data[p, k].real), int(data[p, k].imag)]
            cycles.append({
                "rst_n": rst_n, "valid": valid, "epoch": state["epoch"],
                "bank": int(rng.integers(0, 2)),
                "pending": state["epoch"] if pending is None else pending,
                "flags": preset | pulse << 1, "select": select, "data": data,
                "word": stim.pack(fields, W_SYM),
            })

    # Reset with a preset at the positive range edge, constant input with gaps
    add(4, rst_n=0, duty=0.5, select=0, preset=1)
    add(20, duty=0.6, select=0, preset=1, kind="constant")
    # Random symbols, same epoch
    add(12, duty=0.8, select=0, preset=1)
    # New epoch without a preset keeps the frequency, and a restart then
    # returns the NCO to zero
    add(8, duty=0.7, select=2, preset=0, toggle=True)
    add(6, duty=0.7, select=2, preset=0, restart=True)
    # New epoch with a preset keeps the frequency too, until a restart takes
    # the negative range edge
    add(8, duty=0.6, select=1, preset=1, toggle=True)
    add(14, duty=0.5, select=1, preset=1, restart=True)
    # Any 32-bit frequency, the restart pulse with the word of the commit
    add(12, duty=1.0, select=3, preset=1, toggle=True, restart=True)
    # Reset in mid-traffic without a preset: frequency zero, identity
    add(3, rst_n=0, duty=1.0, select=3, preset=0, pending=state["epoch"])
    add(10, duty=0.9, select=3, preset=0)
    # Full-scale corners at 45 degree steps clip
    add(10, duty=0.8, select=4, preset=1, toggle=True, restart=True, kind="full")
    add(LATENCY + 4, duty=0.0)
    return cycles, freqs


def model(cycles, freqs):
    keep = set(stim.surviving(cycles, LATENCY))
    results = []
    theta, freq, epoch = 0, 0, 0
    active = (0, 0)
    pending_restart = False
    for t, cyc in enumerate(cycles):
        if not cyc["rst_n"]:
            theta = 0
            active = (cyc["flags"] & 1, cyc["select"])
            freq = freqs[active[1]] if active[0] else 0
            epoch = cyc["pending"]
            pending_restart = False
            continue
        restart = pending_restart
        pending_restart = pending_restart or bool(cyc["flags"] & 2)
        if not cyc["valid"]:
            continue
        if cyc["epoch"] != epoch:
            epoch = cyc["epoch"]
            active = (cyc["flags"] & 1, cyc["select"])
        if restart:
            freq = freqs[active[1]] if active[0] else 0
            pending_restart = bool(cyc["flags"] & 2)
        phases = [(theta + k * freq) & MASK for k in range(S)]
        yr, yi, clip = derotate(cyc["data"], phases)
        theta = (theta + S * freq) & MASK
        if t in keep:
            results.append((yr, yi, clip, t, phases))
    return results


def checks(cycles, freqs, results):
    """Properties that do not depend on the bit-exact arithmetic."""
    # Constant input: the output phase falls by 2 pi w per symbol across
    # words and gaps
    steps = []
    previous = None
    for yr, yi, _, t, _ in results:
        if cycles[t]["select"] != 0 or (cycles[t]["flags"] & 1) != 1 or not np.all(cycles[t]["data"] == CONSTANT):
            previous = None
            continue
        angle = np.unwrap(np.angle(yr[0] + 1j * yi[0]))
        if previous is not None:
            steps.append(np.angle(np.exp(1j * (angle[0] - previous))))
        steps.extend(np.diff(angle))
        previous = angle[-1]
    expected = -2 * np.pi * 2e9 / 60e9
    if len(steps) < 100 or np.max(np.abs(np.array(steps) - expected)) > step_tolerance():
        raise SystemExit("constant input does not rotate at the programmed frequency")
    # Zero frequency after the reset is the identity
    identity = [r for r in results if cycles[r[3]]["select"] == 3 and (cycles[r[3]]["flags"] & 1) == 0]
    for yr, yi, clip, t, _ in identity:
        if not (np.array_equal(yr, cycles[t]["data"].real) and np.array_equal(yi, cycles[t]["data"].imag)):
            raise SystemExit("zero frequency is not the identity")
    if not identity:
        raise SystemExit("no identity words")
    if sum(r[2] for r in results) == 0:
        raise SystemExit("full-scale case clipped nothing")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("out")
    args = parser.parse_args()

    cycles, freqs = build(args.seed)
    results = model(cycles, freqs)
    checks(cycles, freqs, results)

    out_bits = NPOL * S * 2 * W_SYM
    expect = []
    for yr, yi, clip, t, _ in results:
        fields = []
        for p in range(NPOL):
            for k in range(S):
                fields += [int(yr[p, k]), int(yi[p, k])]
        side = cycles[t]["bank"] << 1 | cycles[t]["epoch"]
        expect.append(clip << (out_bits + 2) | side << out_bits | stim.pack(fields, W_SYM))
    stim.write_files(args.out, cycles, out_bits, expect, out_bits + 18, freqs, 32)
    print(f"{len(cycles)} cycles, {len(expect)} output words, {sum(r[2] for r in results)} clipped parts")


if __name__ == "__main__":
    main()
