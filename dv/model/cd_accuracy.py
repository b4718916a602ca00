#!/usr/bin/env python3
# =============================================================================
# cd_accuracy.py : generated bank wrap and penalty at each build
# =============================================================================

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "tests", "cdest_common"))

from cdest_model import Build  # noqa: E402

FS = 60e9 * 8 / 7
LAMBDA = 1550e-9
C = 299792458.0
SPREAD = 1e-3 * LAMBDA**2 * FS**2 / C   # samples per ps/nm
SNR_LINK = 17.0


# -----------------------------------------------------------------------------
# Test signal
# -----------------------------------------------------------------------------
def rrc_signal(nsym, beta=0.1, seed=1):
    rng = np.random.default_rng(seed)
    sym = (rng.integers(0, 4, nsym) * 2 - 3) + 1j * (rng.integers(0, 4, nsym) * 2 - 3)
    nsamp = nsym * 8 // 7
    freq = np.fft.fftfreq(nsamp, d=7 / 8)
    mag = np.abs(freq)
    shape = np.zeros(nsamp)
    f1 = (1 - beta) / 2
    f2 = (1 + beta) / 2
    shape[mag <= f1] = 1.0
    edge = (mag > f1) & (mag < f2)
    shape[edge] = np.sqrt(0.5 * (1 + np.cos(np.pi / beta * (mag[edge] - f1))))
    index = np.round(freq * nsym).astype(int) % nsym
    return np.fft.ifft(np.fft.fft(sym)[index] * shape)


# -----------------------------------------------------------------------------
# Overlap-save in double precision
# -----------------------------------------------------------------------------
def overlap_save(x, bank):
    n = len(bank)
    p = n // 2
    blocks = len(x) // p
    padded = np.r_[np.zeros(p, complex), x]
    y = np.zeros(blocks * p, complex)
    for b in range(blocks):
        block = padded[b * p:b * p + n]
        y[b * p:(b + 1) * p] = np.fft.ifft(np.fft.fft(block) * bank)[p:]
    return y


def snr_db(n, disp, bank, x):
    freq = np.fft.fftfreq(len(x))
    dispersed = np.fft.ifft(np.fft.fft(x) * np.exp(-1j * np.pi * SPREAD * disp * freq**2))
    y = overlap_save(dispersed, bank)
    ref = np.r_[np.zeros(n // 4, complex), x][:len(y)]
    skip = n
    err = y[skip:] - ref[skip:]
    return 10 * np.log10(np.sum(abs(ref[skip:])**2) / np.sum(abs(err)**2))


def wrap_db(bank):
    taps = np.fft.ifft(bank)
    outside = np.sum(abs(taps[len(bank) // 2 + 1:])**2)
    return 10 * np.log10(outside / np.sum(abs(taps)**2))


def phasor_bank(n, disp, wf):
    # Unit phasors with quadratic phase in every bin, rounded to WF bits
    freq = np.fft.fftfreq(n)
    bank = np.exp(1j * np.pi * SPREAD * disp * freq**2) * (-1j)**np.arange(n)
    full = (1 << (wf - 1)) - 1
    return (np.round(bank.real * full) + 1j * np.round(bank.imag * full)) / full


def penalty_db(snr):
    return 10 * np.log10(1 + 10**((SNR_LINK - snr) / 10))


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def main():
    x = rrc_signal(7 * 2**12)
    wf = 6
    print(f"{'N':>4} {'D':>6} {'wrap':>9} {'SNR':>8} {'penalty':>8} {'phasor wrap':>12}")
    for n in (64, 256, 448):
        limit = Build(n, wf).limit
        for disp in (limit * 4 // 5, limit, limit * 5 // 4):
            # past the build's limit the bank is built unclamped, to show the wrap
            re, im, _, _, _ = Build(n, wf, max(limit, disp)).generate(disp, 0)
            bank = (np.asarray(re) + 1j * np.asarray(im)).astype(complex)
            bank /= (1 << (wf - 1)) - 1
            snr = snr_db(n, disp, bank, x)
            phasor = wrap_db(phasor_bank(n, disp, wf))
            print(f"{n:4d} {disp:6d} {wrap_db(bank):7.1f} dB {snr:5.1f} dB {penalty_db(snr):5.2f} dB {phasor:9.1f} dB")


if __name__ == "__main__":
    main()
