#!/usr/bin/env python3
# =============================================================================
# gen.py : phase-search term stimulus and clock-exact pending step
# =============================================================================
"""Write the stimulus and the expected pending step of the phase-search term.

Usage: gen.py [--n N] [--seeds 1,2,3] BUILD_DIR

The expected values follow the CFO unit specification, section 4.4 and the
stage list of section 7. A report reaches the pending step in the fifth clock
after it is presented by the stage list, while the loop delay of section 4.4
counts four clocks for the term, so two traces are written, one for each
reading. The testbench passes when the unit matches one of them on every
clock. The last phase of every report is kept, dropped or not, because the
first difference after a load must lie wholly at the new frequency.
"""

import argparse
import math
from pathlib import Path

import numpy as np

NPOL = 2
W_PH = 11
BPS_WINDOW = 32
LIMIT = 1 << 29
REPORT_DELAY = 33          # derotation and phase search at full duty
LATENCIES = (4, 5)         # report to pending step, the two readings
QUIET = 45                 # clocks that drain every report in flight

MODES = {
    "random": (-1024, 1023),
    "pos": (600, 1023),
    "neg": (-1024, -600),
    "small": (1, 3),
}


class Schedule:
    """Clock-by-clock inputs of the term, reports added afterwards."""

    def __init__(self, rng):
        self.rng = rng
        self.cycles = []
        self.enable = 0
        self.shift = 6

    def add(self, rst_n=1, valid=0, load=0, apply=0, mode="random"):
        self.cycles.append(dict(rst_n=rst_n, valid=valid, load=load, apply=apply,
                                enable=self.enable, shift=self.shift, mode=mode))

    def reset(self, count):
        for _ in range(count):
            self.add(rst_n=0)

    def idle(self, count):
        for _ in range(count):
            self.add()

    def words(self, count, duty=1.0, mode="random", apply_every=0):
        done = 0
        while done < count:
            if self.rng.random() < duty:
                apply = int(apply_every > 0 and done % apply_every == apply_every - 1)
                self.add(valid=1, apply=apply, mode=mode)
                done += 1
            else:
                self.add()

    def load(self, enable=None):
        if enable is not None:
            self.enable = enable
        self.add(valid=1, load=1)

    def settings(self, enable=None, shift=None):
        if enable is not None:
            self.enable = enable
        if shift is not None:
            self.shift = shift


def scenario(rng):
    sch = Schedule(rng)

    # Hold after reset, reports dropped
    sch.reset(4)
    sch.words(50)

    # Gain-1 load starts tracking, every word takes
    sch.load(enable=1)
    sch.words(150, apply_every=7)
    sch.idle(QUIET)

    # Steps that wait through gaps, saturation at both ends
    sch.settings(shift=1)
    sch.words(25, mode="pos")
    sch.idle(70)
    sch.words(3)
    sch.idle(50)
    sch.words(25, mode="neg")
    sch.idle(70)
    sch.words(20, mode="pos")
    sch.words(8, mode="neg")
    sch.idle(70)
    sch.words(30, duty=0.2, mode="neg", apply_every=3)
    sch.idle(QUIET)

    # Commit of CFO_FREQ at full duty and sparse
    sch.settings(shift=6)
    sch.words(60, apply_every=5)
    sch.load()
    sch.words(60)
    sch.words(40, duty=0.3)
    sch.load()
    sch.words(60, duty=0.3)
    sch.load()
    sch.words(1)
    sch.load()
    sch.words(60, duty=0.6, apply_every=4)
    sch.idle(QUIET)

    # FREEZE, then FINE = 0
    sch.settings(enable=0)
    sch.words(60)
    sch.idle(QUIET)
    sch.settings(enable=1)
    sch.words(60)
    sch.idle(QUIET)
    sch.settings(enable=0, shift=0)
    sch.words(50, duty=0.7)
    sch.idle(QUIET)
    sch.settings(enable=1, shift=9)
    sch.words(60, apply_every=6)

    # Sequencer restart, then a new gain-1 load
    sch.load(enable=0)
    sch.words(50)
    sch.load(enable=1)
    sch.words(80, duty=0.8)

    # Reset in mid-traffic with a step waiting
    sch.words(10, mode="pos")
    sch.reset(3)
    sch.settings(enable=0)
    sch.idle(5)
    sch.words(40)
    sch.load(enable=1)
    sch.words(60)
    sch.idle(QUIET)

    # Finest shift with small advances
    sch.settings(shift=15)
    sch.words(60, mode="small", apply_every=3)
    sch.idle(QUIET)
    return sch.cycles


def wrap(value):
    return ((value + 1024) % 2048) - 1024


