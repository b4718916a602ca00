#!/usr/bin/env python3
# =============================================================================
# gen.py : chip reset in mid-traffic, banks cleared
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import ib_cdc_stim as stim  # noqa: E402
import ib_model as model  # noqa: E402

N = 64
SEED = 19


def main(out):
    b = model.Build(n=N)
    codes, _ = stim.channel_words(b, 120, SEED, disp=-300, snr=20.0, theta=35.0)
    words = iter(codes)
    fe = dict(model.FeConfig().__dict__, agc_init=[0x800] * model.NLANE)
    scn = stim.Scenario(b)
    stim.standard_start(scn, model.cd_bank(b, -300), fe)
    for _ in range(20):
        scn.word(next(words))
    scn.load_bank(model.cd_bank(b, 150))
    scn.swap_after(len(scn.words) + 1)
    for _ in range(10):
        scn.word(next(words))
    scn.wait_seen()

    # Chip reset with words in flight: both banks clear, the tag returns to 0
    scn.reset(0, 0)
    for _ in range(2):
        scn.word(next(words))
    scn.gap(3)

    # Chip reset released, datapath still held: the banks read back zero
    scn.reset(0, 1)
    for pol, k in ((0, 0), (0, 9), (1, 33), (1, b.n - 1)):
        scn.readback(pol, k)

    # Datapath released with a word on the first clock; both banks are zero,
    # so the output is zero
    scn.reset(1, 1)
    for _ in range(10):
        scn.word(next(words))

    # Load and swap during traffic
    scn.load_bank(model.cd_bank(b, -300))
    swap = len(scn.words) + 1
    scn.swap_after(swap)
    for _ in range(25):
        scn.word(next(words))
    scn.wait_seen()
    scn.gap(2)

    result = scn.write(out)
    # Every word from the release to the swap sees the cleared banks
    after = [i for i, w in enumerate(scn.words) if w["segment"] == scn.words[-1]["segment"]]
    cleared = [i for i in after if i <= swap]
    zero = [i for i in cleared if not result["out_re"][i].any() and not result["out_im"][i].any()]
    print(f"{len(scn.words)} words accepted, {len(zero)} words of zero output after the chip reset")
    if not zero or zero != cleared:
        sys.exit("the model output is not zero after the chip reset")

    keep = stim.unclipped_words(scn, result)
    rows = stim.conv_expect(scn, result, words=keep)
    stim.write_conv(out, rows)
    margin = stim.conv_margin(rows, result)
    print(f"{len(keep)} unclipped words, model error {margin:.3f} of the tolerance")
    if margin > 1.0 or not rows:
        sys.exit("the model itself misses the convolution check")


if __name__ == "__main__":
    main(sys.argv[1])
