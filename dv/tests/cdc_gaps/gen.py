#!/usr/bin/env python3
# =============================================================================
# gen.py : one stream through every gap pattern, delay response
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import ib_cdc_stim as stim  # noqa: E402
import ib_model as model  # noqa: E402

N = 64
WORDS = 40
SEED = 21

# Gap patterns of the ADC source, one file of the stream each
PATTERNS = (
    ("none",),
    ("periodic", 22, 23),
    ("random", 7, 957000),
    ("burst", 37, 19),
    ("list", 5),
)


def main(out):
    b = model.Build(n=N)
    codes, _ = stim.channel_words(b, WORDS * len(PATTERNS), SEED, disp=400, snr=20.0,
                                  theta=25.0, dc=(1, -2, 0, 1), iq_phase=3.0)
    scn = stim.Scenario(b)
    fe = dict(model.FeConfig.adaptive(target=0x2000).__dict__, agc_init=[0x800] * 4)
    stim.standard_start(scn, model.delay_bank(b), fe)
    for i, pattern in enumerate(PATTERNS):
        chunk = codes[i * WORDS:(i + 1) * WORDS]
        name = f"adc_{pattern[0]}.hex"
        stim.write_codes(Path(out) / name, chunk, b.p)
        scn.play(name, chunk, *pattern)
        scn.gap(3)
    result = scn.write(out)

    # A pure delay of N/4 has no taps past N - P, so only rounding is allowed
    # Words with a clipped component anywhere in their block are left to the
    # bit-exact check
    keep = stim.unclipped_words(scn, result)
    rows = stim.conv_expect(scn, result, words=keep, rounding=3.0)
    stim.write_conv(out, rows)
    print(f"{len(keep)} of {len(scn.words)} words unclipped")
    if len(keep) < len(scn.words) // 2:
        sys.exit("too few unclipped words for the convolution check")
    margin = stim.conv_margin(rows, result)
    print(f"model error {margin:.3f} of the tolerance")
    if margin > 1.0:
        sys.exit("the model itself misses the convolution check")


if __name__ == "__main__":
    main(sys.argv[1])
