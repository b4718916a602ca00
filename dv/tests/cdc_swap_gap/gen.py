#!/usr/bin/env python3
# =============================================================================
# gen.py : bank swap on the last valid word before a gap
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import ib_cdc_stim as stim  # noqa: E402
import ib_model as model  # noqa: E402

N = 64
SEED = 5


def main(out):
    b = model.Build(n=N)
    codes, _ = stim.channel_words(b, 80, SEED, disp=300, snr=20.0, theta=10.0)
    fe = dict(model.FeConfig().__dict__, agc_init=[0x800] * model.NLANE)
    scn = stim.Scenario(b)
    stim.standard_start(scn, model.cd_bank(b, 300), fe)
    words = iter(codes)

    # Traffic with scattered gaps
    for i in range(12):
        scn.word(next(words))
        scn.gap(i % 2)

    # Bank B, a pure delay, then the swap on the last word before a gap
    scn.load_bank(model.delay_bank(b))
    before_gap = len(scn.words) + 3
    scn.swap_after(before_gap)
    for _ in range(4):
        scn.word(next(words))
    scn.gap(7)
    for _ in range(8):
        scn.word(next(words))
    scn.wait_seen()

    # Back to bank A on a word with a one-clock gap behind it, then on a word
    # with no gap behind it
    scn.load_bank(model.cd_bank(b, -200))
    single = len(scn.words) + 2
    scn.swap_after(single)
    for _ in range(3):
        scn.word(next(words))
    scn.gap(1)
    for _ in range(5):
        scn.word(next(words))
    scn.wait_seen()
    scn.load_bank(model.cd_bank(b, 450))
    back_to_back = len(scn.words) + 2
    scn.swap_after(back_to_back)
    for _ in range(10):
        scn.word(next(words))
    scn.wait_seen()
    scn.gap(2)

    result = scn.write(out)
    tags = result["tag"]
    for index in (before_gap, single, back_to_back):
        if tags[index] == tags[index + 1]:
            sys.exit(f"the model does not change bank after word {index}")
        print(f"swap on word {index}: words up to {index} use bank {tags[index]}, "
              f"word {index + 1} uses bank {tags[index + 1]}")

    keep = stim.unclipped_words(scn, result)
    rows = stim.conv_expect(scn, result, words=keep)
    stim.write_conv(out, rows)
    margin = stim.conv_margin(rows, result)
    print(f"{len(keep)} of {len(scn.words)} words unclipped, model error {margin:.3f} of the tolerance")
    if margin > 1.0 or not rows:
        sys.exit("the model itself misses the convolution check")


if __name__ == "__main__":
    main(sys.argv[1])
