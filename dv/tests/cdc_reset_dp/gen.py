#!/usr/bin/env python3
# =============================================================================
# gen.py : datapath reset in mid-traffic
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import ib_cdc_stim as stim  # noqa: E402
import ib_model as model  # noqa: E402

N = 64
SEED = 17


def main(out):
    b = model.Build(n=N)
    codes, _ = stim.channel_words(b, 120, SEED, disp=350, snr=20.0, theta=20.0)
    words = iter(codes)
    fe = dict(model.FeConfig().__dict__, agc_init=[0x800] * model.NLANE)
    scn = stim.Scenario(b)
    stim.standard_start(scn, model.cd_bank(b, 350), fe)

    # Traffic, then the reset with words still in flight and words presented
    # while it is held
    for _ in range(30):
        scn.word(next(words))
    scn.reset(0, 1)
    for _ in range(3):
        scn.word(next(words))
    scn.gap(2)

    # The banks are kept and can be written in reset, and a swap completes
    # at once
    scn.readback(0, 5)
    scn.load_bank(model.cd_bank(b, -250))
    scn.readback(1, 7)
    scn.swap_now()
    scn.wait_seen(1)

    # Release with a word on the first clock
    scn.reset(1, 1)
    for i in range(30):
        scn.word(next(words))
        scn.gap(i % 2)

    # A second reset, one clock long, with no swap: the bank stays
    scn.reset(0, 1)
    scn.word(next(words))
    scn.reset(1, 1)
    for _ in range(30):
        scn.word(next(words))
    scn.gap(2)

    result = scn.write(out)
    segments = sorted(set(w["segment"] for w in scn.words))
    firsts = [next(i for i, w in enumerate(scn.words) if w["segment"] == s) for s in segments]
    print(f"{len(scn.words)} words accepted in segments starting at words {firsts}")

    keep = stim.unclipped_words(scn, result)
    rows = stim.conv_expect(scn, result, words=keep)
    stim.write_conv(out, rows)
    margin = stim.conv_margin(rows, result)
    print(f"{len(keep)} unclipped words, model error {margin:.3f} of the tolerance")
    for first in firsts:
        if first not in keep:
            sys.exit(f"first word {first} after a reset is not in the convolution check")
    if margin > 1.0:
        sys.exit("the model itself misses the convolution check")


if __name__ == "__main__":
    main(sys.argv[1])
