#!/usr/bin/env python3
# =============================================================================
# gen.py : generator restart episodes and expected banks
# =============================================================================
"""Usage: gen.py N BUILD_DIR"""
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "cdest_common"))
import ib_model  # noqa: E402
from scan_model import Scan, synthetic_block  # noqa: E402

# -----------------------------------------------------------------------------
# Episode kinds
# -----------------------------------------------------------------------------
KIND_CHAIN = 0
KIND_RESET = 1
KIND_DP_RESET = 2
KIND_INTERRUPT = 3
KIND_SCAN = 4

SCAN_LOAD = 0
SCAN_HOST_FIRST = 1
SCAN_HOST_OWNER = 2
SCAN_DP_AFTER_LOAD = 3
SCAN_DP_WAITING = 4

WD = 11
PARAMS = 6


class Writer:
    def __init__(self, gen):
        self.gen = gen
        self.lines = []
        self.episodes = 0
        self.banks = 0

    def record(self, disp, window):
        bank, used, clamped = self.gen.generate(disp, bool(window))
        self.lines.append(f"{disp} {window} {used} {int(clamped)}")
        for re, im in bank[0]:
            self.lines.append(f"{int(re)} {int(im)}")
        self.banks += 1

    def episode(self, kind, records, params, extra=None):
        params = list(params) + [0] * (PARAMS - len(params))
        self.lines.append(" ".join(str(v) for v in [kind, len(records)] + params))
        if extra is not None:
            self.lines.extend(extra)
        for disp, window in records:
            self.record(disp, window)
        self.episodes += 1


def main():
    n = int(sys.argv[1])
    out = sys.argv[2]
    os.makedirs(out, exist_ok=True)
    build = ib_model.Build(n=n)
    gen = ib_model.Generator(build)
    lim = gen.limit
    span = gen.duration()
    rng = np.random.default_rng(4004 + n)
    w = Writer(gen)

    def draw():
        # one in four beyond the limit
        if rng.uniform() < 0.25:
            d = int(rng.integers(lim + 1, 32768)) * int(rng.choice([-1, 1]))
        else:
            d = int(rng.integers(-lim, lim + 1))
        return d, int(rng.integers(0, 2))

    # Back-to-back estimates
    chain = [((2 * lim) // 5, 0), (-(4 * lim) // 5, 1), (lim + 777, 0), (0, 1),
             (-lim - 1, 1), (lim, 0), (-32768, 1), (32767, 0)]
    w.episode(KIND_CHAIN, chain, [1, 1], extra=[" ".join(["0"] * (len(chain) - 1))])
    chain = [draw() for _ in range(6)]
    w.episode(KIND_CHAIN, chain, [0, 1], extra=["0 1 2 5 0"])

    # Chip reset at every clock of an estimate
    for o in range(1, span):
        length = 3 if o % 7 == 0 else 1
        w.episode(KIND_RESET, [draw(), draw()], [o, length, o % 4])

    # Datapath reset at every clock, and held across a whole estimate
    for o in range(0, span + 1):
        w.episode(KIND_DP_RESET, [draw()], [o, 1 + o % 3])
    w.episode(KIND_DP_RESET, [draw()], [-3, span + 6])

    # New start with other settings at every clock of an estimate
    for o in range(1, span + 1):
        length = min(3 if o % 5 == 0 else 1, span + 1 - o)
        other, other_window = draw()
        (disp, window) = draw()
        if other == disp:
            other = -disp - 1
        w.episode(KIND_INTERRUPT, [(disp, window)], [o, length, other, 1 - window])

    # Scan, then generation
    scan = Scan(n, WD, lim, ib_model.gen_step(n))
    step = lim // 6

    def scan_episode(mode, base, link, params, host, window_start, load_window):
        block = synthetic_block(rng, scan, ib_model.gen_step(n), link, 60, wd=WD)
        res = scan.run(base, step, 13, 2, lambda t: True, lambda t: (0, block))
        extra = [f"{base} {step} 13 2 {res['result_clock']} {res['disp']} {int(res['over'])} {res['tone']}"]
        for pol in range(2):
            extra.append(" ".join(f"{re} {im}" for re, im in block[pol]))
        records = {
            SCAN_LOAD: [(res["disp"], load_window)],
            SCAN_HOST_FIRST: [host, (res["disp"], load_window)],
            SCAN_HOST_OWNER: [host],
            SCAN_DP_AFTER_LOAD: [(res["disp"], load_window)],
            SCAN_DP_WAITING: [],
        }[mode]
        w.episode(KIND_SCAN, records, [mode, params[0], params[1], window_start, host[0], host[1]],
                  extra=extra)
        return res

    results = [
        scan_episode(SCAN_LOAD, -lim, lim // 2, (0, 0), (lim // 3, 0), 0, 1),
        scan_episode(SCAN_LOAD, -lim - step, -lim, (0, 0), (lim // 3, 1), 1, 0),
        scan_episode(SCAN_HOST_FIRST, -lim, -lim // 3, (7, 0), (lim // 5, 1), 0, 1),
        scan_episode(SCAN_HOST_FIRST, -lim, lim // 3, (1, 0), (-lim // 2, 0), 1, 0),
        scan_episode(SCAN_HOST_OWNER, -lim, lim // 4, (0, 0), (-lim // 4 - 9, 1), 0, 0),
        scan_episode(SCAN_DP_AFTER_LOAD, -lim, 0, (0, 2), (lim // 3, 0), 1, 1),
        scan_episode(SCAN_DP_AFTER_LOAD, -lim, lim, (span - 3, 3), (lim // 3, 0), 0, 0),
        scan_episode(SCAN_DP_WAITING, -lim, lim // 2, (4, 0), (lim // 3, 0), 0, 0),
    ]

    with open(os.path.join(out, "cdest_restart_cases.txt"), "w") as f:
        f.write(f"{n} {span} {w.episodes}\n")
        f.write("\n".join(w.lines) + "\n")
    print(f"N={n} limit={lim} T={span} episodes={w.episodes} banks={w.banks}")
    print("scan winners " + " ".join(f"{r['disp']}{'*' if r['over'] else ''}" for r in results))


if __name__ == "__main__":
    main()
