#!/usr/bin/env python3
"""Tap and output rounding of a beam, relative to the beam's signal.

The integer taps of the bit-exact model are compared with the same Farrow polynomial
evaluated in floating point and scaled by the weight, and the rounded beam sample with
the exact sum, both on the same 16-bit input. Case "steered" is one band-limited signal
at -20 dBFS on every channel, advanced by the channel's delay, with positive weights
summing to one. Case "independent" has an independent signal at -20 dBFS on every
channel and weights of 1/16.
"""
import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv" / "bf" / "model"))

import bf_model  # noqa: E402

RATE = 96000.0
BAND = (16000.0, 32000.0)
CHANNELS = 16
TAPS = 16
LENGTH = 4096
# rms of a full-scale sine, 20 dB down
LEVEL = 32768.0 / np.sqrt(2.0) * 10.0 ** (-20.0 / 20.0)


def band_noise(rng, advance):
    """Band-limited periodic noise of rms LEVEL, advanced by the given delays (samples)."""
    freq = np.fft.rfftfreq(LENGTH, 1.0 / RATE)
    inside = (freq >= BAND[0]) & (freq <= BAND[1])
    spectrum = np.zeros(freq.size, dtype=complex)
    spectrum[inside] = rng.normal(size=inside.sum()) + 1j * rng.normal(size=inside.sum())
    base = np.fft.irfft(spectrum, LENGTH)
    scale = LEVEL / np.sqrt(np.mean(base ** 2))
    shift = np.exp(2j * np.pi * freq[None, :] * np.asarray(advance)[:, None] / RATE)
    return np.fft.irfft(spectrum[None, :] * shift, LENGTH) * scale


def float_taps(delay, weight):
    order, frac, coef = bf_model.farrow_table()
    mu = (delay & 0xFF) / 256.0
    poly = sum(coef[:, p] / 2.0 ** frac * mu ** p for p in range(order + 1))
    return poly * weight


def beam(x, taps, shifts):
    total = np.zeros(LENGTH)
    for c in range(CHANNELS):
        for j in range(TAPS):
            total = total + taps[c][j] * np.roll(x[c], shifts[c] + j)
    return total


def steering(rng, case):
    delays = rng.integers(0, bf_model.DELAY_MAX + 1, CHANNELS)
    if case == "steered":
        share = rng.uniform(0.1, 1.0, CHANNELS)
        weights = np.clip(np.round(share / share.sum() * 32768), 1, 32767).astype(np.int64)
        x = band_noise(rng, delays / 256.0 * np.ones(1))
    else:
        weights = np.full(CHANNELS, 0x0800, dtype=np.int64)
        x = np.array([band_noise(rng, [0.0])[0] for _ in range(CHANNELS)])
    x = np.clip(np.round(x), -32768, 32767).astype(np.int64)
    shifts = [int(d) >> 8 for d in delays]
    exact = [bf_model.taps(d, w, True) for d, w in zip(delays, weights)]
    ideal = [float_taps(int(d), int(w)) for d, w in zip(delays, weights)]
    total = beam(x, exact, shifts)
    reference = beam(x, ideal, shifts) / 2.0 ** 15
    rounded = (total.astype(np.int64) + (1 << 14)) >> 15
    power = np.mean(reference ** 2)
    tap_error = np.mean((total / 2.0 ** 15 - reference) ** 2)
    out_error = np.mean((rounded - total / 2.0 ** 15) ** 2)
    both = np.mean((rounded - reference) ** 2)
    return tap_error / power, out_error / power, both / power


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--steerings", type=int, default=50)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    for case in ("steered", "independent"):
        ratios = np.array([steering(rng, case) for _ in range(args.steerings)])
        mean = 10.0 * np.log10(ratios.mean(axis=0))
        worst = 10.0 * np.log10(ratios.max(axis=0))
        print(f"{case:12s} tap {mean[0]:6.1f} dB (worst {worst[0]:6.1f}), output {mean[1]:6.1f} dB "
              f"(worst {worst[1]:6.1f}), together {mean[2]:6.1f} dB (worst {worst[2]:6.1f})")


if __name__ == "__main__":
    main()
