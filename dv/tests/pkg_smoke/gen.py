#!/usr/bin/env python3
# =============================================================================
# gen.py : expected values of the build package helpers
# =============================================================================
"""Vectors for index maps, digit reversal, rounding and saturation.

The expected values are computed here by brute force or exact arithmetic,
not by the formulas of the package.
"""

import sys
from fractions import Fraction
from math import floor
from pathlib import Path

import numpy as np

SIZES = (64, 256, 448, 1792)
SEED = 11


def pfa_maps(n):
    # Port p = n2 * n7 + n1 carries the time index t with
    # t = n2len * n1 (mod n7) and t = n7 * n2 (mod n2len), found by search
    n7 = 7 if n % 7 == 0 else 1
    n2len = n // n7
    index = []
    for p in range(n):
        n1, n2 = p % n7, p // n7
        hits = [t for t in range(n)
                if t % n7 == (n2len * n1) % n7 and t % n2len == (n7 * n2) % n2len]
        assert len(hits) == 1
        index.append(hits[0])
    assert sorted(index) == list(range(n))
    port = [0] * n
    for p, t in enumerate(index):
        port[t] = p
    return n7, index, port


def digit_rev4(k, m):
    digits = np.base_repr(k, 4).rjust(m, "0") if m else ""
    return int(digits[::-1], 4) if m else 0


def hex64(x):
    return f"{x & (2**64 - 1):016x}"


def main(out):
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)

    with open(out / "maps.txt", "w") as f:
        for n in SIZES:
            n7, index, port = pfa_maps(n)
            for p in range(n):
                f.write(f"{n} {n7} {p} {index[p]} {port[p]}\n")

    with open(out / "digit_rev.txt", "w") as f:
        for m in range(0, 6):
            for k in range(4**m):
                f.write(f"{m} {k} {digit_rev4(k, m)}\n")

    with open(out / "round_sat.txt", "w") as f:
        edges = [0, 1, -1, 2, -2, 3, -3, 5, -5, 6, -6, 7, -7, 8, -8, 2**40, -(2**40)]
        values = edges + [int(v) for v in rng.integers(-(2**60), 2**60, 400)]
        values += [int(v) for v in rng.integers(-3000, 3000, 400)]
        for i, x in enumerate(values):
            k = i % 12
            w = 2 + (i % 30)
            rounded = floor(Fraction(x, 2**k) + Fraction(1, 2)) if k > 0 else x
            hi, lo = 2 ** (w - 1) - 1, -(2 ** (w - 1))
            sat = min(max(x, lo), hi)
            hit = int(x != sat)
            f.write(f"{hex64(x)} {k} {w} {hex64(rounded)} {hex64(sat)} {hit}\n")


if __name__ == "__main__":
    main(sys.argv[1])
