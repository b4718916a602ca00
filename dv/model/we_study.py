#!/usr/bin/env python3
# =============================================================================
# we_study.py : CDC output SNR penalty against the output width
# =============================================================================

import os
import sys
import tempfile
from contextlib import redirect_stdout
from io import StringIO

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import channel  # noqa: E402
import ib_cdc_stim  # noqa: E402
import ib_model as model  # noqa: E402

WIDTHS = (8, 9, 10, 11, 12)
WORDS = {64: 200, 256: 60, 448: 40}
SKIP = 4


def penalties(n):
    """Penalty per output width, front end and bank as in the CDC SNR test."""
    with tempfile.TemporaryDirectory() as out, redirect_stdout(StringIO()):
        scn, result = ib_cdc_stim.snr_test(out, n=n, words=WORDS[n], skip=SKIP)
    b = scn.b
    count = len(scn.words)
    disp = 0.9 * b.cd_limit
    coef, _, _ = model.Generator(b).generate(int(round(disp)))
    coefs = np.broadcast_to(coef, (count,) + coef.shape)

    # Noise-free field at the front-end output scale, as the SNR test forms it
    args = dict(disp=disp, theta=30.0, phi=20.0, cfo=300e6, linewidth=100e3)
    clean = channel.generate(n=n, words=WORDS[n], seed=1, snr=None, **args)
    fe_rms = np.sqrt(np.mean(result["fe_re"][SKIP:].astype(float) ** 2))
    field = clean["field"].reshape(model.NPOL, count, b.p).transpose(1, 0, 2)
    field = field * fe_rms / np.sqrt(np.mean(field[SKIP:].real ** 2))

    rows = {}
    saved = model.WE
    try:
        for width in WIDTHS:
            model.WE = width
            ideal = model.cdc_run(b, field.real, field.imag, coefs, exact=True)
            exact = model.cdc_run(b, result["fe_re"], result["fe_im"], coefs, exact=True)
            fixed = model.cdc_run(b, result["fe_re"], result["fe_im"], coefs)
            worst = 0.0
            for pol in range(model.NPOL):
                ref = (ideal["out_re"] + 1j * ideal["out_im"])[SKIP:, pol].ravel()
                flt = (exact["out_re"] + 1j * exact["out_im"])[SKIP:, pol].ravel()
                fix = (fixed["out_re"] + 1j * fixed["out_im"])[SKIP:, pol].ravel()
                worst = max(worst, model.snr_db(flt, ref) - model.snr_db(fix, ref))
            rows[width] = (worst, int(fixed["sat"].sum()))
    finally:
        model.WE = saved
    return rows


def main():
    print(f"{'N':>4} {'WE':>3} {'penalty':>9} {'clipped':>8}")
    for n in (64, 256, 448):
        for width, (penalty, clipped) in penalties(n).items():
            print(f"{n:4d} {width:3d} {penalty:6.3f} dB {clipped:8d}")


if __name__ == "__main__":
    main()
