#!/usr/bin/env python3
# =============================================================================
# gen.py : generator cases and expected banks
# =============================================================================
"""Usage: gen.py N WF BUILD_DIR"""
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from cdest_model import Build  # noqa: E402

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))

KIND_RUN = 0
KIND_SOURCE_HOST = 1
KIND_RESET = 2


def package_limit(n):
    text = open(os.path.join(ROOT, "rtl", "common", "ib_pkg.sv")).read()
    m = re.search(rf"\(N == {n}\)\s*\?\s*(\d+)", text[text.index("CD_LIMIT_PSNM"):])
    if not m:
        raise SystemExit(f"no CD_LIMIT_PSNM entry for N = {n}")
    return int(m.group(1))


def swap_clocks(b):
    # start to swap request, in clocks
    # eight butterflies and 32 phasors per clock, 16 bank writes per clock
    reads = [b.n // (8 * r) for r in b.radix]
    stages = sum(2 * (x + 6) for x in reads)
    return 2 + (b.n // 32 + 3) + stages + 2 * b.n // 16


def main():
    n = int(sys.argv[1])
    wf = int(sys.argv[2])
    out = sys.argv[3]
    os.makedirs(out, exist_ok=True)
    b = Build(n, wf, package_limit(n))
    rng = np.random.default_rng(20261 + n)
    lim = b.limit
    cases = [
        (KIND_RUN, (2 * lim) // 5, 0),
        (KIND_RUN, -(4 * lim) // 5, 1),
        (KIND_SOURCE_HOST, lim // 3, 0),
        (KIND_RUN, lim + 1234, 0),
        (KIND_RESET, lim // 2, 1),
        (KIND_RUN, -32768, 1),
        (KIND_RUN, 0, 0),
        (KIND_RUN, lim, 1),
    ]
    for _ in range(2):
        cases.append((KIND_RUN, int(rng.integers(-lim, lim + 1)), int(rng.integers(0, 2))))

    lines = [f"{n} {swap_clocks(b)} {len(cases)}"]
    for kind, disp, win in cases:
        re_, im_, used, clamped, _ = b.generate(disp, win)
        lines.append(f"{kind} {disp} {win} {int(clamped)} {used}")
        for k in range(n):
            lines.append(f"{int(re_[k])} {int(im_[k])}")
    with open(os.path.join(out, "cdest_cases.txt"), "w") as f:
        f.write("\n".join(lines) + "\n")
    print(f"N={n} WF={wf} limit={lim} cases={len(cases)} swap_clocks={swap_clocks(b)}")


if __name__ == "__main__":
    main()
