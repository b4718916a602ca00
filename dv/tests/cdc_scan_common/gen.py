#!/usr/bin/env python3
# =============================================================================
# gen.py : dispersed channels for the scan on the overlap-save path
# =============================================================================
"""Usage: gen.py N BUILD_DIR"""
import os
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE.parent / "cdest_common"))
import channel  # noqa: E402
from gen import package_limit  # noqa: E402

WD = 11
WORDS = {64: 160, 256: 120, 448: 120}
BLOCKS = {64: 32, 256: 16, 448: 8}
START = 40          # scan start, clocks after the first word
DUTY = 0.957


def main():
    n = int(sys.argv[1])
    out = Path(sys.argv[2])
    os.makedirs(out, exist_ok=True)
    p = n // 2
    lim = package_limit(n)
    step = lim // 6
    base = -lim
    count = 13
    rng = np.random.default_rng(500 + n)

    # link dispersion, dispersion in the active bank, seed, rotation
    cases = [
        (0, lim, 11, 20.0),
        (lim, -lim // 2, 12, 35.0),
        (-lim, lim // 3, 13, 0.0),
        (int(round(lim * 0.37)), -lim, 14, 60.0),
        (-int(round(lim * 0.55)), 0, 15, 10.0),
    ]
    words = WORDS[n]
    lines = [f"{n} {len(cases)} {words} {START} {base} {step} {count} {BLOCKS[n]}"]
    for link, bank_disp, seed, theta in cases:
        res = channel.generate(n=n, words=words, disp=link, seed=seed, snr=20.0, theta=theta, phase=0.3)
        codes = res["codes"].astype(np.int64) << (WD - 7)
        valid = [1 if rng.uniform() < DUTY else 0 for _ in range(2 * words)]
        lines.append(f"{link} {bank_disp}")
        lines.append("".join(str(v) for v in valid))
        for w in range(words):
            value = 0
            # cd_t [NPOL][P]: re in the low half of each word
            for pol in range(2):
                for k in range(p):
                    re = int(codes[2 * pol, w * p + k]) & ((1 << WD) - 1)
                    im = int(codes[2 * pol + 1, w * p + k]) & ((1 << WD) - 1)
                    value |= (re | (im << WD)) << (2 * WD * (p * pol + k))
            lines.append(f"{value:x}")
    with open(out / "cdc_scan_cases.txt", "w") as f:
        f.write("\n".join(lines) + "\n")
    print(f"N={n} limit={lim} grid {base}..{base + (count - 1) * step} step {step}, {len(cases)} links")


if __name__ == "__main__":
    main()
