#!/usr/bin/env python3
# =============================================================================
# gen.py : impulses at both block edges at the dispersion limit
# =============================================================================

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import ib_cdc_stim as stim  # noqa: E402
import ib_model as model  # noqa: E402

N = 64
WORDS = 16
FIRST = (0, 4)      # impulse on sample 0 of these words
LAST = (9,)         # impulse on sample P - 1 of these words


def build_scenario(b, coef):
    scn = stim.Scenario(b)
    scn.reset(0, 0)
    scn.set_fe()
    scn.gap(4)
    scn.reset(0, 1)
    scn.gap(2)
    scn.load_bank(coef)
    for pol, k in ((0, 0), (0, 1), (1, b.n // 2), (1, b.n - 1)):
        scn.readback(pol, k)
    scn.swap_now()
    scn.wait_seen()
    scn.reset(1, 1)
    for w in range(WORDS):
        codes = np.zeros((model.NLANE, b.p), dtype=np.int64)
        if w in FIRST:
            codes[model.NLANE - 4, 0] = 31      # XI
            codes[3, 0] = -32                   # YQ
        if w in LAST:
            codes[1, b.p - 1] = 31              # XQ
            codes[2, b.p - 1] = -32             # YI
        scn.word(codes)
        scn.gap(w % 3)
    return scn


def main(out):
    b = model.Build(n=N)
    coef = model.cd_bank(b, b.cd_limit)
    scn = build_scenario(b, coef)
    result = scn.write(out)
    rows = stim.conv_expect(scn, result)
    stim.write_conv(out, rows)
    margin = stim.conv_margin(rows, result)
    print(f"dispersion {b.cd_limit} ps/nm, model error {margin:.3f} of the tolerance")
    if margin > 1.0:
        sys.exit("the model itself misses the convolution check")

    # The same bank without the N/4 delay is a centred response, which wraps
    # into the kept outputs; the check must see that
    k = np.arange(b.n)
    rot = (1j) ** (k % 4)
    centred = coef[..., 0] * rot.real - coef[..., 1] * rot.imag, \
        coef[..., 0] * rot.imag + coef[..., 1] * rot.real
    wrong = np.stack([np.round(centred[0]), np.round(centred[1])], axis=-1).astype(np.int64)
    wrong_scn = build_scenario(b, wrong)
    wrong_result = wrong_scn.run_model()
    wrong_margin = stim.conv_margin(rows, wrong_result)
    print(f"centred response: error {wrong_margin:.1f} of the tolerance")
    if wrong_margin < 2.0:
        sys.exit("the convolution check cannot tell linear from circular")


if __name__ == "__main__":
    main(sys.argv[1])
