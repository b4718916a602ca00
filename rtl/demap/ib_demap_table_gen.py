#!/usr/bin/env python3
# =============================================================================
# ib_demap_table_gen.py : writes the SNR logarithm, reciprocal, bias and scale tables
# =============================================================================
"""Write ib_demap_table_pkg.sv beside this script, or to the path given.

The logarithm and reciprocal tables are indexed by the eight bits that follow
the leading one of a window sum, and are evaluated at the middle of each
step. Entry i of the logarithm table is 2^12 log2(1 + (i + 0.5) / 256), and
entry i of the reciprocal table is 2^24 / (256 + i + 0.5), both rounded half
up.

The bias table corrects the decision-directed estimate as the chain delivers
it to the demapper. The phase search ahead of the demapper is itself
decision-directed and takes part of the noise out of the decided error, so
the correction is not that of Gaussian noise. The table is indexed by the
logarithm difference moved by the power level of the symbols against the
grid, taken from LEVEL_REF and by a quarter below it, because the bias
depends on that level. It is built from correction points in dB, each an
index value and the correction at it, which make snr-chains fits halfway
between the extreme mean corrections of a set of chains. The correction is
interpolated linearly between the points, held at the first point below
them and at the last point above, and never taken below zero. Entry j holds
it, in Q8.8 dB, at the middle of step j (index CORR_BASE + 64 j + 32 in
Q.12 log2 units).

The scale table holds, for the same steps, the factor 10^(-c / 10) that
takes the LLR scale from the decided error to the corrected estimate, in
Q1.15 and from the rounded entry of the bias table, so that the scale and
the reported estimate agree.
"""

import math
import sys
from pathlib import Path

INDEX_BITS = 8
LOG_W = 12
RECIP_W = 16

CORR_BITS = 8
CORR_STEP = 6                 # log2 of the step, in Q.12 log2 units
CORR_BASE = 10880             # 8.0 dB
CORR_W = 12
SCALE_W = 16
SCALE_ONE = 1 << 15
LEVEL_REF = -177              # -0.13 dB of power level, in Q.12 log2 units
LEVEL_LOW_SHIFT = 2

# Correction points: index value and correction, dB
BIAS_POINTS = (
    (12.25, 2.978), (12.50, 2.386), (12.75, 1.894), (13.00, 1.462),
    (13.25, 1.115), (13.50, 0.856), (13.75, 0.655), (14.00, 0.539),
    (14.25, 0.435), (14.50, 0.337), (14.75, 0.290), (15.00, 0.243),
    (15.25, 0.195), (15.50, 0.152), (15.75, 0.127), (16.00, 0.099),
    (16.25, 0.081), (16.50, 0.068), (16.75, 0.054), (17.00, 0.044),
    (17.25, 0.032), (17.50, 0.021), (17.75, 0.015), (18.00, 0.012),
    (18.25, 0.009), (18.50, 0.007), (18.75, 0.006), (19.00, 0.005),
    (19.25, 0.003), (19.50, 0.003), (19.75, 0.002), (20.00, 0.000),
)


def tables():
    size = 1 << INDEX_BITS
    logs = []
    recips = []
    for i in range(size):
        for exact, out in ((2.0 ** LOG_W * math.log2(1 + (i + 0.5) / size), logs),
                           (2.0 ** (2 * INDEX_BITS + 8) / (size + i + 0.5), recips)):
            if abs(exact - math.floor(exact) - 0.5) < 1e-9:
                raise SystemExit(f"entry {i} sits on a rounding tie")
            out.append(math.floor(exact + 0.5))
    if max(recips) >= 1 << RECIP_W or max(logs) >= 1 << LOG_W:
        raise SystemExit("table entry does not fit its width")
    return logs, recips


def correction_points():
    points = sorted(BIAS_POINTS)
    if any(b[0] <= a[0] for a, b in zip(points, points[1:])):
        raise SystemExit("two correction points share an estimate")
    return points


