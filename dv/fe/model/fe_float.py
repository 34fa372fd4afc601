"""Floating-point model of the front end's algorithm, for comparison with the bit-exact model."""

from dataclasses import dataclass

import numpy as np

import fe_model as fm

GAIN = float(np.prod([np.sqrt(1.0 + 2.0 ** (-2 * i)) for i in range(fm.CORDIC_ITERS)]))


def ddc(samples, carrier=fm.Settings().carrier):
    samples = np.asarray(samples, dtype=np.float64)
    coef = fm.tables()["filter_coef"] / 2.0**16
    phase = 2 * np.pi * (carrier / 2**32) * np.arange(samples.size)
    mixed = samples * np.exp(-1j * phase)
    filtered = np.convolve(mixed, coef)[:samples.size]
    return filtered[3::4]


def correlate(baseband, replica):
    replica = np.asarray(replica, dtype=np.complex128)
    length = replica.size
    corr = np.correlate(baseband, replica, mode="valid")
    power = np.concatenate([[0.0], np.cumsum(np.abs(baseband) ** 2)])
    energy = power[length:] - power[:-length]
    reference = float(np.sum(np.abs(replica) ** 2))
    metric = np.abs(corr) ** 2
    normalized = metric / np.maximum(reference * energy, 1e-300)
    return corr, energy, metric, normalized


@dataclass
class FloatRecord:
    format_class: int
    first_time: int
    second_time: int
    first_refined: float
    second_refined: float
    step: float
    scale: float
    start: float
    rot: float
    length: int
    metric_first: float
    metric_second: float
    energy_first: float
    made_at: int = 0


class FloatSync(fm.Sync):
    def fraction(self, arrival):
        return peak_fraction(complex(*arrival.before), complex(*arrival.at), complex(*arrival.after))

    def above_ratio(self, metric, metric_max, settings):
        return metric >= (settings.ref_ratio & 0xFFFF) / 2.0**16 * metric_max

    def make_record(self, first, second, format_class, settings, count):
        spacing = settings.format_d[format_class]
        first_refined = first.time + first.fraction
        second_refined = first.time + fm.sdiff32(second.time, first.time) + second.fraction
        delta = second_refined - first_refined
        step = delta / spacing
        scale = spacing / delta - 1
        k = fm.wrap(settings.replica_k & 0xFFFF, 16)
        start = first_refined + settings.format_l[format_class] * step + k * scale
        rot = (settings.carrier / 2**32) * 4 * (step - 1)
        return FloatRecord(format_class, first.time, second.time, first_refined, second_refined, step, scale,
                           start, rot, settings.format_n[format_class], first.metric, second.metric,
                           first.energy, count)


def grid_vertex(before, at, after):
    coef = np.array(fm.tables()["half_coef"]) / 2.0**15
    values = np.array([before, at, after])
    early = np.dot(coef[::-1], values)
    late = np.dot(coef, values)
    grid = np.abs([before, early, at, late, after])
    centre = fm.grid_centre(grid)
    left, middle, right = grid[centre + 1:centre + 4]
    q = 2 * (2 * middle - left - right)
    if q > 0:
        offset = float(np.clip((right - left) / q, -0.5, 0.5))
    else:
        offset = 0.0 if centre == 0 else 0.5 * float(np.sign(right - left))
    return 0.5 * (centre + offset)


def correct(vertex):
    table = fm.tables()
    step = table["correction"][int(abs(vertex) * 2 ** (16 - table["correction_shift"]))] / 2.0**16
    return vertex + step if vertex >= 0 else vertex - step


def peak_fraction(before, at, after):
    return correct(grid_vertex(before, at, after))


def farrow(baseband, positions):
    table = fm.tables()
    taps = table["farrow_taps"]
    coef = table["farrow_coef"] * GAIN / 2.0**14
    base = np.floor(positions).astype(np.int64)
    fraction = positions - base
    window = baseband[base[:, None] + np.arange(taps)[None, :] - taps // 2 + 1]
    terms = window @ coef.T
    value = terms[:, -1]
    for m in range(coef.shape[0] - 2, -1, -1):
        value = terms[:, m] + value * fraction
    return value


def ideal_interpolation(baseband, positions, half=64):
    base = np.floor(positions).astype(np.int64)
    offsets = np.arange(-half + 1, half + 1)
    index = base[:, None] + offsets[None, :]
    distance = positions[:, None] - index
    weight = np.sinc(distance) * np.kaiser(2 * half, 8.0)[None, :]
    return np.sum(baseband[index] * weight, axis=1)


def output(record, baseband, ideal=False):
    positions = record.start + np.arange(record.length) * record.step
    values = ideal_interpolation(baseband, positions) if ideal else farrow(baseband, positions)
    return values * np.exp(2j * np.pi * record.rot * np.arange(record.length))


class FloatChain:
    def __init__(self, replica, settings=None, replica_k=None):
        self.replica = np.asarray(replica, dtype=np.complex128)
        self.settings = settings.copy() if settings is not None else fm.Settings()
        if replica_k is not None:
            self.settings.replica_k = replica_k & 0xFFFF

    def run(self, samples):
        baseband = ddc(samples, self.settings.carrier)
        corr, energy, metric, normalized = correlate(baseband, self.replica)
        above = normalized >= self.settings.threshold / 2.0**16
        length = self.replica.size
        counts = np.arange(length - 1, baseband.size, dtype=np.int64)
        sync = FloatSync(self.settings)
        sync.start()
        events = sync.feed_block(counts, corr.real, corr.imag, metric, energy, above)
        self.baseband = baseband
        return [e.payload for e in events if e.kind == "record"], events
