#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : sign-off table of routed blocks
# =============================================================================
"""Reads the layout reports of each block and prints one table row per block.

Exits 2 when a report, a section or a line cannot be read, and 1 when a block
misses a target (negative slack, a router DRC violation or an unrouted net).
"""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")

SLACK_LINE = re.compile(r"slack (\S+) +setup +(-?\d+\.\d+) hold +(-?\d+\.\d+)$")
NETS_LINE = re.compile(r"nets (\d+) unrouted (\d+)$")
DRC_LINES = (
    re.compile(r"violation type: .+$"),
    re.compile(r"\s*srcs: .*$"),
    re.compile(r"\s*(congestion information: .*)?$"),
    re.compile(r"\s*bbox = \(.*\) on Layer \S+$"),
)


class ReportError(Exception):
    pass


def read_json(path, keys):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    data = json.loads(path.read_text())
    missing = [k for k in keys if k not in data]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return data


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    slack = {}
    nets = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if m := SLACK_LINE.match(line):
            slack[m.group(1)] = (float(m.group(2)), float(m.group(3)))
        elif m := NETS_LINE.match(line):
            nets = (int(m.group(1)), int(m.group(2)))
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    for corner in CORNERS:
        if corner not in slack:
            raise ReportError(f"{path}: no slack of corner {corner}")
    if nets is None:
        raise ReportError(f"{path}: no net count")
    return slack, nets


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not any(p.match(line) for p in DRC_LINES):
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        count += line.startswith("violation type:")
    return count


def block_row(work):
    block = work.name
    reports = work / "reports" / PLATFORM / block / VARIANT
    logs = work / "logs" / PLATFORM / block / VARIANT
    finish = read_json(logs / "6_report.json", (
        "finish__design__instance__count__stdcell",
        "finish__design__instance__area__stdcell",
    ))
    route = read_json(logs / "5_2_route.json", ("detailedroute__route__drc_errors",))
    slack, (nets, unrouted) = read_signoff(reports / "6_signoff.rpt")
    drc = route["detailedroute__route__drc_errors"]
    drc_listed = count_drc(reports / "5_route_drc.rpt")
    if drc_listed != drc:
        raise ReportError(f"{block}: router gives {drc} violations, its report lists {drc_listed}")
    met = (drc == 0 and unrouted == 0
           and all(s >= 0.0 and h >= 0.0 for s, h in slack.values()))
    row = [block, f"{finish['finish__design__instance__count__stdcell']:,}",
           f"{finish['finish__design__instance__area__stdcell']:,.0f}"]
    for corner in CORNERS:
        row += [f"{slack[corner][0]:+.0f}", f"{slack[corner][1]:+.0f}"]
    row += [str(drc), f"{unrouted} of {nets:,}", "met" if met else "MISSED"]
    return row, met


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("work", nargs="+", type=Path, help="layout folder of a block (WORK_HOME)")
    args = parser.parse_args()

    header = ["Block", "Cells", "Area (um2)"]
    for corner in CORNERS:
        header += [f"Setup {corner} (ps)", f"Hold {corner} (ps)"]
    header += ["DRC", "Unrouted nets", "Targets"]
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))

    status = 0
    for work in args.work:
        try:
            row, met = block_row(work)
        except (ReportError, json.JSONDecodeError, OSError) as error:
            print(f"| {work.name} | " + " | ".join(["-"] * (len(header) - 2)) + " | NO REPORT |")
            print(f"pnr_report: {error}", file=sys.stderr)
            status = 2
            continue
        print("| " + " | ".join(row) + " |")
        if not met and status == 0:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
