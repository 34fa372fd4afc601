"""Floating-point models of a beam: the ideal true-time-delay beam and the float Farrow taps."""

import numpy as np

import bf_model as bm


# exact fractional delay

def fft_delay(x, delay):
    """Delay a periodic sequence (last axis) by delay samples, exactly for its band-limited interpolation."""
    x = np.asarray(x, dtype=np.float64)
    n = x.shape[-1]
    spectrum = np.fft.rfft(x, axis=-1)
    frequency = np.fft.rfftfreq(n)
    delay = np.asarray(delay, dtype=np.float64)[..., None]
    shift = np.exp(-2j * np.pi * frequency * delay)
    if n % 2 == 0:
        # the Nyquist bin of a real sequence has no defined phase, so it is delayed as a cosine
        shift[..., -1] = np.cos(np.pi * delay[..., 0])
    return np.fft.irfft(spectrum * shift, n=n, axis=-1)


def sinc_delay(x, delay, half=1024, beta=12.0):
    """Delay a finite sequence by delay samples with a long Kaiser-windowed sinc, zero outside it."""
    x = np.asarray(x, dtype=np.float64)
    whole = int(np.floor(delay))
    fraction = delay - whole
    index = np.arange(-half, half + 1)
    kernel = np.sinc(index - fraction) * np.kaiser(2 * half + 1, beta)
    full = np.convolve(x, kernel)
    position = np.arange(x.size) + half - whole
    inside = (position >= 0) & (position < full.size)
    out = np.zeros_like(x)
    out[inside] = full[position[inside]]
    return out


def ideal_beam(x, delays, weights):
    """Ideal beam of periodic channels x (16, N): channel c delayed by 7 + delays[c] / 256 samples.

    delays in 1/256 sample, weights as real gains.
    """
    x = np.asarray(x, dtype=np.float64)
    total = np.asarray(delays, dtype=np.float64) / 256.0 + bm.BULK
    delayed = fft_delay(x, total)
    return np.asarray(weights, dtype=np.float64) @ delayed


# float Farrow

def float_taps(delay, weight):
    """Taps of one pair from the Farrow table evaluated in floating point, weight as a real gain."""
    order, frac, coef = bm.farrow_table()
    mu = (int(delay) % 256) / 256.0
    powers = mu ** np.arange(order + 1)
    return (coef / float(1 << frac)) @ powers * float(weight)


def float_beam(x, delays, weights):
    """Beam of periodic channels x (16, N) with float Farrow taps and exact float sums."""
    x = np.asarray(x, dtype=np.float64)
    frames = x.shape[1]
    y = np.zeros(frames)
    for c in range(bm.CHANNELS):
        m = int(delays[c]) // 256
        h = float_taps(delays[c], weights[c])
        for j in range(bm.TAPS):
            y += h[j] * np.roll(x[c], m + j)
    return y

