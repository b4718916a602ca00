#!/usr/bin/env python3
# =============================================================================
# gen.py : impulses on both block edges through the commutator
# =============================================================================

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import ib_model as model  # noqa: E402

WORDS = 24
FIRST = (2, 9)          # impulse on sample 0 of these words
LAST = (5, 14)          # impulse on sample P - 1 of these words
GAP_AFTER = (5, 9, 17)  # idle cycles after these words
SWAP_AFTER = (9, 17)    # bank changes with these words, the last before a gap


def main():
    parser = argparse.ArgumentParser(description="commutator block edge stimulus")
    parser.add_argument("--n", type=int, required=True)
    parser.add_argument("out")
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    b = model.Build(n=args.n)
    rng = np.random.default_rng(args.n)
    top = 2 ** (b.wd - 1)

    # Words: zero around the impulses, random elsewhere
    re = np.zeros((WORDS, model.NPOL, b.p), dtype=np.int64)
    im = np.zeros_like(re)
    quiet = set()
    for w in FIRST:
        re[w, 0, 0] = top - 1
        im[w, 1, 0] = -top
        quiet |= {w - 1, w, w + 1}
    for w in LAST:
        re[w, 1, b.p - 1] = -top
        im[w, 0, b.p - 1] = top - 1
        quiet |= {w - 1, w, w + 1}
    for w in range(WORDS):
        if w not in quiet:
            re[w] = rng.integers(-top, top, size=(model.NPOL, b.p))
            im[w] = rng.integers(-top, top, size=(model.NPOL, b.p))

    block_re, block_im = model.osc_blocks(b, re, im)

    # One line a cycle: valid, bank, then re and im of each sample of X then Y
    bank = 0
    with open(out / "in.txt", "w") as f:
        for w in range(WORDS):
            if w in SWAP_AFTER:
                bank ^= 1
            samples = " ".join(f"{re[w, p, k]} {im[w, p, k]}" for p in range(model.NPOL) for k in range(b.p))
            f.write(f"1 {bank} {samples}\n")
            for _ in range(3 if w in GAP_AFTER else 0):
                f.write(f"0 {bank} " + " ".join(["0 0"] * (model.NPOL * b.p)) + "\n")

    # One line a block: bank, then re and im of every port of X then Y
    bank = 0
    with open(out / "expect.txt", "w") as f:
        for w in range(WORDS):
            if w in SWAP_AFTER:
                bank ^= 1
            samples = " ".join(f"{block_re[w, p, k]} {block_im[w, p, k]}"
                               for p in range(model.NPOL) for k in range(b.n))
            f.write(f"{bank} {samples}\n")
    print(f"N = {b.n}: {WORDS} words, impulses first {FIRST}, last {LAST}")


if __name__ == "__main__":
    main()
