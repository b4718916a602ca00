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
the correction is not that of Gaussian noise. It is built from calibration
points of the chain model: for each channel SNR, the uncorrected estimate
over a record and the demapper-input SNR against the transmitted points,
both in dB and averaged over the records of one build. The points of the
three builds are averaged per channel SNR, and the correction c = estimate
less demapper-input SNR is interpolated linearly between them and held at
its end values outside. Entry j holds c, in Q8.8 dB, at the middle of step j
(log2 ratio CORR_BASE + 64 j + 32 in Q.12).

The scale table holds, for the same steps, the factor 10^(-c / 10) that
takes the LLR scale from the decided error to the corrected estimate, in
Q1.15 and from the rounded entry of the bias table, so that the scale and
the reported estimate agree.

The calibration points were measured with make snr-calibration, which runs
the chain model at 14 channel SNRs per build.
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

# Calibration points: channel SNR, then for N = 64, 256 and 448 the
# uncorrected estimate and the demapper-input SNR, in dB
CALIBRATION = (
    (10.9, (12.309, 9.423), (12.303, 9.406), (12.275, 9.386)),
    (11.2, (12.485, 10.188), (12.472, 10.041), (12.440, 9.907)),
    (11.5, (12.633, 10.565), (12.652, 10.613), (12.617, 10.382)),
    (11.8, (12.820, 11.234), (12.834, 11.076), (12.782, 10.898)),
    (12.1, (13.010, 11.675), (13.010, 11.635), (12.942, 11.350)),
    (12.4, (13.187, 11.994), (13.199, 12.009), (13.144, 11.858)),
    (12.8, (13.464, 12.587), (13.474, 12.613), (13.387, 12.466)),
    (13.5, (13.931, 13.400), (13.944, 13.376), (13.833, 13.227)),
    (14.5, (14.692, 14.423), (14.721, 14.455), (14.565, 14.266)),
    (16.0, (15.862, 15.773), (15.942, 15.855), (15.702, 15.597)),
    (18.0, (17.605, 17.593), (17.707, 17.698), (17.287, 17.268)),
    (20.0, (19.278, 19.278), (19.437, 19.437), (18.789, 18.786)),
    (22.0, (20.850, 20.850), (21.068, 21.068), (20.175, 20.175)),
    (24.0, (22.297, 22.296), (22.542, 22.542), (21.348, 21.348)),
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
    """Estimate and correction of each channel SNR, averaged over the builds."""
    points = []
    for _, *builds in CALIBRATION:
        estimate = sum(b[0] for b in builds) / len(builds)
        truth = sum(b[1] for b in builds) / len(builds)
        points.append((estimate, estimate - truth))
    points.sort()
    if any(b[0] <= a[0] for a, b in zip(points, points[1:])):
        raise SystemExit("two calibration points share an estimate")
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
        f"  localparam int DM_INDEX_BITS = {INDEX_BITS};",
        f"  localparam int DM_LOG_W      = {LOG_W};",
        f"  localparam int DM_RECIP_W    = {RECIP_W};",
        f"  localparam int DM_CORR_BITS  = {CORR_BITS};",
        f"  localparam int DM_CORR_STEP  = {CORR_STEP};",
        f"  localparam int DM_CORR_BASE  = {CORR_BASE};",
        f"  localparam int DM_CORR_W     = {CORR_W};",
        f"  localparam int DM_SCALE_W    = {SCALE_W};",
        "",
        f"  localparam int DM_LOG[{len(logs)}] = '{{",
    ]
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
