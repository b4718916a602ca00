#!/usr/bin/env python3
# =============================================================================
# fft_vectors.py : FFT unit stimulus, exact references and error bounds
# =============================================================================
"""Write stimulus, references and error bounds for the FFT unit tests.

Usage: fft_vectors.py TEST OUTDIR

The reference of every block is numpy.fft of the same integer input, times
the gain of the scaling table. The error bound of a block is the rounding and
constant-quantization noise predicted from the word lengths (see the FFT unit
specification, section on accuracy) with a margin of 3 dB. The prediction
uses a floating-point model of the stage structure only to place the
rounding bias and the twiddle errors, never to give expected outputs.
"""

import math
import sys
from pathlib import Path

import numpy as np

MARGIN_DB = 3.0
RANDOM_BLOCKS = 8

# Cases of each test: name, N, WD, WT, INVERSE (the testbench instantiates the same list)
TESTS = {
    "fft_n64": [
        ("c0", 64, 9, 6, 0),
        ("c1", 64, 9, 12, 1),
        ("c2", 64, 14, 6, 1),
        ("c3", 64, 14, 12, 0),
        ("c4", 64, 11, 9, 0),
        ("c5", 64, 11, 9, 1),
    ],
    "fft_n256": [
        ("c0", 256, 14, 12, 0),
        ("c1", 256, 9, 6, 1),
        ("c2", 256, 11, 9, 0),
        ("c3", 256, 11, 9, 1),
    ],
    "fft_n448": [
        ("c0", 448, 11, 9, 0),
        ("c1", 448, 11, 9, 1),
        ("c2", 448, 9, 6, 0),
        ("c3", 448, 14, 12, 1),
    ],
    "fft_reset": [
        ("c0", 64, 11, 9, 0),
        ("c1", 64, 9, 12, 1),
    ],
    "fft_roundtrip": [
        ("r0", 64, 9, 6, 0),
        ("r1", 64, 14, 12, 0),
        ("r2", 256, 11, 9, 0),
    ],
}

SEEDS = {"fft_n64": 64, "fft_n256": 256, "fft_n448": 448, "fft_reset": 3, "fft_roundtrip": 2}


# -----------------------------------------------------------------------------
# Sizes, maps and constants as the specification states them
# -----------------------------------------------------------------------------
def sizes(n):
    n7 = 7 if n % 7 == 0 else 1
    n2 = n // n7
    m = round(math.log(n2, 4))
    assert 4 ** m == n2
    return n7, n2, m


def drops(n7, inverse):
    d0 = 0 if n7 == 1 else (1 if inverse else 2)
    return d0


def gain(n, inverse):
    n7, _, m = sizes(n)
    return 2.0 ** -(m + drops(n7, inverse))


