#!/usr/bin/env python3
# =============================================================================
# gen.py : latency at full duty, 256 points
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import ib_cdc_stim as stim  # noqa: E402
import ib_model as model  # noqa: E402

N = 256
WORDS = 120


def main(out):
    b = model.Build(n=N)
    codes, _ = stim.channel_words(b, WORDS, N, disp=0.5 * b.cd_limit, snr=20.0)
    fe = dict(model.FeConfig().__dict__, agc_init=[0x800] * model.NLANE)
    scn = stim.Scenario(b)
    stim.standard_start(scn, model.delay_bank(b), fe)
    stim.write_codes(Path(out) / "adc.hex", codes, b.p)
    scn.play("adc.hex", codes, "none")
    scn.gap(2)
    result = scn.write(out)
    keep = stim.unclipped_words(scn, result)
    rows = stim.conv_expect(scn, result, words=keep, rounding=3.0)
    stim.write_conv(out, rows)
    margin = stim.conv_margin(rows, result)
    print(f"{len(keep)} of {WORDS} words unclipped, model error {margin:.3f} of the tolerance")
    if margin > 1.0 or not rows:
        sys.exit("the model itself misses the convolution check")


if __name__ == "__main__":
    main(sys.argv[1])
