#!/usr/bin/env python3
# =============================================================================
# gen.py : equalizer stimulus and expected symbols
# =============================================================================
"""Write the equalizer test files into the build folder.

Usage: gen.py --taps T BUILD_DIR

The expected symbols come from a direct convolution of the half-symbol
sequences in double precision (exact on these integers), with the tap
alignment, rounding and saturation of the equalizer specification.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "symbol_common"))
import stim  # noqa: E402

N = 64
S = 7 * (N // 2) // 8
NPOL = 2
W_INTERP = 8
W_TAP = 16
W_TAP_OP = 10
W_SYM = 10
TAPS_MAX = 21
LATENCY = 7
ONE = 1 << (W_TAP - 2)
SYM_UNIT = 1 << (W_SYM - 4)
IN_UNIT = 1 << (W_INTERP - 4)
SHIFT = (W_TAP_OP - 2) - (W_SYM - W_INTERP)


# -----------------------------------------------------------------------------
# Tap sets, [filter][tap] complex integers
# -----------------------------------------------------------------------------
def spike(taps, filters=(0, 3)):
    w = np.zeros((4, taps), dtype=np.complex128)
    for f in filters:
        w[f, (taps - 1) // 2] = ONE
    return w


def rotation_inverse(taps, theta, phi):
    """Centre taps of the inverse of a unitary Jones matrix."""
    jones = np.array([[np.cos(theta), -np.sin(theta) * np.exp(-1j * phi)],
                      [np.sin(theta) * np.exp(1j * phi), np.cos(theta)]])
    inverse = jones.conj().T
    w = np.zeros((4, taps), dtype=np.complex128)
    c = (taps - 1) // 2
    for o in range(2):
        for i in range(2):
            v = inverse[o, i] * ONE
            w[2 * o + i, c] = np.round(v.real) + 1j * np.round(v.imag)
    return w, jones


def random_taps(rng, taps, scale):
    lo, hi = -scale, scale - 1
    return rng.integers(lo, hi + 1, (4, taps)) + 1j * rng.integers(lo, hi + 1, (4, taps))


def taps_word(w):
    fields = []
    for f in range(4):
        for t in range(TAPS_MAX):
            v = w[f, t] if t < w.shape[1] else 0
            fields += [int(np.real(v)), int(np.imag(v))]
    return stim.pack(fields, W_TAP)


# -----------------------------------------------------------------------------
# Input words, [pol][2S] complex integers
# -----------------------------------------------------------------------------
def random_word(rng, full=False):
    lo, hi = -(1 << (W_INTERP - 1)), (1 << (W_INTERP - 1)) - 1
    if full:
        return rng.choice([lo, hi], (NPOL, 2 * S)) + 1j * rng.choice([lo, hi], (NPOL, 2 * S))
    return rng.integers(lo, hi + 1, (NPOL, 2 * S)) + 1j * rng.integers(lo, hi + 1, (NPOL, 2 * S))


def qam_word(rng, jones):
    """Rotated 16-QAM, each symbol on both of its samples."""
    levels = np.array([-3, -1, 1, 3])
    sym = rng.choice(levels, (NPOL, S)) + 1j * rng.choice(levels, (NPOL, S))
    rot = jones @ sym
    word = np.zeros((NPOL, 2 * S), dtype=np.complex128)
    word[:, 0::2] = rot
    word[:, 1::2] = rot
    word *= IN_UNIT
    return np.round(word.real) + 1j * np.round(word.imag), sym


def word_value(word):
    fields = []
    for p in range(NPOL):
        for i in range(2 * S):
            fields += [int(word[p, i].real), int(word[p, i].imag)]
    return stim.pack(fields, W_INTERP)


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
def operand(w):
    """Stored taps to the filter operand, range kept."""
    drop = W_TAP - W_TAP_OP
    if drop == 0:
        return w
    re, _ = stim.saturate(stim.round_shift(w.real, drop), W_TAP_OP)
    im, _ = stim.saturate(stim.round_shift(w.imag, drop), W_TAP_OP)
    return re + 1j * im


def active_taps(cycles, tables, taps):
    """Taps used by each valid cycle, by the load rules of the specification."""
    used = {}
    epoch = 0
    current = spike(taps)
    for t, cyc in enumerate(cycles):
        if not cyc["rst_n"]:
            epoch = cyc["pending"]
            current = tables[cyc["select"]] if cyc["flags"] & 1 else spike(taps)
            continue
        if cyc["valid"]:
            if cyc["epoch"] != epoch:
                epoch = cyc["epoch"]
                if cyc["flags"] & 1:
                    current = tables[cyc["select"]]
            used[t] = current
    return used


def equalize(cycles, tables, taps):
    """Expected output words in order, with clip counts."""
    c = (taps - 1) // 2
    d = (taps - 1) // 4
    pad = 2 * d + c
    keep = set(stim.surviving(cycles, LATENCY))
    used = active_taps(cycles, tables, taps)
    results = []
    segment = []

    def flush():
        if not segment:
            return
        u = np.concatenate([cycles[t]["data"] for t in segment], axis=1)
        u = np.concatenate([np.zeros((NPOL, pad)), u], axis=1)
        for k, t in enumerate(segment):
            w = operand(used[t])
            out = np.zeros((NPOL, S), dtype=np.complex128)
            for o in range(NPOL):
                acc = np.convolve(u[0], w[2 * o]) + np.convolve(u[1], w[2 * o + 1])
                n = S * k + np.arange(S) - d
                out[o] = acc[2 * n + c + pad]
            re, sat_re = stim.saturate(stim.round_shift(out.real, SHIFT), W_SYM)
            im, sat_im = stim.saturate(stim.round_shift(out.imag, SHIFT), W_SYM)
            if t in keep:
                results.append((re, im, sat_re + sat_im, t))
        segment.clear()

    for t, cyc in enumerate(cycles):
        if not cyc["rst_n"]:
            flush()
        elif cyc["valid"]:
            segment.append(t)
    flush()
    return results


# -----------------------------------------------------------------------------
# Schedule
# -----------------------------------------------------------------------------
def build(taps, seed):
    rng = np.random.default_rng(seed)
    w_rot, jones = rotation_inverse(taps, 0.6, 0.9)
    top = (1 << (W_TAP - 1)) - 1
    big = np.full((4, taps), top + 1j * top)
    tables = [
        spike(taps),                        # 0 identity
        spike(taps, (1, 2)),                # 1 polarization swap
        random_taps(rng, taps, 1 << (W_TAP - 1)),    # 2 random, full range
        w_rot,                              # 3 inverse of a static rotation
        big,                                # 4 saturating gain
        random_taps(rng, taps, 1 << (W_TAP - 5)),    # 5 random, moderate
    ]
    cycles = []
    state = {"epoch": 0}

    def add(count, rst_n=1, duty=1.0, select=0, load=0, pending=None, toggle=False, kind="random"):
        for i in range(count):
            if toggle and i == 0:
                state["epoch"] ^= 1
            valid = int(rng.random() < duty) if not (toggle and i == 0) else 1
            if kind == "qam":
                data, _ = qam_word(rng, jones)
            else:
                data = random_word(rng, full=(kind == "full"))
            cycles.append({
                "rst_n": rst_n, "valid": valid, "epoch": state["epoch"],
                "bank": int(rng.integers(0, 2)),
                "pending": state["epoch"] if pending is None else pending,
                "flags": load, "select": select, "data": data, "word": word_value(data),
            })

    # Reset with the spike, then identity on random data with gaps
    add(4, rst_n=0, duty=0.5, select=2, load=0)
    add(24, duty=0.7)
    # Swap taps loaded with a new epoch
    add(16, duty=0.8, select=1, load=1, toggle=True)
    # Random full-range taps, gaps
    add(20, duty=0.6, select=2, load=1, toggle=True)
    # New epoch without a tap load keeps the taps
    add(10, duty=0.9, select=5, load=0, toggle=True)
    # Reset in mid-traffic with the rotation inverse in the window
    add(3, rst_n=0, duty=1.0, select=3, load=1, pending=state["epoch"])
    add(24, duty=1.0, select=3, load=1, kind="qam")
    # Saturation at full scale
    add(12, duty=0.8, select=4, load=1, toggle=True, kind="full")
    # Moderate random taps, then drain
    add(16, duty=0.5, select=5, load=1, toggle=True)
    add(LATENCY + 4, duty=0.0)
    return cycles, tables, jones


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--taps", type=int, required=True)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("out")
    args = parser.parse_args()

    cycles, tables, jones = build(args.taps, args.seed + args.taps)
    results = equalize(cycles, tables, args.taps)

    # The rotation must come out on the grid, to within the tap rounding
    d = (args.taps - 1) // 4
    qam_cycles = [r for r in results if cycles[r[3]]["flags"] & 1 and cycles[r[3]]["select"] == 3]
    errors = []
    for re, im, _, _ in qam_cycles[1:]:
        y = (re + 1j * im) / SYM_UNIT
        errors.append(np.max(np.abs(y - (np.round((y + 1 + 1j) / 2) * 2 - 1 - 1j))))
    if not qam_cycles or max(errors) > 0.05:
        raise SystemExit("rotation case does not return to the grid")
    if sum(r[2] for r in results) == 0:
        raise SystemExit("saturation case clipped nothing")

    data_bits = NPOL * S * 2 * 2 * W_INTERP
    out_bits = NPOL * S * 2 * W_SYM
    expect = []
    for re, im, sat, t in results:
        fields = []
        for p in range(NPOL):
            for s in range(S):
                fields += [int(re[p, s]), int(im[p, s])]
        side = cycles[t]["bank"] << 1 | cycles[t]["epoch"]
        expect.append(sat << (out_bits + 2) | side << out_bits | stim.pack(fields, W_SYM))
    tables_words = [taps_word(w) for w in tables]
    stim.write_files(args.out, cycles, data_bits, expect, out_bits + 18, tables_words, 4 * TAPS_MAX * 2 * W_TAP)
    print(f"{len(cycles)} cycles, {len(expect)} output words, delay {d} symbols, "
          f"{sum(r[2] for r in results)} clipped parts")


if __name__ == "__main__":
    main()
