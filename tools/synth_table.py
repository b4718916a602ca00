#!/usr/bin/env python3
# =============================================================================
# synth_table.py : unit table of the full-size synthesis runs
# =============================================================================
"""Prints the synthesis table of every unit from its gatesyn log and outputs.txt.

Exits 2 when a unit, a file, a report section or a figure cannot be read, and
1 when a unit misses its clock by the estimate.
"""

import argparse
import re
import sys
from decimal import ROUND_HALF_UP, Decimal
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"

MODULE_LINE = re.compile(rf"Module (\S+): period {NUMBER}, ")

RESULT_NOTE = re.compile(
    rf"Note: \[FLOW-040\] (\d+) cells, (\d+) of them registers, area ({NUMBER}); "
    rf"the clock of ({NUMBER}) ps is (met with|missed by) ({NUMBER}) ps\b")
LATEST_NOTE = re.compile(
    r"Note: \[FLOW-046\] the latest path runs from (\S+) to (\S+?)(?: in module (\S+))?"
    r"(?: over borders \(\d+\) of modules .*?)?[,;] ")
ESTIMATE_PATH = re.compile(
    rf"Path from (.+?) to (.+?): starts at {NUMBER}, arrives at {NUMBER}, "
    rf"is needed at {NUMBER}, slack ({NUMBER})$")
NETLIST_WNS = re.compile(rf"wns ({NUMBER})$")
OUTPUT_COUNT = re.compile(r"Outputs: (\d+) checked, (\d+) not driven by a flip-flop alone \(")
OUTPUT_LINE = re.compile(r"(\S+)\t(from an input|constant|logic: \d+ registers, \d+ gates)$")
BIT_NAME = re.compile(r"(.+)\[(\d+)\]$")
BORDERS_NOTE = re.compile(r"Lane borders of (\S+): (\d+) input pins, (\d+) output pins$")


class TableError(Exception):
    pass


# -----------------------------------------------------------------------------
# Reading one run
# -----------------------------------------------------------------------------
def read_text(path):
    if not path.is_file():
        raise TableError(f"missing file {path}")
    return path.read_text(errors="replace")


def read_log(path, top):
    results = []
    named = False
    module = None
    latest = None
    paths = []
    wns = []
    outputs = []
    borders = []
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if line.startswith("Module "):
            match = MODULE_LINE.match(line)
            if not match:
                raise TableError(f"{path}:{number}: unparsed module line: {line}")
            module = match.group(1)
            named = named or module == top
        elif "[FLOW-040]" in line:
            match = RESULT_NOTE.match(line)
            if not match:
                raise TableError(f"{path}:{number}: unparsed result note: {line}")
            results.append(match)
        elif "[FLOW-046]" in line:
            match = LATEST_NOTE.match(line)
            if not match:
                raise TableError(f"{path}:{number}: unparsed latest path note: {line}")
            latest = (match.group(1), match.group(2), match.group(3) or top)
        elif line.startswith("Path from "):
            match = ESTIMATE_PATH.match(line)
            if not match:
                raise TableError(f"{path}:{number}: unparsed estimate path: {line}")
            if module is None:
                raise TableError(f"{path}:{number}: estimate path before any module line")
            paths.append((float(match.group(3)), match.group(1), match.group(2), module))
        elif line.startswith("wns "):
            match = NETLIST_WNS.match(line)
            if not match:
                raise TableError(f"{path}:{number}: unparsed netlist slack: {line}")
            wns.append(float(match.group(1)))
        elif line.startswith("Outputs: "):
            match = OUTPUT_COUNT.match(line)
            if not match:
                raise TableError(f"{path}:{number}: unparsed output check: {line}")
            outputs.append((int(match.group(1)), int(match.group(2))))
        elif line.startswith("Lane borders of "):
            match = BORDERS_NOTE.match(line)
            if not match:
                raise TableError(f"{path}:{number}: unparsed lane border line: {line}")
            borders.append(match.group(1))

    if not named:
        raise TableError(f"{path}: no timing summary of the module {top}, "
                         f"the run stopped early or built another top")
    if len(results) != 1:
        raise TableError(f"{path}: {len(results)} result notes (FLOW-040), expected one")
    if not paths:
        raise TableError(f"{path}: no estimate paths (report_estimate)")
    if len(wns) != 1:
        raise TableError(f"{path}: {len(wns)} netlist slack lines (report_wns -max), expected one")
    if len(outputs) != 1:
        raise TableError(f"{path}: {len(outputs)} output check lines, expected one")

    result = results[0]
    result_slack = float(result.group(6))
    if result.group(5) == "missed by":
        result_slack = -result_slack
    worst = min(paths)
    if result_slack < worst[0]:
        if latest is None:
            raise TableError(f"{path}: no latest path note (FLOW-046) beside a result slack "
                             f"below every estimate path")
        worst = (result_slack, *latest)
    return {
        "cells": int(result.group(1)),
        "area": float(result.group(3)),
        "period": float(result.group(4)),
        "estimate": worst,
        "netlist": wns[0],
        "outputs": outputs[0],
        "borders": borders,
        "top": top,
    }


