#!/usr/bin/env python3
# =============================================================================
# gen.py : full-scale codes on all lanes, clipping counted
# =============================================================================

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import ib_cdc_stim as stim  # noqa: E402
import ib_model as model  # noqa: E402

N = 64
SEED = 9


def full_scale_words(b, rng):
    p = b.p
    lanes = model.NLANE
    top, bottom = 2 ** (model.W_ADC - 1) - 1, -(2 ** (model.W_ADC - 1))
    words = []
    words += [np.full((lanes, p), bottom)] * 4
    words += [np.full((lanes, p), top)] * 4
    alternate = np.where(np.arange(p) % 2 == 0, top, bottom)
    words += [np.tile(alternate, (lanes, 1))] * 4
    words += [np.tile(np.where(np.arange(p) % 2 == 0, bottom, top), (lanes, 1))] * 2
    for _ in range(10):
        words.append(np.where(rng.integers(0, 2, (lanes, p)) == 1, top, bottom))
    return [np.asarray(w, dtype=np.int64) for w in words]


def main(out):
    b = model.Build(n=N)
    rng = np.random.default_rng(SEED)
    scn = stim.Scenario(b)

    # Unit gain, so the front end passes full scale unclipped
    stim.standard_start(scn, model.delay_bank(b))
    for w in full_scale_words(b, rng):
        scn.word(w)
        scn.gap(int(rng.integers(0, 2)))

    # Gain 2 in the front end and a dispersive bank: every stage clips
    scn.gap(2 * model.LAT_CDC_LIMIT)
    scn.reset(0, 1)
    scn.set_fe(agc_init=[0x2000] * model.NLANE)
    scn.load_bank(model.cd_bank(b, b.cd_limit, scale=1.0))
    scn.swap_now()
    scn.wait_seen(1)
    scn.reset(1, 1)
    for w in full_scale_words(b, rng):
        scn.word(w)
    scn.gap(3)

    result = scn.write(out)
    fe = int(result["fe_sat"].sum())
    stages = result["sat"].sum(axis=0)
    print("clipped components: front end", fe, "fft, cmul, ifft, ifo", stages.tolist())
    for name, count in zip(("front end", "fft", "ifft", "output"), (fe, stages[0], stages[2], stages[3])):
        if count == 0:
            sys.exit(f"the stimulus does not clip in the {name} stage")


if __name__ == "__main__":
    main(sys.argv[1])
