#!/usr/bin/env python3
# =============================================================================
# channel.py : DP-16QAM optical channel and ADC stimulus
# =============================================================================
"""Channel generator for the receive equalizer testbenches.

The transmitted signal is periodic with a period of the drawn symbol block, so
dispersion and resampling are exact circular operations and the ADC stream
has no start-up transient. Laser phase noise and frequency offset are applied
at the receiver, where they act on both polarizations alike.

Sign conventions:
  * dispersion multiplies the field spectrum by exp(-j pi D lambda^2 f^2 / c),
    D in ps/nm, so the compensating filter is its conjugate;
  * Gray mapping per dimension: bits 00 -> -3, 01 -> -1, 11 -> +1, 10 -> +3;
    of the four bits of a symbol the first two give I, the last two Q;
  * the Jones matrix is [[c, -s e^-jphi], [s e^jphi, c]], c = cos theta,
    s = sin theta.
"""

import argparse
import json
import math
from pathlib import Path

import numpy as np

# -----------------------------------------------------------------------------
# Operating point
# -----------------------------------------------------------------------------
BAUD = 60e9
SPS = 8 / 7
SAMPLE_RATE = BAUD * SPS
WAVELENGTH = 1550e-9
LIGHT_SPEED = 299792458.0
W_ADC = 6
NLANE = 4
FINE_OVERSAMPLING = 16

GRAY_LEVELS = {(0, 0): -3, (0, 1): -1, (1, 1): 1, (1, 0): 3}


# -----------------------------------------------------------------------------
# Symbols
# -----------------------------------------------------------------------------
def random_bits(rng, count):
    """Bits for count symbols of both polarizations, shape (count, 2, 4)."""
    return rng.integers(0, 2, size=(count, 2, 4), dtype=np.int8)


def qam16_gray(bits):
    """Map (..., 4) bits to 16-QAM points with levels -3, -1, 1, 3."""
    level = np.zeros(bits.shape[:-1] + (2,), dtype=np.int8)
    for (b0, b1), value in GRAY_LEVELS.items():
        for dim in range(2):
            hit = (bits[..., 2 * dim] == b0) & (bits[..., 2 * dim + 1] == b1)
            level[..., dim][hit] = value
    return level[..., 0] + 1j * level[..., 1]


# -----------------------------------------------------------------------------
# Linear channel
# -----------------------------------------------------------------------------
def rrc_response(f_norm, rolloff):
    """Root-raised-cosine amplitude response, f_norm in cycles per symbol."""
    f = np.abs(f_norm)
    low = (1 - rolloff) / 2
    high = (1 + rolloff) / 2
    h = np.zeros_like(f)
    h[f <= low] = 1.0
    edge = (f > low) & (f < high)
    if rolloff > 0:
        h[edge] = np.sqrt(0.5 * (1 + np.cos(np.pi / rolloff * (f[edge] - low))))
    return h


def cd_response(f_hz, disp_psnm, wavelength=WAVELENGTH):
    """Chromatic dispersion response for an accumulated dispersion in ps/nm."""
    d = disp_psnm * 1e-12 / 1e-9
    return np.exp(-1j * np.pi * d * wavelength**2 * f_hz**2 / LIGHT_SPEED)


def jones(theta_deg, phi_deg):
    theta = np.deg2rad(theta_deg)
    phi = np.deg2rad(phi_deg)
    c, s = np.cos(theta), np.sin(theta)
    return np.array([[c, -s * np.exp(-1j * phi)], [s * np.exp(1j * phi), c]])


def shape_fine(symbols, rolloff, disp_psnm, oversampling=FINE_OVERSAMPLING):
    """Pulse-shaped, dispersed field of a periodic symbol block on a fine grid.

    symbols has shape (2, M). Returns shape (2, M * oversampling).
    """
    # Every image of a symbol-rate bin inside the pulse band is kept
    count = symbols.shape[1]
    bins = count * oversampling
    f_norm = np.fft.fftfreq(bins) * oversampling
    spectrum = np.fft.fft(symbols, axis=1)[:, np.arange(bins) % count]
    fine = spectrum * rrc_response(f_norm, rolloff) * cd_response(f_norm * BAUD, disp_psnm)
    return np.fft.ifft(fine, axis=1) * oversampling


