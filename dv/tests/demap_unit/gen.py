#!/usr/bin/env python3
# =============================================================================
# gen.py : demapper stimulus and expected LLRs
# =============================================================================
"""Write the demapper test files into the build folder.

Usage: gen.py BUILD_DIR

The plain and differential LLRs follow the demapper specification. The hard
decisions are also checked against the Gray and differential mappings of the
interface specification, independently of the LLR arithmetic.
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
W_SYM = 10
W_LLR = 6
LATENCY = 5
UNIT = 1 << (W_SYM - 4)
FULL = 1 << (W_SYM - 1)

# Flag of DM_CTRL.SCALE_OVR: this test programs the scale by register
SCALE_OVR = 4

# Gray bits of the levels -3, -1, 1, 3 (first bit the sign)
GRAY = {-3: (0, 0), -1: (0, 1), 1: (1, 1), 3: (1, 0)}
# Quadrant step of the differential bits (u0, u2)
STEP = {(0, 0): 0, (0, 1): 1, (1, 1): 2, (1, 0): 3}
# Signs of twice the quadrant metric on l0 and l2
QUAD_SIGN = [(-1, -1), (1, -1), (1, 1), (-1, 1)]


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
# Q4.12 scale to the Q4.3 multiplier operand
SCALE_FRAC = 12
OPERAND_FRAC = 3
OPERAND_MAX = (1 << (4 + OPERAND_FRAC)) - 1
LLR_SHIFT = OPERAND_FRAC + UNIT.bit_length() - 1


def operand(scale):
    drop = SCALE_FRAC - OPERAND_FRAC
    return min((int(scale) + (1 << (drop - 1))) >> drop, OPERAND_MAX)


def distinct(x, gq):
    """True when the LLRs of x at operand gq differ from those at each operand next to it."""
    own = llrs_at(x, gq)[0]
    return all(not np.array_equal(llrs_at(x, other)[0], own)
               for other in (gq - 1, gq + 1) if 0 <= other <= OPERAND_MAX)


def metrics(v):
    v = np.asarray(v, dtype=np.int64)
    sign = np.where(v > 2 * UNIT, -8 * (v - UNIT), np.where(v < -2 * UNIT, -8 * (v + UNIT), -4 * v))
    inner = 4 * (np.abs(v) - 2 * UNIT)
    return sign, inner


def plain_llrs(x, scale):
    """x [S] complex -> l [S][4] and clip count."""
    return llrs_at(x, operand(scale))


def llrs_at(x, gq):
    out = np.zeros((len(x), 4), dtype=np.int64)
    clips = 0
    for d, comp in enumerate((x.real, x.imag)):
        sign, inner = metrics(comp)
        for b, m in enumerate((sign, inner)):
            l, c = stim.saturate(stim.round_shift(m * gq, LLR_SHIFT), W_LLR)
            out[:, 2 * d + b] = l
            clips += c
    return out, clips


def diff_llrs(plain, prev, x):
    """Differential LLRs of one polarization and word; prev is (l0, l2)."""
    out = plain.copy()
    clips = 0
    a = prev
    for s in range(len(x)):
        b = (plain[s, 0], plain[s, 2])
        m_prev = [si * a[0] + sq * a[1] for si, sq in QUAD_SIGN]
        m_cur = [si * b[0] + sq * b[1] for si, sq in QUAD_SIGN]
        e = [max(m_prev[p] + m_cur[(p + d) % 4] for p in range(4)) for d in range(4)]
        for pos, diff in ((0, max(e[0], e[1]) - max(e[2], e[3])), (2, max(e[0], e[3]) - max(e[1], e[2]))):
            v, c = stim.saturate(stim.round_shift(diff, 1), W_LLR)
            out[s, pos] = int(v)
            clips += c
        rotated = (x[s].real < 0) != (x[s].imag < 0)
        out[s, 1] = plain[s, 3] if rotated else plain[s, 1]
        out[s, 3] = plain[s, 1] if rotated else plain[s, 3]
        a = b
    return out, clips


def model(cycles, scales):
    keep = set(stim.surviving(cycles, LATENCY))
    results = []
    history = [(0, 0)] * NPOL
    cfg = 0
    scale_sel = 0
    epoch = 0
    for t, cyc in enumerate(cycles):
        if not cyc["rst_n"]:
            history = [(0, 0)] * NPOL
            cfg, scale_sel, epoch = cyc["flags"], cyc["select"], cyc["pending"]
            continue
        if not cyc["valid"]:
            continue
        if cyc["epoch"] != epoch:
            epoch = cyc["epoch"]
            cfg, scale_sel = cyc["flags"], cyc["select"]
        diff, swap = cfg & 1, (cfg >> 1) & 1
        llrs = []
        clips = 0
        for p in range(NPOL):
            plain, c = plain_llrs(cyc["data"][p], scales[scale_sel])
            clips += c
            if diff:
                out, c = diff_llrs(plain, history[p], cyc["data"][p])
                clips += c
            else:
                out = plain
            history[p] = (plain[-1, 0], plain[-1, 2])
            llrs.append(out)
        if swap:
            llrs = llrs[::-1]
        if t in keep:
            results.append((llrs, clips, t, diff, swap))
    return results


# -----------------------------------------------------------------------------
# Symbols
# -----------------------------------------------------------------------------
def differential_symbols(rng, count, quadrant):
    """Transmit mapping of the interface specification, from a quadrant."""
    bits = rng.integers(0, 2, (count, 4))
    points = []
    for u in bits:
        quadrant = (quadrant + STEP[(int(u[0]), int(u[2]))]) % 4
        a = 1 if u[1] else 3
        b = 1 if u[3] else 3
        points.append((a + 1j * b) * 1j ** quadrant)
    return np.array(points), bits, quadrant


def build(seed):
    rng = np.random.default_rng(seed)
    scales = [4096, 0xFFFF, 1, int(rng.integers(0, 1 << 16)), 2048 + 1024]
    # Operand rounding on both sides of its ties, and its saturation
    drop = SCALE_FRAC - OPERAND_FRAC
    ties = [(k << drop) + (1 << (drop - 1)) for k in (0, 1, OPERAND_MAX - 1, OPERAND_MAX)]
    rounding = [value for tie in ties for value in (tie - 1, tie)]
    scales += rounding
    levels = [-3, -1, 1, 3]
    grid = np.array([(i + 1j * q) for i in levels for q in levels])
    cycles = []
    state = {"epoch": 0, "quad": [0, 0]}
    info = {"diff_bits": {}, "grid_cycles": [], "slips": {}, "rounding_cycles": []}

    def add(count, rst_n=1, duty=1.0, select=0, flags=0, pending=None, toggle=False, kind="random",
            rotation=0, slip=None):
        for i in range(count):
            first = toggle and i == 0
            if first:
                state["epoch"] ^= 1
            valid = 1 if first else int(rng.random() < duty)
            if kind == "grid":
                data = np.stack([np.resize(rng.permutation(grid), S) for _ in range(NPOL)]) * UNIT
            elif kind == "noisy":
                sym = rng.choice(levels, (NPOL, S)) + 1j * rng.choice(levels, (NPOL, S))
                data = np.round(sym * UNIT + rng.normal(0, 60, (NPOL, S)) + 1j * rng.normal(0, 60, (NPOL, S)))
            elif kind == "uniform":
                # Near a saturated operand few components tell it from its
                # neighbours on a small grid unit, so the word is drawn again
                # until both polarizations do.
                edge = 11 * UNIT // 4
                gq = operand(scales[select])
                for _ in range(10000):
                    data = rng.integers(-edge, edge + 1, (NPOL, S)) + 1j * rng.integers(-edge, edge + 1, (NPOL, S))
                    if all(distinct(data[p], gq) for p in range(NPOL)):
                        break
                else:
                    raise SystemExit(f"no word tells operand {gq} from its neighbours")
            elif kind == "diff":
                data = np.zeros((NPOL, S), dtype=np.complex128)
                bits = []
                for p in range(NPOL):
                    if valid and rst_n:
                        sym, b, state["quad"][p] = differential_symbols(rng, S, state["quad"][p])
                    else:
                        sym, b = np.full(S, 1 + 1j), None
                    turn = np.full(S, rotation)
                    if slip is not None and i == 0 and valid and rst_n:
                        turn[slip:] += 1
                        info["slips"][len(cycles)] = slip
                    data[p] = np.round(sym * 1j ** turn * UNIT + rng.normal(0, 40 * UNIT / 256, S)
                                       + 1j * rng.normal(0, 40 * UNIT / 256, S))
                    bits.append(b)
                if slip is not None and i == 0 and valid and rst_n:
                    rotation += 1
                info["diff_bits"][len(cycles)] = bits
            else:
                data = rng.integers(-FULL, FULL, (NPOL, S)) + 1j * rng.integers(-FULL, FULL, (NPOL, S))
            data = np.clip(data.real, -FULL, FULL - 1) + 1j * np.clip(data.imag, -FULL, FULL - 1)
            if kind == "grid":
                info["grid_cycles"].append(len(cycles))
            if kind == "uniform":
                info["rounding_cycles"].append(len(cycles))
            fields = []
            for p in range(NPOL):
                for k in range(S):
                    fields += [int(data[p, k].real), int(data[p, k].imag)]
            cycles.append({
                "rst_n": rst_n, "valid": valid, "epoch": state["epoch"],
                "bank": int(rng.integers(0, 2)),
                "pending": state["epoch"] if pending is None else pending,
                "flags": flags | SCALE_OVR, "select": select, "data": data,
                "word": stim.pack(fields, W_SYM),
            })

    # Every constellation point at scale 1.0, plain
    add(4, rst_n=0, duty=0.5, select=0, flags=0)
    add(8, duty=0.7, select=0, flags=0, kind="grid")
    # Noisy points, half scale, polarization swap
    add(10, duty=0.8, select=4, flags=2, toggle=True, kind="noisy")
    # Scale saturation
    add(8, duty=0.9, select=1, flags=0, toggle=True)
    # Differential decoding, rotated by 90 degrees, with gaps
    add(1, duty=1.0, select=0, flags=1, toggle=True, kind="diff", rotation=1)
    add(15, duty=0.7, select=0, flags=1, kind="diff", rotation=1)
    # Reset in mid-traffic, then differential from reset with swap, rotated 180
    state["quad"] = [0, 0]
    add(3, rst_n=0, duty=1.0, select=0, flags=3, pending=state["epoch"])
    state["quad"] = [0, 0]
    add(14, duty=0.8, select=0, flags=3, kind="diff", rotation=2)
    # Slip of 90 degrees inside a word, and rotation by 270 degrees after it
    add(6, duty=0.8, select=0, flags=3, kind="diff", rotation=2, slip=11)
    # Random symbols and scales, tiny and random scale
    add(6, duty=0.6, select=2, flags=1, toggle=True)
    add(8, duty=0.6, select=3, flags=0, toggle=True)
    # Scales next to the operand ties, on components where few LLRs clip
    for index in range(len(scales) - len(rounding), len(scales)):
        add(3, duty=0.8, select=index, flags=0, toggle=True, kind="uniform")
    add(LATENCY + 4, duty=0.0)
    return cycles, scales, info


# -----------------------------------------------------------------------------
# Properties independent of the LLR arithmetic
# -----------------------------------------------------------------------------
def check_properties(cycles, results, info, scales):
    by_cycle = {r[2]: r for r in results}
    # Plain decisions on every grid point
    count = 0
    for t in info["grid_cycles"]:
        if t not in by_cycle:
            continue
        llrs = by_cycle[t][0]
        for p in range(NPOL):
            for s in range(S):
                x = cycles[t]["data"][p, s] / UNIT
                bits = GRAY[int(x.real)] + GRAY[int(x.imag)]
                for b in range(4):
                    if (llrs[p][s, b] > 0) != (bits[b] == 0) or llrs[p][s, b] == 0:
                        raise SystemExit(f"grid point {x}: LLR {b} is {llrs[p][s, b]}")
                count += 1
    if count < 16 * NPOL:
        raise SystemExit("too few grid points checked")
    # Differential decisions recover the transmitted bits under rotation.
    # Symbol 0 is skipped where the word before it was not differential.
    count = 0
    slipped = 0
    previous_diff = False
    for t, cyc in enumerate(cycles):
        if not cyc["rst_n"]:
            previous_diff = False
            continue
        if not cyc["valid"]:
            continue
        bits = info["diff_bits"].get(t)
        if bits is None or bits[0] is None or t not in by_cycle or not by_cycle[t][3]:
            previous_diff = False
            continue
        llrs, _, _, diff, swap = by_cycle[t]
        for p in range(NPOL):
            out = llrs[NPOL - 1 - p] if swap else llrs[p]
            for s in range(0 if previous_diff else 1, S):
                hard = (out[s] < 0).astype(int)
                if info["slips"].get(t) == s:
                    slipped += 1
                    hard[[0, 2]] = bits[p][s][[0, 2]]
                if not np.array_equal(hard, bits[p][s]):
                    raise SystemExit(f"cycle {t} pol {p} symbol {s}: decided {hard}, sent {bits[p][s]}")
            count += 1
        previous_diff = True
    if count < 10:
        raise SystemExit("too few differential words checked")
    if slipped != NPOL:
        raise SystemExit("slip symbol not checked")
    if sum(r[1] for r in results) == 0:
        raise SystemExit("scale case clipped nothing")
    # Every word of the rounding case tells its operand from the neighbours
    count = 0
    for t in info["rounding_cycles"]:
        if t not in by_cycle:
            continue
        gq = operand(scales[cycles[t]["select"]])
        for p in range(NPOL):
            if not np.array_equal(llrs_at(cycles[t]["data"][p], gq)[0], by_cycle[t][0][p]):
                raise SystemExit(f"cycle {t}: rounding word is not a plain word")
            if not distinct(cycles[t]["data"][p], gq):
                raise SystemExit(f"cycle {t}: operand {gq} gives the LLRs of a neighbour")
        count += 1
    if count < len(info["rounding_cycles"]) // 2:
        raise SystemExit("too few rounding words checked")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("out")
    args = parser.parse_args()

    cycles, scales, info = build(args.seed)
    results = model(cycles, scales)
    check_properties(cycles, results, info, scales)

    out_bits = NPOL * S * 4 * W_LLR
    expect = []
    for llrs, clips, t, _, _ in results:
        fields = []
        for p in range(NPOL):
            for s in range(S):
                fields += [int(v) for v in llrs[p][s]]
        side = cycles[t]["bank"] << 1 | cycles[t]["epoch"]
        expect.append(clips << (out_bits + 2) | side << out_bits | stim.pack(fields, W_LLR))
    stim.write_files(args.out, cycles, NPOL * S * 2 * W_SYM, expect, out_bits + 18, scales, 16)
    print(f"{len(cycles)} cycles, {len(expect)} output words, {sum(r[1] for r in results)} clipped LLRs")


if __name__ == "__main__":
    main()
