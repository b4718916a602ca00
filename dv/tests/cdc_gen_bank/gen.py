#!/usr/bin/env python3
# =============================================================================
# gen.py : generated banks and the dispersion clamp
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import ib_cdc_stim as stim  # noqa: E402
import ib_model as model  # noqa: E402

N = 64
SEED = 23
DRAIN = 2 * model.LAT_CDC_LIMIT


def main(out):
    b = model.Build(n=N)
    limit = b.cd_limit
    codes, _ = stim.channel_words(b, 160, SEED, disp=300, snr=20.0, theta=15.0)
    words = iter(codes)
    fe = dict(model.FeConfig().__dict__, agc_init=[0x800] * model.NLANE)
    scn = stim.Scenario(b)
    stim.standard_start(scn, None, fe)
    scn.reset(0, 1)

    # Generated while the datapath is in reset; the swap completes at once
    scn.generate(300)
    scn.wait_seen(1)
    scn.reset(1, 1)
    for i in range(30):
        scn.word(next(words))
        scn.gap(i % 3)

    # Generated between words, window on; the first bank is then inactive
    # and is read back
    scn.gap(DRAIN)
    scn.generate(-450, window=1)
    for pol, k in ((0, 0), (0, 1), (0, 17), (1, 31), (1, 32), (1, b.n - 1)):
        scn.readback(pol, k)
    for _ in range(30):
        scn.word(next(words))
    scn.wait_seen()

    # A start while the host owns the bank does nothing
    scn.gap(DRAIN)
    scn.ignored_start(200)
    for _ in range(10):
        scn.word(next(words))

    # Past the build limit on both sides: clamped and flagged
    scn.gap(DRAIN)
    _, used, clamped = scn.generate(limit + 300)
    if not clamped or used != limit:
        sys.exit("the generator model does not clamp")
    for _ in range(30):
        scn.word(next(words))
    scn.wait_seen()
    scn.gap(DRAIN)
    _, used, clamped = scn.generate(-32768)
    if not clamped or used != -limit:
        sys.exit("the generator model does not clamp")
    for _ in range(30):
        scn.word(next(words))
    scn.wait_seen()

    # Exactly at the limit: no clamp
    scn.gap(DRAIN)
    _, used, clamped = scn.generate(-limit)
    if clamped:
        sys.exit("the generator model clamps at the limit")
    for _ in range(20):
        scn.word(next(words))
    scn.wait_seen()
    scn.gap(2)

    result = scn.write(out)
    print(f"{len(scn.words)} words, limit {limit} ps/nm")
    keep = stim.unclipped_words(scn, result)
    rows = stim.conv_expect(scn, result, words=keep)
    stim.write_conv(out, rows)
    margin = stim.conv_margin(rows, result)
    print(f"{len(keep)} unclipped words, model error {margin:.3f} of the tolerance")
    if margin > 1.0 or not rows:
        sys.exit("the model itself misses the convolution check")


if __name__ == "__main__":
    main(sys.argv[1])