def read_outputs(path, checked, failed):
    groups = {}
    listed = 0
    for number, line in enumerate(read_text(path).splitlines(), 1):
        match = OUTPUT_LINE.match(line)
        if not match:
            raise TableError(f"{path}:{number}: unparsed line: {line}")
        name, reason = match.groups()
        if reason == "constant":
            continue
        listed += 1
        kind = "from an input" if reason == "from an input" else "logic"
        bit = BIT_NAME.match(name)
        base = bit.group(1) if bit else name
        groups.setdefault((base, kind), []).append(name)
    if listed != failed:
        raise TableError(f"{path}: {listed} outputs listed, the log counts {failed} of {checked}")
    return groups


def read_run(folder, top):
    run = read_log(folder / "synth.log", top)
    if not (folder / f"{top}.v").is_file():
        raise TableError(f"missing netlist {folder / f'{top}.v'}")
    checked, failed = run["outputs"]
    run["groups"] = read_outputs(folder / "outputs.txt", checked, failed)
    source = read_text(folder / "source.txt").strip()
    if not source:
        raise TableError(f"{folder / 'source.txt'}: empty")
    run["source"] = f"{source}, clock {run['period']:g} ps"
    return run


def count_instances(netlist, module):
    pattern = re.compile(rf"\s*\\?{re.escape(module)}\s")
    count = 0
    with netlist.open(errors="replace") as handle:
        for line in handle:
            if pattern.match(line):
                count += 1
    if count == 0:
        raise TableError(f"{netlist}: no instance of {module}")
    return count


# -----------------------------------------------------------------------------
# Formatting
# -----------------------------------------------------------------------------
def whole(value):
    return int(Decimal(str(value)).quantize(Decimal(1), rounding=ROUND_HALF_UP))


def picoseconds(value):
    rounded = whole(value)
    if rounded:
        return f"{rounded:+,} ps"

    # Below half a picosecond a tenth keeps the sign, so a miss never reads 0 ps
    tenths = Decimal(str(value)).quantize(Decimal("0.1"), rounding=ROUND_HALF_UP)
    return f"{tenths:+} ps" if tenths or value < 0 else "0 ps"


def estimate_text(run):
    slack, start, end, module = run["estimate"]
    if slack < 0:
        where = "" if module == run["top"] else f", inside {module}"
        return f"{picoseconds(slack)} ({start} to {end}{where})"
    return picoseconds(slack)


def netlist_text(run):
    if run["netlist"] < 0:
        return picoseconds(run["netlist"])
    return "no negative slack"


def outputs_text(groups):
    if not groups:
        return "none"
    parts = []
    for (base, kind), names in groups.items():
        label = base if len(names) == 1 and names[0] == base else f"{base} ({len(names)} bits)"
        parts.append(label if kind == "logic" else f"{label} from an input")
    return ", ".join(parts)


def unit_row(build, unit, boxes):
    run = read_run(build / unit, unit)
    if sorted(run["borders"]) != sorted(boxes):
        raise TableError(f"{build / unit / 'synth.log'}: lane border reports for "
                         f"{run['borders'] or 'no lane'}, expected {boxes or 'none'}")
    cells = f"{run['cells']:,}"
    area = f"{whole(run['area']):,}"
    estimate = estimate_text(run)
    netlist = netlist_text(run)
    outputs = outputs_text(run["groups"])
    sources = {run["source"]}
    label = unit
    slacks = [run["estimate"][0]]
    for lane in boxes:
        lane_run = read_run(build / unit / lane, lane)
        count = count_instances(build / unit / f"{unit}.v", lane)
        label += f" (unit with {count} {lane} boxes, and the lane alone)"
        cells += f" + {count} x {lane_run['cells']:,}"
        area += f" + {count} x {whole(lane_run['area']):,}"
        estimate = f"{estimate} unit, {estimate_text(lane_run)} lane"
        netlist = f"{netlist} unit, {netlist_text(lane_run)} lane"
        if lane_run["groups"]:
            outputs += f" (lane outputs: {outputs_text(lane_run['groups'])})"
        sources.add(lane_run["source"])
        slacks.append(lane_run["estimate"][0])
    return [label, cells, area, estimate, netlist, outputs], min(slacks), sorted(sources)


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("build", type=Path, help="synthesis folder holding one folder per unit")
    parser.add_argument("units", nargs="+", help="units in table order")
    parser.add_argument("--box", action="append", default=[], metavar="UNIT=LANE,LANE",
                        help="lanes built alone and read as boxes in their unit")
    args = parser.parse_args()

    boxes = {}
    for entry in args.box:
        unit, _, lanes = entry.partition("=")
        boxes[unit] = [lane for lane in lanes.split(",") if lane]

    header = ["Unit", "Cells", "Area (um2)", "Slack, estimate", "Worst slack, netlist",
              "Outputs from logic"]
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))

    status = 0
    missed = []
    sources = []
    for unit in args.units:
        try:
            row, slack, unit_sources = unit_row(args.build, unit, boxes.get(unit, []))
        except (TableError, OSError) as error:
            print(f"| {unit} | " + " | ".join(["-"] * (len(header) - 2)) + " | NO REPORT |")
            print(f"synth_table: {error}", file=sys.stderr)
            status = 2
            continue
        print("| " + " | ".join(row) + " |")
        sources.append(f"{unit}: {'; '.join(unit_sources)}")
        if slack < 0:
            missed.append(unit)

    print()
    print("Runs:")
    for line in sources:
        print(f"- {line}")
    if missed:
        print(f"synth_table: clock missed by the estimate in {', '.join(missed)}", file=sys.stderr)
        status = status or 1
    return status


if __name__ == "__main__":
    sys.exit(main())