def sample_periodic(fine, times, oversampling=FINE_OVERSAMPLING):
    """Cubic Lagrange interpolation of a periodic fine grid at times in symbols."""
    length = fine.shape[1]
    position = np.asarray(times) * oversampling
    base = np.floor(position).astype(np.int64)
    mu = position - base
    weights = (
        -mu * (mu - 1) * (mu - 2) / 6,
        (mu + 1) * (mu - 1) * (mu - 2) / 2,
        -(mu + 1) * mu * (mu - 2) / 2,
        (mu + 1) * mu * (mu - 1) / 6,
    )
    out = np.zeros((fine.shape[0], len(base)), dtype=complex)
    for offset, weight in zip(range(-1, 3), weights):
        out += fine[:, (base + offset) % length] * weight
    return out


# -----------------------------------------------------------------------------
# Receiver impairments
# -----------------------------------------------------------------------------
def carrier(count, cfo_hz, linewidth_hz, rng):
    """Frequency offset and Wiener phase noise, per sample."""
    t = np.arange(count) / SAMPLE_RATE
    phase = 2 * np.pi * cfo_hz * t
    if linewidth_hz > 0:
        step = np.sqrt(2 * np.pi * linewidth_hz / SAMPLE_RATE)
        phase = phase + np.cumsum(rng.normal(0.0, step, count))
    return np.exp(1j * phase)


def add_noise(samples, snr_db, rng):
    """AWGN for an Es/N0 of snr_db over the symbol-rate bandwidth."""
    if snr_db is None:
        return samples
    power = np.mean(np.abs(samples) ** 2, axis=1, keepdims=True)
    variance = power * SPS / 10 ** (snr_db / 10)
    noise = rng.normal(size=samples.shape) + 1j * rng.normal(size=samples.shape)
    return samples + noise * np.sqrt(variance / 2)