def build(cycles, rng, s, nseg):
    scale = math.floor(2**21 / s + 0.5)
    n = len(cycles)

    # Word indices since reset, loads and report clocks
    loads = []
    reports = {}
    index = 0
    last_reset = -1
    for c, cyc in enumerate(cycles):
        if not cyc["rst_n"]:
            index = 0
            last_reset = c
            continue
        if cyc["valid"]:
            if cyc["load"]:
                loads.append((c, index, last_reset))
            r = c + REPORT_DELAY
            if r < n and all(cycles[x]["rst_n"] for x in range(c, r + 1)):
                reports[r] = dict(word=index, mode=cyc["mode"], since=last_reset)
            index += 1

    def dropped(rep, edge):
        return any(lc <= edge and lw >= rep["word"] - 1 and reset == rep["since"]
                   for lc, lw, reset in loads)

    # Acceptance must not hang on the clock at which enable or shift is read
    for r, rep in reports.items():
        rep["accepted"] = {}
        for lat in LATENCIES:
            edge = r + lat - 1
            if dropped(rep, edge) or any(not cycles[x]["rst_n"] for x in range(r, min(edge + 1, n))):
                rep["accepted"][lat] = False
                continue
            window = [cycles[x] for x in range(max(r - 1, 0), min(edge + 1, n))]
            enables = {w["enable"] for w in window}
            shifts = {w["shift"] for w in window}
            if len(enables) != 1 or (enables == {1} and len(shifts) != 1):
                raise SystemExit(f"report at clock {r}: enable or shift changes near it")
            rep["accepted"][lat] = bool(cycles[r]["enable"])

    # Phases, the last one of every report kept
    last = [int(rng.integers(0, 2048)) for _ in range(NPOL)]
    for r in sorted(reports):
        rep = reports[r]
        low, high = MODES[rep["mode"]]
        while True:
            deltas = rng.integers(low, high + 1, (NPOL, nseg))
            advance = int(deltas.sum())
            step = (advance * scale) >> (cycles[r]["shift"] + 1)
            if step != 0 or not any(rep["accepted"].values()):
                break
        phases = np.zeros((NPOL, nseg), dtype=np.int64)
        for p in range(NPOL):
            phase = last[p]
            for k in range(nseg):
                phase = (phase + int(deltas[p, k])) % 2048
                phases[p, k] = phase
            last[p] = phase
        rep["phases"] = phases
        rep["step"] = step

    # Check the differences as the unit forms them
    previous = None
    for r in sorted(reports):
        phases = reports[r]["phases"]
        if previous is not None:
            total = 0
            for p in range(NPOL):
                before = previous[p, -1]
                for k in range(nseg):
                    total += wrap(int(phases[p, k]) - int(before))
                    before = phases[p, k]
            assert (total * scale) >> (cycles[r]["shift"] + 1) == reports[r]["step"]
        previous = phases
    return reports


def model(cycles, reports, lat):
    """Pending flag and step seen in every clock, the take driven from them."""
    pending = 0
    total = 0
    trace = []
    stats = dict(takes=0, saturated=0, waits=0)
    for c, cyc in enumerate(cycles):
        trace.append((pending, total))
        taken = cyc["valid"] and not cyc["load"] and not cyc["apply"] and cyc["enable"] and pending
        if not cyc["rst_n"]:
            pending, total = 0, 0
            continue
        landing = reports.get(c - lat + 1)
        if cyc["load"] or not cyc["enable"]:
            pending, total = 0, 0
            continue
        if taken:
            stats["takes"] += 1
            pending, total = 0, 0
        if landing is not None and landing["accepted"][lat]:
            if pending:
                stats["waits"] += 1
            total = max(-LIMIT, min(LIMIT, total + landing["step"]))
            stats["saturated"] += abs(total) == LIMIT
            pending = 1
            if total == 0:
                raise SystemExit(f"clock {c}: pending step cancels to zero")
    return trace, stats


def write(out, seed, cycles, reports, traces, nseg):
    w_phases = NPOL * nseg * W_PH
    digits = (w_phases + 10 + 3) // 4
    with open(out / f"stim_{seed}.hex", "w") as f:
        for c, cyc in enumerate(cycles):
            rep = reports.get(c)
            value = 0
            if rep is not None:
                for p in range(NPOL):
                    for k in range(nseg):
                        value |= int(rep["phases"][p, k]) << (W_PH * (nseg * p + k))
            fields = [cyc["rst_n"], cyc["valid"], cyc["load"], cyc["apply"], cyc["enable"]]
            head = 0
            for bit in fields:
                head = (head << 1) | bit
            head = (head << 4) | cyc["shift"]
            head = (head << 1) | int(rep is not None)
            value |= head << w_phases
            f.write(f"{value:0{digits}x}\n")
    with open(out / f"expect_{seed}.hex", "w") as f:
        for c in range(len(cycles)):
            words = []
            for trace in traces:
                pending, total = trace[c]
                words += [pending, total & 0xFFFFFFFF]
            f.write("".join(f"{w:08x}" for w in words) + "\n")
    with open(out / f"sizes_{seed}.txt", "w") as f:
        f.write(f"{len(cycles)}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--n", type=int, default=64)
    parser.add_argument("--seeds", default="1,2,3")
    parser.add_argument("out")
    args = parser.parse_args()

    s = 7 * (args.n // 2) // 8
    nseg = (s + BPS_WINDOW - 1) // BPS_WINDOW
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for seed in (int(x) for x in args.seeds.split(",")):
        for attempt in range(20):
            rng = np.random.default_rng([seed, attempt])
            cycles = scenario(rng)
            reports = build(cycles, rng, s, nseg)
            try:
                runs = [model(cycles, reports, lat) for lat in LATENCIES]
            except SystemExit as reason:
                print(f"seed {seed}: {reason}, drawn again")
                continue
            break
        else:
            raise SystemExit(f"seed {seed}: no usable draw")
        write(out, seed, cycles, reports, [trace for trace, _ in runs], nseg)
        for lat, (_, stats) in zip(LATENCIES, runs):
            print(f"seed {seed}, latency {lat}: {len(cycles)} clocks, {stats['takes']} takes, "
                  f"{stats['waits']} steps added to a waiting step, {stats['saturated']} saturated")


if __name__ == "__main__":
    main()
