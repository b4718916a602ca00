# =============================================================================
# stim.py : stimulus schedule and hex packing for symbol path tests
# =============================================================================
"""Shared helpers of the equalizer, CFO and demapper test generators.

A schedule is a list of cycles. Each cycle is a dict with the control bits
rst_n, valid, epoch, bank, pending (pending epoch) and unit fields, and the
input word of that cycle. The control word written to ctrl.hex is

    bit 0 rst_n, 1 valid, 2 side epoch, 3 side bank, 4 pending epoch,
    bits 5 to 7 unit flags, bits 8 to 15 table select.
"""

from pathlib import Path

import numpy as np


def pack(values, width):
    """Pack integers, index 0 in the low bits, two's complement per field."""
    mask = (1 << width) - 1
    word = 0
    for i, v in enumerate(values):
        word |= (int(v) & mask) << (i * width)
    return word


def hexline(word, bits):
    return format(word, "0{}x".format((bits + 3) // 4))


def ctrl_word(cyc):
    word = (cyc["rst_n"] & 1) | (cyc["valid"] & 1) << 1 | (cyc["epoch"] & 1) << 2
    word |= (cyc["bank"] & 1) << 3 | (cyc["pending"] & 1) << 4
    word |= (cyc.get("flags", 0) & 7) << 5 | (cyc.get("select", 0) & 0xFF) << 8
    return word


def surviving(cycles, latency):
    """Indices of valid cycles whose word leaves the unit.

    A word taken at cycle t leaves if the reset is high on cycles t to
    t + latency - 1. Cycles past the end of the schedule count as high.
    """
    keep = []
    n = len(cycles)
    for t, cyc in enumerate(cycles):
        if not (cyc["rst_n"] and cyc["valid"]):
            continue
        if all(cycles[u]["rst_n"] for u in range(t, min(n, t + latency))):
            keep.append(t)
    return keep


def round_shift(x, k):
    """Round half up and shift right by k, on exact integers held in float or int arrays."""
    return np.floor((np.asarray(x, dtype=np.float64) + 2.0 ** (k - 1)) / 2.0 ** k).astype(np.int64)


def saturate(x, width):
    lo = -(1 << (width - 1))
    hi = (1 << (width - 1)) - 1
    x = np.asarray(x, dtype=np.int64)
    return np.clip(x, lo, hi), int(np.count_nonzero((x < lo) | (x > hi)))


def write_files(out, cycles, words_bits, expect, expect_bits, tables, table_bits):
    """Write ctrl.hex, data.hex, expect.hex, table.hex and sizes.txt."""
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "ctrl.hex", "w") as f:
        for cyc in cycles:
            f.write(hexline(ctrl_word(cyc), 16) + "\n")
    with open(out / "data.hex", "w") as f:
        for cyc in cycles:
            f.write(hexline(cyc["word"], words_bits) + "\n")
    with open(out / "expect.hex", "w") as f:
        for word in expect:
            f.write(hexline(word, expect_bits) + "\n")
    with open(out / "table.hex", "w") as f:
        for word in tables:
            f.write(hexline(word, table_bits) + "\n")
    with open(out / "sizes.txt", "w") as f:
        f.write(f"{len(cycles)} {len(expect)} {len(tables)}\n")