def input_index(p, n):
    n7, n2, _ = sizes(n)
    return (n2 * (p % n7) + n7 * (p // n7)) % n


def quantize(value, wt):
    unit = 2 ** (wt - 1)
    return min(max(math.floor(value * unit + 0.5), -unit), unit - 1)


def digit_rev4(k, m):
    r = 0
    for _ in range(m):
        r = (r << 2) | (k & 3)
        k >>= 2
    return r


# -----------------------------------------------------------------------------
# Float model of the stage structure, for the error prediction only
# -----------------------------------------------------------------------------
def dft7_weight(r, wt, sign, quantized):
    """Weight of input n in DFT-7 output k, r = n k mod 7."""
    if r == 0:
        return 1.0
    if not quantized:
        return np.exp(sign * 2j * math.pi * r / 7)
    folded = min(r, 7 - r)
    unit = 2.0 ** (wt - 1)
    cos_q = quantize(math.cos(2 * math.pi * folded / 7), wt) / unit
    sin_q = quantize(math.sin(2 * math.pi * folded / 7), wt) / unit
    return cos_q + 1j * sign * (1 if r <= 3 else -1) * sin_q


def structure(x_ports, n, wt, inverse, quantized, bias):
    """Run the stage structure in floating point on a block in port order.

    quantized: use the WT-bit constants instead of exact ones.
    bias: return the output caused by the mean rounding error alone.
    """
    n7, n2, m = sizes(n)
    d0 = drops(n7, inverse)
    unit = 2.0 ** (wt - 1)
    sign = 1.0 if inverse else -1.0
    a = np.zeros(n, complex) if bias else np.array(x_ports, complex)
    shift1_bias = 0.25 + 0.25j

    if n7 == 7:
        out = np.zeros(n, complex)
        for g in range(n2):
            x = a[7 * g:7 * g + 7]
            for k in range(7):
                w = np.array([dft7_weight((i * k) % 7, wt, sign, quantized) for i in range(7)])
                out[7 * g + k] = np.dot(x, w) / 2 ** d0
                if bias and k == 0:
                    out[7 * g] += {1: 0.25 + 0.25j, 2: 0.125 + 0.125j}[d0]
        a = out

    result = np.zeros(n, complex)
    for k1 in range(n7):
        v = a[k1::n7].copy() if n7 > 1 else a.copy()
        for i in range(1, m + 1):
            span = 4 ** (m - i + 1)
            quarter = span // 4
            nxt = np.zeros(n2, complex)
            for b in range(n2 // span):
                for j in range(quarter):
                    u = [v[b * span + j + q * quarter] for q in range(4)]
                    for r in range(4):
                        y = sum(u[q] * np.exp(sign * 2j * math.pi * q * r / 4) for q in range(4))
                        e = r * j
                        grid = e * 256 // span
                        if grid in (0, 64):
                            w = np.exp(sign * 2j * math.pi * grid / 256)
                            add = shift1_bias
                        else:
                            if quantized:
                                w = (quantize(math.cos(2 * math.pi * grid / 256), wt)
                                     + 1j * sign * quantize(math.sin(2 * math.pi * grid / 256), wt)) / unit
                            else:
                                w = np.exp(sign * 2j * math.pi * grid / 256)
                            add = 0.0
                        nxt[b * span + j + r * quarter] = y * w / 2 + (add if bias else 0.0)
            v = nxt
        for k2 in range(n2):
            k = next(kk for kk in range(k1, n, n7) if kk % n2 == k2) if n7 > 1 else k2
            result[k] = v[digit_rev4(k2, m)]
    return result


def variance_energy(n, inverse):
    """Energy of the zero-mean part of every rounding error, output referred."""
    n7, n2, m = sizes(n)
    d0 = drops(n7, inverse)
    energy = 0.0
    if n7 == 7:
        dc_var = {1: 1.0 / 16, 2: 5.0 / 64}[d0]
        energy += n2 * 2 * (dc_var + 6 / 12.0)
    for i in range(1, m + 1):
        span = 4 ** (m - i + 1)
        quarter = span // 4
        for j in range(quarter):
            for r in range(4):
                grid = (r * j) * 256 // span
                energy += (n7 * n2 // span) * 2 * (1.0 / 16 if grid in (0, 64) else 1.0 / 12)
    return energy


def exact(x_natural, n, inverse):
    if inverse:
        return np.fft.ifft(x_natural) * n * gain(n, True)
    return np.fft.fft(x_natural) * gain(n, False)


def predicted_noise(x_ports, n, wt, inverse):
    ideal = structure(x_ports, n, wt, inverse, quantized=False, bias=False)
    constants = structure(x_ports, n, wt, inverse, quantized=True, bias=False) - ideal
    bias = structure(x_ports, n, wt, inverse, quantized=False, bias=True)
    return float(np.sum(np.abs(constants + bias) ** 2)) + variance_energy(n, inverse)


def db(x):
    return 10 * math.log10(x) if x > 0 else 999.0


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def blocks_for(n, wd, inverse, rng):
    """Blocks in natural order with their kind and expected clip count.

    Kinds: 0 random, 1 directed, 2 coherent overload, 3 random overload.
    An expected clip count of -1 means only that some clip must be counted.
    """
    fs = 2 ** (wd - 1)
    n7, _, _ = sizes(n)
    g = gain(n, inverse)
    t = np.arange(n)
    out = []
    n2 = n // n7
    for _ in range(RANDOM_BLOCKS):
        v = rng.normal(0, fs / 8, (2, n))
        out.append((0, np.clip(np.round(v[0]) + 1j * np.round(v[1]), -fs, fs - 1), 0))

    imp = np.zeros(n, complex)
    imp[0] = fs - 1
    out.append((1, imp, 0))
    imp = np.zeros(n, complex)
    imp[n - 1] = -fs * 1j
    out.append((1, imp, 0))

    # Tone on a bin, peak output 0.9 of full scale
    amp = 0.9 * fs / (n * g)
    k0 = 5
    out.append((1, np.round(amp * np.cos(2 * np.pi * k0 * t / n))
                + 1j * np.round(amp * np.sin(2 * np.pi * k0 * t / n)), 0))

    # Coherent overload keeps the sign of the exact result. A constant input
    # only passes the zero-frequency path: it clips every DFT-7 sum and then
    # every zero output of each radix-4 stage, N2/4 + N2/16 + ... + 1.
    dc_clips = (n2 if n7 == 7 else 0) + (n2 - 1) // 3
    out.append((2, np.full(n, fs - 1 + 0j), dc_clips))
    out.append((2, np.full(n, -fs * (1 + 1j)), 2 * dc_clips))
    out.append((2, (fs - 1) * np.where(t % 2 == 0, 1, -1) + 0j, -1))
    out.append((2, np.round((fs - 1) * np.cos(2 * np.pi * 3 * t / n))
                + 1j * np.round((fs - 1) * np.sin(2 * np.pi * 3 * t / n)), -1))

    # A tone that reaches 1.5 of full scale only at the output clips once
    amp = 1.5 * fs / (n * g)
    out.append((2, np.round(amp * np.cos(2 * np.pi * 7 * t / n))
                + 1j * np.round(amp * np.sin(2 * np.pi * 7 * t / n)), 1))

    # Random full scale overloads every stage, so only the count is checked
    for _ in range(2):
        signs = rng.choice([-fs, fs - 1], (2, n))
        out.append((3, signs[0] + 1j * signs[1], -1))
    return out


def write_case(outdir, name, n, wd, wt, inverse, rng):
    blocks = blocks_for(n, wd, inverse, rng)
    ports = [input_index(p, n) for p in range(n)]
    assert sorted(ports) == list(range(n))

    # The structure model must agree with numpy.fft before it is trusted
    probe = blocks[0][1]
    model = structure(probe[ports], n, wt, inverse, quantized=False, bias=False)
    assert np.max(np.abs(model - exact(probe, n, inverse))) < 1e-6, "structure model"

    sig_random = 0.0
    noise_random = 0.0
    with open(outdir / f"{name}_in.txt", "w") as fin, \
         open(outdir / f"{name}_ref.txt", "w") as fref, \
         open(outdir / f"{name}_cfg.txt", "w") as fcfg:
        rows = []
        for index, (kind, x, clips) in enumerate(blocks):
            ref = exact(x, n, inverse)
            for p in range(n):
                v = x[ports[p]]
                fin.write(f"{int(v.real)} {int(v.imag)}\n")
            for k in range(n):
                fref.write(f"{ref[k].real:.9f} {ref[k].imag:.9f}\n")
            sig = float(np.sum(np.abs(ref) ** 2))
            noise = predicted_noise(x[ports], n, wt, inverse) if kind < 2 else 0.0
            if kind == 0:
                sig_random += sig
                noise_random += noise
            side = int(rng.integers(0, 4))
            gap = 0 if index < 4 else int(rng.choice([0, 0, 1, 2, 5]))
            pred = db(sig / noise) if kind < 2 else 0.0
            rows.append(f"{kind} {side} {gap} {pred - MARGIN_DB:.3f} {pred:.3f} {clips}")
        pred_random = db(sig_random / noise_random)
        fcfg.write(f"{len(blocks)} {pred_random - MARGIN_DB:.3f} {pred_random:.3f}\n")
        fcfg.write("\n".join(rows) + "\n")


def write_roundtrip(outdir, name, n, wd, wt, rng):
    fs = 2 ** (wd - 1)
    ports = [input_index(p, n) for p in range(n)]
    rt_gain = n * gain(n, False) * gain(n, True)
    blocks = []
    for _ in range(RANDOM_BLOCKS):
        v = rng.normal(0, fs / 8, (2, n))
        blocks.append(np.clip(np.round(v[0]) + 1j * np.round(v[1]), -fs, fs - 1))
    imp = np.zeros(n, complex)
    imp[n // 3] = round(0.75 * fs)
    blocks.append(imp)

    sig_total = 0.0
    noise_total = 0.0
    with open(outdir / f"{name}_in.txt", "w") as fin, \
         open(outdir / f"{name}_ref.txt", "w") as fref, \
         open(outdir / f"{name}_cfg.txt", "w") as fcfg:
        rows = []
        for x in blocks:
            for p in range(n):
                v = x[ports[p]]
                fin.write(f"{int(v.real)} {int(v.imag)}\n")
            ref = x * rt_gain
            for k in range(n):
                fref.write(f"{ref[k].real:.9f} {ref[k].imag:.9f}\n")
            spectrum = exact(x, n, False)
            inv_gain_energy = n * gain(n, True) ** 2
            noise = (predicted_noise(x[ports], n, wt, False) * inv_gain_energy
                     + predicted_noise(spectrum[ports], n, wt, True))
            sig = float(np.sum(np.abs(ref) ** 2))
            sig_total += sig
            noise_total += noise
            pred = db(sig / noise)
            rows.append(f"0 {int(rng.integers(0, 4))} {int(rng.choice([0, 0, 3]))} "
                        f"{pred - MARGIN_DB:.3f} {pred:.3f} 0")
        pred_total = db(sig_total / noise_total)
        fcfg.write(f"{len(blocks)} {pred_total - MARGIN_DB:.3f} {pred_total:.3f}\n")
        fcfg.write("\n".join(rows) + "\n")


def main(test, outdir):
    outdir = Path(outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEEDS[test])
    for name, n, wd, wt, inverse in TESTS[test]:
        if test == "fft_roundtrip":
            write_roundtrip(outdir, name, n, wd, wt, rng)
        else:
            write_case(outdir, name, n, wd, wt, inverse, rng)


if __name__ == "__main__":
    main(sys.argv[1], sys.argv[2])
