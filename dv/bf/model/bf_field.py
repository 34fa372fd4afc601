"""Acoustic field on the line array: band-limited signals, plane waves, element noise, quantization."""

import numpy as np

import bf_float as bfl
import bf_model as bm

RATE = 96000.0
SOUND_SPEED = 1500.0
SPACING = 0.0234
ELEMENTS = 16
BAND_LOW = 16000.0
BAND_HIGH = 32000.0
FULL_SCALE = 32767.0
SINE_RMS = FULL_SCALE / np.sqrt(2.0)


def dbfs_rms(level_db):
    """rms of a signal at level_db, 0 dBFS being a full-scale sine."""
    return SINE_RMS * 10 ** (level_db / 20.0)


def band_bins(frames, low=BAND_LOW, high=BAND_HIGH):
    frequency = np.fft.rfftfreq(frames, 1.0 / RATE)
    return (frequency >= low) & (frequency <= high)


def band_signal(frames, rms, rng, count=None):
    """Periodic Gaussian signal limited to 16 to 32 kHz with the given rms, shape (count, frames) or (frames,)."""
    shape = (frames // 2 + 1,) if count is None else (count, frames // 2 + 1)
    inside = band_bins(frames)
    spectrum = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) * inside
    x = np.fft.irfft(spectrum, n=frames, axis=-1)
    return x * (rms / np.sqrt(np.mean(x ** 2, axis=-1, keepdims=True)))


def band_power(x):
    """Mean power of a periodic sequence inside 16 to 32 kHz."""
    x = np.asarray(x, dtype=np.float64)
    frames = x.shape[-1]
    spectrum = np.fft.rfft(x, axis=-1)
    weight = np.full(frames // 2 + 1, 2.0)
    weight[0] = 1.0
    if frames % 2 == 0:
        weight[-1] = 1.0
    inside = band_bins(frames)
    return np.sum(weight * inside * np.abs(spectrum) ** 2, axis=-1) / frames ** 2


def quantize(x):
    return np.clip(np.round(x), -FULL_SCALE - 1, FULL_SCALE).astype(np.int64)


# geometry

def arrival_delays(bearing_deg, elements=ELEMENTS):
    """Arrival time of a plane wave at each element relative to element 0, in samples.

    The bearing is measured from broadside, positive towards the higher elements' far end, so a
    positive bearing reaches element 0 last.
    """
    position = np.arange(elements) * SPACING
    return -position * np.sin(np.radians(bearing_deg)) / SOUND_SPEED * RATE


def steering(bearing_deg, weights=None, elements=ELEMENTS):
    """STEER delays (1/256 sample, the smallest zero) and Q1.15 weights that point a beam at a bearing."""
    arrival = arrival_delays(bearing_deg, elements)
    delay = np.round((np.max(arrival) - arrival) * 256).astype(np.int64)
    delay -= delay.min()
    if weights is None:
        weights = np.full(elements, 1.0 / elements)
    code = np.clip(np.round(np.asarray(weights) * 32768), -32768, 32767).astype(np.int64)
    return delay, code


def steering_entries(bearing_deg, weights=None):
    """STEER register values of one beam for a bearing."""
    delay, code = steering(bearing_deg, weights)
    return [bm.steer_value(d, w) for d, w in zip(delay, code)]


def plane_wave(signal, bearing_deg, elements=ELEMENTS):
    """Periodic signal arriving from a bearing, exact fractional delays per element: (elements, N)."""
    arrival = arrival_delays(bearing_deg, elements)
    return bfl.fft_delay(np.broadcast_to(signal, (elements, np.size(signal))), arrival - arrival.min())


def field(frames, bearings, levels_db, snr_db, rng, dead=(), noise_db=None):
    """Plane waves from several bearings plus independent in-band noise per element, quantized.

    levels_db are the signal levels in dBFS; the noise level is set by snr_db against the first
    signal's in-band power, or given directly by noise_db. Returns (quantized (16, N), parts).
    """
    signals = [band_signal(frames, dbfs_rms(level), rng) for level in levels_db]
    waves = [plane_wave(s, b) for s, b in zip(signals, bearings)]
    clean = np.sum(waves, axis=0) if waves else np.zeros((ELEMENTS, frames))
    if noise_db is not None:
        noise_rms = dbfs_rms(noise_db)
    elif snr_db is not None and signals:
        noise_rms = np.sqrt(np.mean(signals[0] ** 2) / 10 ** (snr_db / 10.0))
    else:
        noise_rms = 0.0
    noise = band_signal(frames, noise_rms, rng, count=ELEMENTS) if noise_rms > 0 else np.zeros_like(clean)
    total = clean + noise
    for element in dead:
        total[element] = 0.0
    return quantize(total), {"signals": signals, "waves": waves, "noise": noise}
