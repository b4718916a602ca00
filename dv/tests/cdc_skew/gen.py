#!/usr/bin/env python3
# =============================================================================
# gen.py : lane skew of 0 and 15 samples
# =============================================================================

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import ib_cdc_stim as stim  # noqa: E402
import ib_model as model  # noqa: E402

N = 64
SEED = 13
SKEWS = ((0, 15, 15, 0), (15, 0, 0, 15), (15, 15, 15, 15), (7, 0, 3, 15))


def main(out):
    b = model.Build(n=N)
    codes, _ = stim.channel_words(b, 24 * len(SKEWS), SEED, disp=200, snr=22.0, theta=40.0)
    scn = stim.Scenario(b)
    fe = dict(model.FeConfig().__dict__, skew=SKEWS[0], agc_init=[0x800] * model.NLANE)
    stim.standard_start(scn, model.delay_bank(b), fe)
    for i, skew in enumerate(SKEWS):
        if i > 0:
            scn.gap(2 * model.LAT_CDC_LIMIT)
            scn.reset(0, 1)
            scn.set_fe(skew=skew)
            scn.gap(2)
            scn.reset(1, 1)
        for w in codes[24 * i:24 * (i + 1)]:
            scn.word(w)
            scn.gap(i % 3)
    scn.gap(2)
    result = scn.write(out)

    # The model's front end against the skewed stream computed directly, at
    # a gain of one half
    scale = 2 ** (b.wd - model.W_ADC - 1)
    for i, skew in enumerate(SKEWS):
        members = [j for j, w in enumerate(scn.words) if w["segment"] == scn.words[0]["segment"] + i]
        stream = np.concatenate([scn.words[j]["adc"] for j in members], axis=1)
        for lane, d in enumerate(skew):
            want = np.concatenate([np.zeros(d, dtype=np.int64), stream[lane, :stream.shape[1] - d]])
            part = result["fe_re"] if lane % 2 == 0 else result["fe_im"]
            got = part[members, lane // 2].reshape(-1)
            if not np.array_equal(got, want * scale):
                sys.exit(f"model skew differs on lane {lane}, skew {skew}")
    print("model front end matches the directly skewed streams")

    keep = stim.unclipped_words(scn, result)
    rows = stim.conv_expect(scn, result, words=keep, rounding=3.0)
    stim.write_conv(out, rows)
    margin = stim.conv_margin(rows, result)
    print(f"{len(keep)} of {len(scn.words)} words unclipped, model error {margin:.3f} of the tolerance")
    if margin > 1.0 or not rows:
        sys.exit("the model itself misses the convolution check")


if __name__ == "__main__":
    main(sys.argv[1])