def quantize(lanes, backoff_db, bits=W_ADC):
    """Scale the lanes to an RMS of full scale less backoff_db, round and clip."""
    full_scale = 2 ** (bits - 1)
    rms = np.sqrt(np.mean(lanes**2))
    scale = full_scale * 10 ** (-backoff_db / 20) / rms if rms > 0 else 1.0
    codes = np.round(lanes * scale)
    return np.clip(codes, -full_scale, full_scale - 1).astype(np.int64), scale


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def generate(
    n=64,
    words=200,
    disp=0.0,
    seed=1,
    snr=None,
    cfo=0.0,
    linewidth=0.0,
    theta=0.0,
    phi=0.0,
    phase=0.0,
    ppm=0.0,
    rolloff=0.1,
    backoff=10.0,
    dc=(0, 0, 0, 0),
    iq_phase=0.0,
    skew=(0, 0, 0, 0),
):
    """Draw symbols and build the ADC words of one stimulus.

    Sample j of the stream (j = 0 the first sample of word 0) is taken at
    (j + phase) / SPS * (1 + ppm 1e-6) symbol periods, symbol k at time k.
    dc (codes), iq_phase (degrees, Q lanes lean toward I) and skew (whole
    samples of delay) are front-end impairments per lane XI, XQ, YI, YQ.
    """
    rng = np.random.default_rng(seed)
    p = n // 2
    samples = words * p
    margin = max(skew) + 1
    span = (samples + margin) / SPS * (1 + abs(ppm) * 1e-6)
    count = 2 * (int(math.ceil(span)) // 2 + 8)

    bits = random_bits(rng, count)
    tx = qam16_gray(bits).T
    field = jones(theta, phi) @ tx
    fine = shape_fine(field, rolloff, disp)

    times = (np.arange(samples + margin) - margin + phase) / SPS * (1 + ppm * 1e-6)
    rx = sample_periodic(fine, times)
    rx = rx * carrier(rx.shape[1], cfo, linewidth, rng)
    rx = add_noise(rx, snr, rng)

    # Lanes XI, XQ, YI, YQ with IQ phase error
    lean = np.deg2rad(iq_phase)
    lanes = np.empty((NLANE, rx.shape[1]))
    for pol in range(2):
        lanes[2 * pol] = rx[pol].real
        lanes[2 * pol + 1] = rx[pol].imag * np.cos(lean) + rx[pol].real * np.sin(lean)
    codes, scale = quantize(lanes, backoff)
    codes = codes + np.asarray(dc, dtype=np.int64)[:, None]
    codes = np.clip(codes, -(2 ** (W_ADC - 1)), 2 ** (W_ADC - 1) - 1)
    delayed = np.stack([codes[lane, margin - skew[lane]:margin - skew[lane] + samples]
                        for lane in range(NLANE)])

    return {
        "n": n,
        "p": p,
        "words": words,
        "bits": bits,
        "symbols": tx.T,
        "field": rx[:, margin:margin + samples],
        "codes": delayed,
        "scale": scale,
        "params": {
            "n": n, "words": words, "disp": disp, "seed": seed, "snr": snr,
            "cfo": cfo, "linewidth": linewidth, "theta": theta, "phi": phi,
            "phase": phase, "ppm": ppm, "rolloff": rolloff, "backoff": backoff,
            "dc": list(dc), "iq_phase": iq_phase, "skew": list(skew),
            "symbol_period": count, "scale": scale,
        },
    }


def pack_words(codes, p):
    """ADC words as integers: sample k of lane l at bits [6 * (P * l + k) +: 6]."""
    lanes, samples = codes.shape
    mask = (1 << W_ADC) - 1
    words = []
    for start in range(0, samples, p):
        value = 0
        for lane in range(lanes):
            for k in range(p):
                value |= (int(codes[lane, start + k]) & mask) << (W_ADC * (p * lane + k))
        words.append(value)
    return words


def write_outputs(out, result):
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    digits = NLANE * result["p"] * W_ADC // 4
    with open(out / "adc.hex", "w") as f:
        for word in pack_words(result["codes"], result["p"]):
            f.write(f"{word:0{digits}x}\n")
    with open(out / "symbols.txt", "w") as f:
        for sym in result["symbols"]:
            f.write(f"{int(sym[0].real)} {int(sym[0].imag)} {int(sym[1].real)} {int(sym[1].imag)}\n")
    with open(out / "bits.txt", "w") as f:
        for row in result["bits"]:
            f.write("".join(str(b) for b in row.reshape(-1)) + "\n")
    with open(out / "params.json", "w") as f:
        json.dump(result["params"], f, indent=2)
    np.savez(out / "channel.npz", codes=result["codes"], field=result["field"],
             symbols=result["symbols"], bits=result["bits"])


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main(argv=None):
    parser = argparse.ArgumentParser(description="DP-16QAM channel and ADC stimulus")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--n", type=int, default=64, help="FFT size; P = N / 2 samples a word")
    parser.add_argument("--words", type=int, default=200, help="ADC words")
    parser.add_argument("--disp", type=float, default=0.0, help="dispersion, ps/nm")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--snr", type=float, default=None, help="Es/N0 in dB; none for no noise")
    parser.add_argument("--cfo", type=float, default=0.0, help="carrier offset, Hz")
    parser.add_argument("--linewidth", type=float, default=0.0, help="combined laser linewidth, Hz")
    parser.add_argument("--theta", type=float, default=0.0, help="polarization rotation, degrees")
    parser.add_argument("--phi", type=float, default=0.0, help="polarization phase, degrees")
    parser.add_argument("--phase", type=float, default=0.0, help="sampling phase, samples")
    parser.add_argument("--ppm", type=float, default=0.0, help="sampling rate offset, ppm")
    parser.add_argument("--rolloff", type=float, default=0.1)
    parser.add_argument("--backoff", type=float, default=10.0, help="ADC RMS below full scale, dB")
    parser.add_argument("--dc", type=int, nargs=4, default=[0, 0, 0, 0], help="DC per lane, codes")
    parser.add_argument("--iq-phase", type=float, default=0.0, help="IQ phase error, degrees")
    parser.add_argument("--skew", type=int, nargs=4, default=[0, 0, 0, 0], help="lane delay, samples")
    args = parser.parse_args(argv)

    if any(s < 0 for s in args.skew):
        parser.error("skew must not be negative")
    result = generate(
        n=args.n, words=args.words, disp=args.disp, seed=args.seed, snr=args.snr,
        cfo=args.cfo, linewidth=args.linewidth, theta=args.theta, phi=args.phi,
        phase=args.phase, ppm=args.ppm, rolloff=args.rolloff, backoff=args.backoff,
        dc=tuple(args.dc), iq_phase=args.iq_phase, skew=tuple(args.skew),
    )
    write_outputs(args.out, result)


if __name__ == "__main__":
    main()
