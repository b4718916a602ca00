#!/usr/bin/env python3
# =============================================================================
# gen_scan.py : dispersion scan cases and expected results
# =============================================================================
"""Usage: gen_scan.py N WD BUILD_DIR"""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from cdest_model import Build  # noqa: E402
from gen import package_limit  # noqa: E402
from scan_model import Scan, synthetic_block  # noqa: E402

KIND_RUN = 0
KIND_DP_RESET = 1
KIND_RESTART = 2


def main():
    n = int(sys.argv[1])
    wd = int(sys.argv[2])
    out = sys.argv[3]
    os.makedirs(out, exist_ok=True)
    gen = Build(n, 6, package_limit(n))
    scan = Scan(n, wd, gen.limit, gen.kph)
    rng = np.random.default_rng(7100 + n)
    lim = gen.limit
    step = lim // 6

    # kind, base, step, count, blocks, src, swap hold, event clock, link dispersion, noise, duty
    cases = [
        (KIND_RUN, -lim, step, 13, 4, 0, 0, 0, lim // 2, 60, 1.0),
        (KIND_RUN, -lim, step, 13, 3, 0, 0, 0, -lim // 3 + step // 2 - 7, 60, 0.8),
        (KIND_RUN, lim - 3 * step + step // 3, step, 8, 2, 0, 0, 0, lim, 40, 1.0),
        (KIND_RUN, -lim - 2 * step, step // 2, 40, 2, 0, 0, 0, lim // 4, 60, 0.9),
        (KIND_RUN, 17, 0, 0, 0, 0, 0, 0, 0, 60, 1.0),
        (KIND_RUN, -lim, step, 20, 2, 0, 0, 0, None, 0, 1.0),
        (KIND_RUN, -lim, step, 13, 2, 1, 30, 0, -lim // 2, 60, 0.9),
        (KIND_DP_RESET, -lim, step, 13, 4, 0, 0, 12, 0, 60, 1.0),
        (KIND_RESTART, -lim, step, 13, 2, 1, 0, 9, 0, 60, 1.0),
        (KIND_RUN, -32768, 65535, 3, 1, 0, 0, 0, lim, 60, 1.0),
    ]

    lines = [f"{n} {len(cases)}"]
    summary = []
    for kind, base, stp, count, blocks, src, hold, event, link, noise, duty in cases:
        nblocks = 3
        if link is None:
            blocks_data = [[[(0, 0)] * n for _ in range(2)] for _ in range(nblocks)]
        else:
            blocks_data = [synthetic_block(rng, scan, gen.kph, link, noise) for _ in range(nblocks)]
        nclocks = 2000
        valid = [1 if (duty >= 1.0 or rng.uniform() < duty) else 0 for _ in range(nclocks)]
        before = np.concatenate([[0], np.cumsum(valid)])

        def block_at(t):
            key = int(before[t] % nblocks)
            return key, blocks_data[key]

        res = scan.run(base, stp, count, blocks, lambda t: valid[t] == 1, block_at)
        if kind == KIND_DP_RESET:
            done = -1
        else:
            done = res["result_clock"] + (hold if src else 0) + 1
        bank_re = bank_im = None
        if src and kind != KIND_DP_RESET:
            bank_re, bank_im, _, _, _ = gen.generate(res["disp"], 0)
        lines.append(f"{kind} {base} {stp} {count} {blocks} {src} {hold} {event} {nblocks} {nclocks}")
        lines.append("".join(str(v) for v in valid))
        lines.append(f"{done} {res['result_clock']} {res['disp']} {int(res['over'])} {res['tone']}")
        for blk in blocks_data:
            for pol in range(2):
                lines.append(" ".join(f"{re} {im}" for re, im in blk[pol]))
        if bank_re is not None:
            lines.append(" ".join(f"{int(re)} {int(im)}" for re, im in zip(bank_re, bank_im)))
        cand = [scan.candidate(base, stp, i)[0] for i in range(max(count, 1))]
        summary.append(f"kind {kind} link {link} winner {res['disp']} (index {res['index']}) "
                       f"grid {cand[:4]}... tone {res['tone']} result {res['result_clock']} done {done}")
    with open(os.path.join(out, "cdest_scan_cases.txt"), "w") as f:
        f.write("\n".join(lines) + "\n")
    print(f"N={n} WD={wd} limit={lim} cases={len(cases)}")
    print("\n".join(summary))


if __name__ == "__main__":
    main()