def correction_db(estimate, points):
    """Correction at an uncorrected estimate, linear between the points."""
    if estimate <= points[0][0]:
        return points[0][1]
    for (x0, c0), (x1, c1) in zip(points, points[1:]):
        if estimate <= x1:
            return c0 + (c1 - c0) * (estimate - x0) / (x1 - x0)
    return points[-1][1]


def bias_table():
    points = correction_points()
    db_per_unit = 10 * math.log10(2) / 4096
    entries = []
    for j in range(1 << CORR_BITS):
        middle = db_per_unit * (CORR_BASE + (j << CORR_STEP) + (1 << (CORR_STEP - 1)))
        exact = 256 * max(correction_db(middle, points), 0.0)
        if abs(exact - math.floor(exact) - 0.5) < 1e-6:
            raise SystemExit(f"bias entry {j} sits on a rounding tie")
        entries.append(math.floor(exact + 0.5))
    if min(entries) < 0 or max(entries) >= 1 << CORR_W:
        raise SystemExit("bias entry does not fit its width")
    if any(b > a for a, b in zip(entries, entries[1:])):
        raise SystemExit("the bias does not fall with the estimate")
    if entries[-1] != 0:
        raise SystemExit("the bias table does not reach zero at its top")
    return entries


def scale_table(corrs):
    entries = []
    for c in corrs:
        exact = SCALE_ONE * 10 ** (-c / 2560)
        if abs(exact - math.floor(exact) - 0.5) < 1e-6:
            raise SystemExit("scale entry sits on a rounding tie")
        entries.append(math.floor(exact + 0.5))
    if max(entries) > SCALE_ONE or min(entries) <= 0:
        raise SystemExit("scale entry outside (0, 1]")
    return entries


def rows(values, width, per_row):
    lines = []
    for start in range(0, len(values), per_row):
        row = ", ".join(f"{v:{width}d}" for v in values[start:start + per_row])
        last = start + per_row >= len(values)
        lines.append(f"    {row}{'' if last else ','}")
    return lines


def render(logs, recips, corrs, scales):
    rule = "// " + "=" * 77
    lines = [
        rule,
        "// ib_demap_table_pkg.sv : generated by ib_demap_table_gen.py, do not edit",
        rule,
        "",
        "package ib_demap_table_pkg;",
        "",
    ]
    constants = (("DM_INDEX_BITS", INDEX_BITS), ("DM_LOG_W", LOG_W), ("DM_RECIP_W", RECIP_W),
                 ("DM_CORR_BITS", CORR_BITS), ("DM_CORR_STEP", CORR_STEP), ("DM_CORR_BASE", CORR_BASE),
                 ("DM_CORR_W", CORR_W), ("DM_SCALE_W", SCALE_W), ("DM_LEVEL_REF", LEVEL_REF),
                 ("DM_LEVEL_LOW_SHIFT", LEVEL_LOW_SHIFT))
    lines += [f"  localparam int {name:<18s} = {value};" for name, value in constants]
    lines += ["", f"  localparam int DM_LOG[{len(logs)}] = '{{"]
    lines += rows(logs, 4, 8)
    lines += ["  };", "", f"  localparam int DM_RECIP[{len(recips)}] = '{{"]
    lines += rows(recips, 5, 8)
    lines += ["  };", "", f"  localparam int DM_CORR[{len(corrs)}] = '{{"]
    lines += rows(corrs, 4, 8)
    lines += ["  };", "", f"  localparam int DM_CORR_SCALE[{len(scales)}] = '{{"]
    lines += rows(scales, 5, 8)
    lines += ["  };", "", "endpackage", ""]
    return "\n".join(lines)


def main():
    out = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(__file__).with_name("ib_demap_table_pkg.sv")
    corrs = bias_table()
    out.write_text(render(*tables(), corrs, scale_table(corrs)))


if __name__ == "__main__":
    main()
