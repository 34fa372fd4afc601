"""Bit-exact transaction-level model of the Doppler front end."""

import functools
import importlib.util
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]

MASK32 = (1 << 32) - 1
MASK48 = (1 << 48) - 1
MASK62 = (1 << 62) - 1
CORDIC_ITERS = 16
DIVIDER_ONES = (1 << 60) - 1
HISTORY_DEPTH = 8
CANDIDATES = 8
QUEUE_DEPTH = 2
RING_SIZE = 8192
RING_MARGIN = 32
RING_LIMIT = RING_SIZE - RING_MARGIN
FILL_MAX = 8192
REPLICA_SIZE = 1024
CLASSES = 8
HEADER_BEATS = 8
MARKER = 0xF5
USER_START = 1
USER_ABORT = 2
COUNTER_MAX = 0xFFFF

CAUSES = ("SYNC", "UNPAIRED", "BUSY", "CUT", "OVERRUN")


@functools.lru_cache(maxsize=1)
def tables():
    spec = importlib.util.spec_from_file_location("fe_design", ROOT / "scripts" / "fe_design.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    table = module.tables()
    coef = np.array(table["farrow_coef"], dtype=np.int64)
    assert coef.shape == (table["farrow_order"] + 1, table["farrow_taps"])
    return {
        "cordic_atan": [int(v) for v in table["cordic_atan"]],
        "filter_coef": np.array(table["filter_coef"], dtype=np.int64),
        "farrow_taps": int(table["farrow_taps"]),
        "farrow_order": int(table["farrow_order"]),
        "farrow_coef": coef,
        "half_coef": [int(v) for v in table["half_coef"]],
        "correction_shift": int(table["correction_shift"]),
        "correction": [int(v) for v in table["correction"]],
    }


# integer helpers

def wrap(value, bits):
    half = 1 << (bits - 1)
    return ((value + half) & ((1 << bits) - 1)) - half


def sat(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    if isinstance(value, np.ndarray):
        return np.clip(value, low, high)
    return min(max(value, low), high)


def sdiff32(a, b):
    # modular difference of two sample counts, read as signed
    return wrap((a - b) & MASK32, 32)


def _scalar_out(arrays, scalar):
    if scalar:
        return tuple(int(v[0]) for v in arrays)
    return arrays


# cordic

def cordic_rotate(x, y, z, width=18):
    scalar = np.ndim(x) == 0 and np.ndim(y) == 0 and np.ndim(z) == 0
    x = np.array(x, dtype=np.int64, ndmin=1)
    y = np.array(y, dtype=np.int64, ndmin=1)
    z = np.array(z, dtype=np.int64, ndmin=1) & MASK32
    x, y, z = np.broadcast_arrays(x, y, z)
    bits = width + 2
    atan = tables()["cordic_atan"]

    # fold the left half plane
    quadrant = (z >> 30) & 3
    flip = (quadrant == 1) | (quadrant == 2)
    x = wrap(np.where(flip, -x, x), bits)
    y = wrap(np.where(flip, -y, y), bits)
    z = wrap(np.where(flip, z - (1 << 31), z) & MASK32, 32)

    for i in range(CORDIC_ITERS):
        negative = z < 0
        dx = y >> i
        dy = x >> i
        x, y = (
            wrap(np.where(negative, x + dx, x - dx), bits),
            wrap(np.where(negative, y - dy, y + dy), bits),
        )
        z = wrap(np.where(negative, z + atan[i], z - atan[i]), 32)
    return _scalar_out((x, y), scalar)


def cordic_vector(x, y, width=18):
    scalar = np.ndim(x) == 0 and np.ndim(y) == 0
    x = np.array(x, dtype=np.int64, ndmin=1)
    y = np.array(y, dtype=np.int64, ndmin=1)
    x, y = np.broadcast_arrays(x, y)
    bits = width + 2

    flip = x < 0
    x = wrap(np.where(flip, -x, x), bits)
    y = wrap(np.where(flip, -y, y), bits)

    for i in range(CORDIC_ITERS):
        negative = y < 0
        dx = y >> i
        dy = x >> i
        x, y = (
            wrap(np.where(negative, x - dx, x + dx), bits),
            wrap(np.where(negative, y + dy, y - dy), bits),
        )
    if scalar:
        return int(x[0])
    return x


def divide(numerator, divisor):
    assert 0 <= numerator < (1 << 60), numerator
    assert 0 <= divisor < (1 << 32), divisor
    if divisor == 0:
        return DIVIDER_ONES
    return numerator // divisor


# down-conversion

class Ddc:
    def __init__(self):
        self.reset()

    def reset(self):
        taps = tables()["filter_coef"].size
        self.phase = 0
        self.lines = [np.zeros(taps - 1, dtype=np.int64), np.zeros(taps - 1, dtype=np.int64)]
        self.index = 0
        self.next_count = 0

    def load_count(self, value):
        self.next_count = value & MASK32

    def mix(self, samples, carrier):
        samples = np.asarray(samples, dtype=np.int64)
        carrier &= MASK32
        phases = (self.phase + carrier * np.arange(samples.size, dtype=np.int64)) & MASK32
        self.phase = (self.phase + carrier * samples.size) & MASK32
        vi, vq = cordic_rotate(4 * samples, np.zeros_like(samples), (-phases) & MASK32, 18)
        return (vi + 4) >> 3, (vq + 4) >> 3

    def process(self, samples, carrier):
        samples = np.asarray(samples, dtype=np.int64)
        empty = np.zeros(0, dtype=np.int64)
        self.made_by = empty
        if samples.size == 0:
            return empty, empty, empty
        coef = tables()["filter_coef"]
        mixed = self.mix(samples, carrier)
        keep = np.flatnonzero((self.index + np.arange(samples.size)) % 4 == 3)
        self.made_by = keep
        rails = []
        for rail, side in zip(mixed, (0, 1)):
            full = np.concatenate([self.lines[side], rail])
            acc = np.convolve(full, coef, mode="valid")[keep]
            rails.append(sat((acc + (1 << 14)) >> 15, 16))
            self.lines[side] = full[1 - coef.size:].copy()
        self.index += samples.size
        counts = (self.next_count + np.arange(keep.size, dtype=np.int64)) & MASK32
        self.next_count = (self.next_count + keep.size) & MASK32
        return rails[0], rails[1], counts


# converter stream cycles

FIFO_DEPTH = 4
DDC_BUSY = 18
DDC_COMPLETE = 72
RING_OFFER = 73
SLOT_FRAME = 4
WRITE_SLOT = 1
LOAD_DELAY = 1


def ring_accept(offer, count):
    # an odd count waits for the ring's write slot, cycles counted from the first after reset
    if count & 1:
        return offer + (WRITE_SLOT - offer) % SLOT_FRAME
    return offer


def sample_cycles(taken, count):
    """Completion and acceptance cycles of the sample whose last beat the ddc takes in cycle
    taken, with STATUS bit 0 clear."""
    return taken + DDC_COMPLETE, ring_accept(taken + RING_OFFER, count)


def keeps_old_count(load, taken):
    """Whether a SAMPLE_COUNT load acting in cycle load leaves that sample in the old numbering.
    Such a sample is still written to the ring but FILL does not count it."""
    return load >= taken + DDC_COMPLETE


def fill_at(read, samples, load=None):
    """FILL for a read with its access phase in cycle read. samples holds (taken, count) of each
    sample since reset, with the count it carries, and load is the cycle of the last load."""
    fill = 0
    for taken, count in samples:
        if ring_accept(taken + RING_OFFER, count) >= read:
            continue
        if load is not None and keeps_old_count(load, taken):
            continue
        fill += 1
    return min(fill, FILL_MAX)


# correlation

def replica_energy(replica_i, replica_q):
    replica_i = np.asarray(replica_i, dtype=np.int64)
    replica_q = np.asarray(replica_q, dtype=np.int64)
    return int(np.sum(replica_i * replica_i + replica_q * replica_q))


def _correlate(samples, replica):
    # every partial sum is an integer below 2^53, so the float sums are exact
    out = np.correlate(samples.astype(np.float64), replica.astype(np.float64), mode="valid")
    return np.rint(out).astype(np.int64)


def correlate(samples_i, samples_q, replica_i, replica_q):
    xi = np.asarray(samples_i, dtype=np.int64)
    xq = np.asarray(samples_q, dtype=np.int64)
    ri = np.asarray(replica_i, dtype=np.int64)
    rq = np.asarray(replica_q, dtype=np.int64)
    length = ri.size
    corr_i = _correlate(xi, ri) + _correlate(xq, rq)
    corr_q = _correlate(xq, ri) - _correlate(xi, rq)
    power = np.concatenate([[0], np.cumsum(xi * xi + xq * xq)])
    energy = power[length:] - power[:-length]
    return corr_i, corr_q, energy


def correlation_output(corr_i, corr_q):
    big_i = sat((np.asarray(corr_i, dtype=np.int64) + (1 << 15)) >> 16, 18)
    big_q = sat((np.asarray(corr_q, dtype=np.int64) + (1 << 15)) >> 16, 18)
    return big_i, big_q, big_i * big_i + big_q * big_q


def threshold_level(energy, reference_energy):
    # floor(E_r E_w / 2^32) without leaving 64 bits
    energy = np.asarray(energy, dtype=np.int64)
    high = energy >> 32
    low = energy & MASK32
    return reference_energy * high + ((reference_energy * low) >> 32)


def above_threshold(metric, energy, reference_energy, threshold):
    metric = np.asarray(metric, dtype=np.int64)
    return (metric << 16) >= (threshold & 0xFFFF) * threshold_level(energy, reference_energy)


def corr_stage(samples_i, samples_q, replica_i, replica_q, threshold, reference_energy=None):
    if reference_energy is None:
        reference_energy = replica_energy(replica_i, replica_q)
    corr_i, corr_q, energy = correlate(samples_i, samples_q, replica_i, replica_q)
    big_i, big_q, metric = correlation_output(corr_i, corr_q)
    return big_i, big_q, metric, energy, above_threshold(metric, energy, reference_energy, threshold)


# sync

@dataclass
class Settings:
    carrier: int = 0x40000000
    threshold: int = 1100
    doppler_tol: int = 4211
    replica_k: int = 1024
    cluster_span: int = 480
    ref_ratio: int = 26090
    format_d: list = field(default_factory=lambda: [4096] + [0] * (CLASSES - 1))
    format_l: list = field(default_factory=lambda: [64] + [0] * (CLASSES - 1))
    format_n: list = field(default_factory=lambda: [2944] + [0] * (CLASSES - 1))

    def copy(self):
        return Settings(
            self.carrier, self.threshold, self.doppler_tol, self.replica_k, self.cluster_span,
            self.ref_ratio, list(self.format_d), list(self.format_l), list(self.format_n),
        )


def class_in_use(settings, c):
    return settings.format_d[c] != 0 and settings.format_n[c] != 0


def tolerances(settings):
    # None for a class not in use, which pairs nothing and has no part in the ageing span
    return [
        (settings.format_d[c] * settings.doppler_tol >> 20) + 2 if class_in_use(settings, c) else None
        for c in range(CLASSES)
    ]


def ageing_span(settings):
    spans = [d + tol for d, tol in zip(settings.format_d, tolerances(settings)) if tol is not None]
    return max(spans) if spans else 0


@dataclass
class Sample:
    count: int
    corr_i: int
    corr_q: int
    metric: int
    energy: int
    above: bool


ZERO_SAMPLE = Sample(0, 0, 0, 0, 0, False)


@dataclass
class Arrival:
    time: int
    metric: int
    before: tuple
    at: tuple
    after: tuple
    energy: int


@dataclass
class Entry:
    time: int
    fraction: int
    metric: int
    energy: int


@dataclass
class Cluster:
    start: int
    end: int
    first: list = field(default_factory=list)
    strongest: Arrival = None


@dataclass
class Record:
    format_class: int
    sequence: int
    first_time: int
    second_time: int
    first_refined: int
    second_refined: int
    step: int
    scale: int
    start: int
    rot: int
    length: int
    offset: int
    spacing: int
    metric_first: int
    metric_second: int
    energy_first: int
    made_at: int = 0


@dataclass
class Event:
    kind: str
    count: int
    payload: object = None


def in_span(count, first, last):
    return sdiff32(count, first) >= 0 and sdiff32(last, count) >= 0


def half_samples(before, at, after):
    # correlation half a sample before and after the arrival
    coef = tables()["half_coef"]
    values = (before, at, after)

    def interpolate(taps):
        return tuple(sat((sum(c * v[rail] for c, v in zip(taps, values)) + (1 << 14)) >> 15, 18)
                     for rail in (0, 1))

    return interpolate(coef[::-1]), interpolate(coef)


def grid_centre(grid):
    # grid holds the magnitudes at -1, -1/2, 0, +1/2, +1 sample
    if grid[2] >= grid[1] and grid[2] >= grid[3]:
        return 0
    return 1 if grid[3] > grid[1] else -1


def normalize(before, at, after):
    # common shift that brings the largest component to 2^15 up to 2^16 - 1, to the right for
    # values of 2^16 and more, so that the half-sample values never saturate
    largest = max(abs(v) for value in (before, at, after) for v in value)
    shift = 16 - largest.bit_length() if largest else 0
    if shift < 0:
        return tuple(tuple(v >> -shift for v in value) for value in (before, at, after))
    return tuple(tuple(v << shift for v in value) for value in (before, at, after))


def peak_fraction(before, at, after):
    before, at, after = normalize(before, at, after)
    early, late = half_samples(before, at, after)
    return grid_fraction([cordic_vector(v[0], v[1], 18) for v in (before, early, at, late, after)])


def grid_vertex(grid):
    centre = grid_centre(grid)
    left, middle, right = grid[centre + 1:centre + 4]
    p = right - left
    q = 2 * (2 * middle - left - right)
    offset = 0
    if q > 0:
        offset = min(divide(abs(p) << 15, q), 1 << 14)
    elif centre != 0:
        # no vertex beside an off-centre maximum: clamp towards the larger side
        offset = 1 << 14
    if p < 0:
        offset = -offset
    return (centre << 15) + offset


def correct(vertex):
    table = tables()
    step = table["correction"][abs(vertex) >> table["correction_shift"]]
    return vertex + step if vertex >= 0 else vertex - step


def grid_fraction(grid):
    return correct(grid_vertex(grid))


def refine(entry):
    return ((entry.time << 16) + entry.fraction) & MASK48


def record_arithmetic(first, second, format_class, settings):
    spacing = settings.format_d[format_class]
    offset = settings.format_l[format_class]
    first_refined = refine(first)
    second_refined = refine(second)
    delta = (second_refined - first_refined) & MASK48
    assert delta < (1 << 30), delta
    step = divide(delta << 14, spacing)
    scale = divide(spacing << 46, delta) - (1 << 30)
    k = wrap(settings.replica_k & 0xFFFF, 16)
    start = (first_refined + ((offset * step) >> 14) + ((k * scale) >> 14)) & MASK48
    rot = ((settings.carrier & MASK32) * (step - (1 << 30)) >> 28) & MASK32
    return first_refined, second_refined, step, scale, start, rot


class Sync:
    def __init__(self, settings=None, occupancy=None, listener=None):
        self.settings = settings if settings is not None else Settings()
        self.occupancy = occupancy if occupancy is not None else (lambda count: 0)
        self.listener = listener
        self.sequence = 0
        self.active = False
        self.history = []
        self.cluster = None
        self.span = 0
        self.prev = None
        self.prev2 = ZERO_SAMPLE
        self.events = []

    # detection start and stop

    def start(self):
        self.active = True
        self.history = []
        self.cluster = None
        self.prev = None
        self.prev2 = ZERO_SAMPLE
        self.span = ageing_span(self.settings)

    def stop(self):
        self.active = False
        self.history = []
        self.cluster = None
        self.prev = None
        self.prev2 = ZERO_SAMPLE

    # arithmetic, replaced by the floating-point model

    def fraction(self, arrival):
        return peak_fraction(arrival.before, arrival.at, arrival.after)

    def make_entry(self, arrival, metric_max):
        return Entry(arrival.time, self.fraction(arrival), metric_max, arrival.energy)

    def above_ratio(self, metric, metric_max, settings):
        return metric << 16 >= (settings.ref_ratio & 0xFFFF) * metric_max

    def make_record(self, first, second, format_class, settings, count):
        refined = record_arithmetic(first, second, format_class, settings)
        return Record(
            format_class, self.sequence, first.time, second.time, *refined,
            settings.format_n[format_class], settings.format_l[format_class],
            settings.format_d[format_class], first.metric, second.metric, first.energy, count,
        )

    # events

    def _emit(self, kind, count, payload=None):
        event = Event(kind, count & MASK32, payload)
        self.events.append(event)
        if self.listener is not None:
            self.listener(event)

    def feed(self, count, corr_i, corr_q, metric, energy, above):
        mark = len(self.events)
        values = [v.item() if isinstance(v, np.generic) else v for v in (corr_i, corr_q, metric, energy)]
        self._step(Sample(count & MASK32, *values, bool(above)))
        return self.events[mark:]

    def feed_block(self, counts, corr_i, corr_q, metric, energy, above):
        mark = len(self.events)
        size = len(counts)
        hot = np.flatnonzero(above)
        index = 0

        def sample(i):
            return Sample(int(counts[i]), corr_i[i].item(), corr_q[i].item(), metric[i].item(),
                          energy[i].item(), bool(above[i]))

        while index < size:
            if self.cluster is None and not above[index]:
                pos = np.searchsorted(hot, index)
                stop = int(hot[pos]) if pos < hot.size else size
                if stop - index > 2:
                    self._age_quiet(int(counts[index]), stop - index)
                    self.prev2 = sample(stop - 2)
                    self.prev = sample(stop - 1)
                    index = stop
                    continue
            self._step(sample(index))
            index += 1
        return self.events[mark:]

    def _step(self, now):
        prev = self.prev
        cluster = self.cluster

        # arrival one sample late
        if cluster is not None and prev is not None:
            if (in_span(prev.count, cluster.start, cluster.end) and prev.above
                    and prev.metric > self.prev2.metric and prev.metric >= now.metric):
                arrival = Arrival(
                    prev.count, prev.metric, (self.prev2.corr_i, self.prev2.corr_q),
                    (prev.corr_i, prev.corr_q), (now.corr_i, now.corr_q), prev.energy,
                )
                if len(cluster.first) < CANDIDATES:
                    cluster.first.append(arrival)
                if cluster.strongest is None or arrival.metric > cluster.strongest.metric:
                    cluster.strongest = arrival

        # extend or complete
        if cluster is not None and now.count == (cluster.end + 1) & MASK32:
            if prev is not None and now.metric > prev.metric:
                cluster.end = now.count
            else:
                self.cluster = None
                self._complete(cluster, now.count)

        if self.cluster is None and now.above:
            span = self.settings.cluster_span & 0xFFFF
            self.cluster = Cluster(now.count, (now.count + span - 1) & MASK32)

        self._age(now.count)
        self.prev2 = prev if prev is not None else ZERO_SAMPLE
        self.prev = now

    def _age(self, count):
        if not self.history:
            return
        bound = self.cluster.start if self.cluster is not None else (count + 1) & MASK32
        if sdiff32(bound, self.history[0].time) > self.span:
            self._emit("unpaired", count, self.history.pop(0))

    def _age_quiet(self, first, length):
        offset = 0
        while self.history and offset < length:
            need = self.span - sdiff32(first, self.history[0].time)
            offset = max(offset, need)
            if offset >= length:
                break
            self._emit("unpaired", first + offset, self.history.pop(0))
            offset += 1

    def _complete(self, cluster, count):
        settings = self.settings.copy()
        self.span = ageing_span(settings)
        if cluster.strongest is None:
            self._emit("discard", count, cluster)
            return

        candidates = list(cluster.first)
        if all(a is not cluster.strongest for a in candidates):
            candidates.append(cluster.strongest)
        metric_max = cluster.strongest.metric
        reference = next(a for a in candidates if self.above_ratio(a.metric, metric_max, settings))
        entry = self.make_entry(reference, metric_max)

        tols = tolerances(settings)
        for position, old in enumerate(self.history):
            spacing = sdiff32(entry.time, old.time)
            fits = [
                c for c in range(CLASSES)
                if tols[c] is not None
                and settings.format_d[c] - tols[c] <= spacing <= settings.format_d[c] + tols[c]
            ]
            if fits:
                self.history = self.history[:position]
                record = self.make_record(old, entry, fits[0], settings, count)
                self.sequence = (self.sequence + 1) & 0xFFFF
                if self.occupancy(count) >= QUEUE_DEPTH:
                    self._emit("busy", count, record)
                else:
                    self._emit("record", count, record)
                return

        if len(self.history) == HISTORY_DEPTH:
            self._emit("unpaired", count, self.history.pop(0))
        self.history.append(entry)


# resampling and output

def output_positions(record, first=0, stop=None):
    stop = record.length if stop is None else stop
    index = np.arange(first, stop, dtype=np.int64)
    position = ((record.start << 14) + index * record.step) & MASK62
    return position >> 30, (position >> 14) & 0xFFFF


def farrow(window, fraction):
    table = tables()
    coef = table["farrow_coef"]
    order = table["farrow_order"]
    window = np.asarray(window, dtype=np.int64)
    fraction = np.asarray(fraction, dtype=np.int64)
    terms = (window @ coef.T + (1 << 9)) >> 10
    value = terms[:, order]
    for m in range(order - 1, -1, -1):
        value = terms[:, m] + ((value * fraction + (1 << 15)) >> 16)
    return sat((value + 8) >> 4, 16)


def window_counts(record, first=0, stop=None):
    taps = tables()["farrow_taps"]
    counts, fraction = output_positions(record, first, stop)
    offsets = np.arange(taps, dtype=np.int64) - taps // 2 + 1
    return (counts[:, None] + offsets[None, :]) & MASK32, fraction


def resample(record, lookup, first=0, stop=None):
    counts, fraction = window_counts(record, first, stop)
    if counts.shape[0] == 0:
        empty = np.zeros(0, dtype=np.int64)
        return empty, empty
    samples_i, samples_q = lookup(counts.reshape(-1))
    shape = counts.shape
    return (farrow(np.asarray(samples_i).reshape(shape), fraction),
            farrow(np.asarray(samples_q).reshape(shape), fraction))


def rotate(values_i, values_q, rot, first=0):
    values_i = np.asarray(values_i, dtype=np.int64)
    values_q = np.asarray(values_q, dtype=np.int64)
    index = np.arange(first, first + values_i.size, dtype=np.int64)
    angle = (index * (rot & MASK32)) & MASK32
    out_i, out_q = cordic_rotate(4 * values_i, 4 * values_q, angle, 18)
    return sat((out_i + 2) >> 2, 16), sat((out_q + 2) >> 2, 16)


def header_beats(record):
    return [
        (MARKER << 24) | ((record.format_class & 7) << 16) | (record.sequence & 0xFFFF),
        (record.first_refined >> 16) & MASK32,
        ((record.first_refined & 0xFFFF) << 16) | (record.length & 0xFFFF),
        record.step & MASK32,
        record.scale & MASK32,
        (record.metric_first >> 4) & MASK32,
        (record.metric_second >> 4) & MASK32,
        (record.energy_first >> 10) & MASK32,
    ]


def sample_beats(out_i, out_q):
    out_i = np.asarray(out_i, dtype=np.int64)
    out_q = np.asarray(out_q, dtype=np.int64)
    return [int(v) for v in ((out_q & 0xFFFF) << 16) | (out_i & 0xFFFF)]


def burst_beats(record, out_i, out_q):
    beats = [(data, USER_START if k == 0 else 0, 0) for k, data in enumerate(header_beats(record))]
    samples = sample_beats(out_i, out_q)
    beats += [(data, 0, int(k == len(samples) - 1)) for k, data in enumerate(samples)]
    return beats


def cut_beats(record, out_i, out_q, delivered):
    beats = [(data, USER_START if k == 0 else 0, 0) for k, data in enumerate(header_beats(record))]
    beats += [(data, 0, 0) for data in sample_beats(out_i[:delivered], out_q[:delivered])]
    beats.append((delivered & 0xFFFF, USER_ABORT, 1))
    return beats


def out_stage(record, lookup, delivered=None):
    stop = record.length if delivered is None else delivered
    values_i, values_q = resample(record, lookup, 0, stop)
    out_i, out_q = rotate(values_i, values_q, record.rot)
    if delivered is None:
        return burst_beats(record, out_i, out_q)
    return cut_beats(record, out_i, out_q, delivered)


# registers

REGISTERS = {
    "VERSION": 0x000, "CTRL": 0x004, "STATUS": 0x008, "CARRIER": 0x00C, "THRESHOLD": 0x010,
    "DOPPLER_TOL": 0x014, "REPLICA_LEN": 0x018, "REPLICA_ADDR": 0x01C, "REPLICA_DATA": 0x020,
    "REPLICA_COUNT": 0x024, "REPLICA_K": 0x028, "CLUSTER_SPAN": 0x02C, "REF_RATIO": 0x030,
    "SAMPLE_COUNT": 0x034, "FILL": 0x038, "IRQ_STATUS": 0x03C, "IRQ_ENABLE": 0x040,
    "COUNTER_CLEAR": 0x044, "SYNCS": 0x048, "UNPAIRED": 0x04C, "BUSY": 0x050, "CUT": 0x054,
    "OVERRUN": 0x058,
}
for _c in range(CLASSES):
    REGISTERS[f"FORMAT_D{_c}"] = 0x080 + 16 * _c
    REGISTERS[f"FORMAT_L{_c}"] = 0x084 + 16 * _c
    REGISTERS[f"FORMAT_N{_c}"] = 0x088 + 16 * _c
NAMES = {offset: name for name, offset in REGISTERS.items()}
READ_ONLY = {"VERSION", "STATUS", "REPLICA_COUNT", "FILL", "SYNCS", "UNPAIRED", "BUSY", "CUT", "OVERRUN"}
COUNTERS = ("SYNCS", "UNPAIRED", "BUSY", "CUT", "OVERRUN")
VERSION = 0x00010001


def register_offset(register):
    if isinstance(register, str):
        return REGISTERS[register]
    return int(register)


def strobe_mask(strobe):
    return sum(0xFF << (8 * b) for b in range(4) if strobe >> b & 1)


@dataclass
class Burst:
    record: Record
    beats: list
    cut: bool
    delivered: int
    ended_by_reset: bool = False


@dataclass
class Progress:
    record: Record
    oldest: np.ndarray
    newest: np.ndarray
    done: int = 0


class SampleStore:
    def __init__(self):
        self.samples_i = np.zeros(1 << 16, dtype=np.int64)
        self.samples_q = np.zeros(1 << 16, dtype=np.int64)
        self.beats = np.zeros(1 << 16, dtype=np.int64)
        self.size = 0

    def append(self, samples_i, samples_q, beats):
        need = self.size + samples_i.size
        if need > self.samples_i.size:
            grow = max(need, 2 * self.samples_i.size)
            self.samples_i = np.resize(self.samples_i, grow)
            self.samples_q = np.resize(self.samples_q, grow)
            self.beats = np.resize(self.beats, grow)
        self.samples_i[self.size:need] = samples_i
        self.samples_q[self.size:need] = samples_q
        self.beats[self.size:need] = beats
        self.size = need


# A write listed at beat m is applied after every effect of the beats before m, and
# before beat m enters the block. A SAMPLE_COUNT load there leaves every sample made by
# the earlier beats in the old numbering, out of FILL and the ring rule. Dropped beats are lost in the input FIFO. m_bb is
# ready except in the stall windows, given as [first beat, end beat) ranges.
class FeModel:
    def __init__(self, stalls=(), pop_at_start=True):
        self.stalls = list(stalls)
        self.pop_at_start = pop_at_start
        self.replica = np.zeros((REPLICA_SIZE, 2), dtype=np.int64)
        self.bursts = []
        self.log = []
        self.write_log = []
        self.beat = 0
        self.current = None
        self.reset()

    def reset(self):
        if self.current is not None:
            self._advance(self.newest)
        if self.current is not None:
            progress = self.current
            beats = out_stage(progress.record, self._lookup, progress.done)[:-1]
            self.bursts.append(Burst(progress.record, beats, True, progress.done, True))
            self.log.append(("reset_end", self.beat, progress.record))
        self.settings = Settings()
        self.enable = False
        self.replica_len = 64
        self.replica_addr = 0
        self.replica_count = 0
        self.irq_enable = 0
        self.irq_status = 0
        self.counters = {name: 0 for name in COUNTERS}
        self.ddc = Ddc()
        self.sync = Sync(self.settings, occupancy=self._occupancy, listener=self._on_event)
        self.store = SampleStore()
        self.segment_index = 0
        self.segment_count = 0
        self.detecting = False
        self.replica_energy = 0
        self.active_len = 0
        self.queue = []
        self.current = None
        self.stalled = False

    # events and counters

    def _event(self, kind, payload=None, index=None):
        # logged at the beat that completed the baseband sample of the event, where there is one
        beat = self.beat
        if index is not None and 0 <= index < self.store.size:
            beat = int(self.store.beats[index])
        self.log.append((kind, beat, payload))
        cause = {"sync": "SYNC", "unpaired": "UNPAIRED", "busy": "BUSY", "cut": "CUT",
                 "drop": "CUT", "disable_drop": "CUT", "overrun": "OVERRUN"}.get(kind)
        if cause is None:
            return
        name = {"SYNC": "SYNCS"}.get(cause, cause)
        self.counters[name] = min(self.counters[name] + 1, COUNTER_MAX)
        self.irq_status |= 1 << CAUSES.index(cause)

    @property
    def irq(self):
        return int(self.irq_status & self.irq_enable != 0)

    # ring

    def _index_of(self, count):
        return self.segment_index + sdiff32(count, self.segment_count)

    def _fill(self, index):
        return min(FILL_MAX, index - self.segment_index + 1)

    def _state(self, index, now):
        if index < self.segment_index:
            return "gone"
        age = now - index
        if age < 0:
            return "future"
        if age >= min(self._fill(now), RING_LIMIT):
            return "gone"
        return "ok"

    def _lookup(self, counts):
        index = self.segment_index + ((np.asarray(counts, dtype=np.int64) - self.segment_count) & MASK32)
        return self.store.samples_i[index], self.store.samples_q[index]

    @property
    def newest(self):
        return self.store.size - 1

    # consumer

    def _occupancy(self, count):
        self._advance(self._index_of(count))
        held = self.current is not None and not self.pop_at_start
        return len(self.queue) + int(held)

    def beat_of(self, count):
        # converter beat that completed the baseband sample with this count
        return int(self.store.beats[self._index_of(count)])

    def _on_event(self, event):
        index = self._index_of(event.count)
        if event.kind == "record":
            self._advance(index)
            self._event("sync", event.payload, index)
            self.queue.append(event.payload)
            self._advance(index)
        elif event.kind == "busy":
            self._event("busy", event.payload, index)
        elif event.kind == "unpaired":
            self._event("unpaired", event.payload, index)

    def _progress(self, record):
        counts, _ = window_counts(record)
        oldest = self._index_of_array(counts[:, 0])
        newest = self._index_of_array(counts[:, -1])
        return Progress(record, oldest, newest)

    def _index_of_array(self, counts):
        return self.segment_index + wrap((counts - self.segment_count) & MASK32, 32)

    def _advance(self, now):
        # time moves back to a cut inside a stall, for the head check that follows it
        time = now
        while True:
            if self.current is None:
                if not self.queue:
                    return
                record = self.queue[0]
                progress = self._progress(record)
                if self._state(int(progress.oldest[0]), time) == "gone":
                    self.queue.pop(0)
                    self._event("drop", record, time)
                    continue
                self.queue.pop(0)
                self.current = progress
            progress = self.current
            length = progress.record.length
            if self.stalled:
                if progress.done >= length:
                    return
                oldest = int(progress.oldest[progress.done])
                gone_at = time if oldest < self.segment_index else max(time, oldest + RING_LIMIT)
                if gone_at > now:
                    return
                self._finish(progress.done, gone_at)
                time = gone_at
                continue
            rest_old = progress.oldest[progress.done:]
            rest_new = progress.newest[progress.done:]
            limit = min(self._fill(now), RING_LIMIT)
            gone = (rest_old < self.segment_index) | (now - rest_old >= limit)
            waiting = rest_new > now
            blocked = np.flatnonzero(gone | waiting)
            if blocked.size == 0:
                progress.done = length
                self._finish(length, now)
                continue
            first = int(blocked[0])
            progress.done += first
            if gone[first]:
                self._finish(progress.done, now)
                continue
            return

    def _finish(self, delivered, index=None):
        progress = self.current
        record = progress.record
        self.current = None
        if delivered >= record.length:
            self.bursts.append(Burst(record, out_stage(record, self._lookup), False, record.length))
            self._event("burst", record, index)
        else:
            self.bursts.append(Burst(record, out_stage(record, self._lookup, delivered), True, delivered))
            self._event("cut", record, index)

    # registers

    def write(self, register, value, strobe=0xF):
        offset = register_offset(register)
        ok = self._write(offset, value & MASK32, strobe & 0xF)
        self.write_log.append((self.beat, offset, value, strobe, ok))
        return ok

    def _write(self, offset, value, strobe):
        name = NAMES.get(offset)
        if name is None or offset & 3:
            return False
        if name in READ_ONLY:
            return False
        if strobe == 0:
            return True
        bytes_mask = strobe_mask(strobe)
        old = 0 if name in ("IRQ_STATUS", "REPLICA_DATA", "COUNTER_CLEAR") else self._raw(name)
        value = (old & ~bytes_mask) | (value & bytes_mask)
        s = self.settings

        if name == "CTRL":
            enable = bool(value & 1)
            if enable and not self.enable:
                if self.replica_count < self.replica_len:
                    return False
                self._start_detection()
            elif not enable and self.enable:
                self._stop_detection()
            self.enable = enable
        elif name == "CARRIER":
            s.carrier = value
        elif name == "THRESHOLD":
            s.threshold = value & 0xFFFF
        elif name == "DOPPLER_TOL":
            s.doppler_tol = value & 0xFFFF
        elif name == "REPLICA_LEN":
            length = value & 0x7FF
            if length < 64 or length > REPLICA_SIZE or length > self.replica_count:
                return False
            self.replica_len = length
        elif name == "REPLICA_ADDR":
            if self.enable:
                return False
            self.replica_addr = value & 0x3FF
        elif name == "REPLICA_DATA":
            if self.enable:
                return False
            if strobe & 0x3 == 0:
                return True
            self.replica[self.replica_addr] = (wrap(value & 0xFF, 8), wrap(value >> 8 & 0xFF, 8))
            if self.replica_addr == self.replica_count:
                self.replica_count += 1
            self.replica_addr = (self.replica_addr + 1) & 0x3FF
        elif name == "REPLICA_K":
            s.replica_k = value & 0xFFFF
        elif name == "CLUSTER_SPAN":
            if value & 0xFFFF < 8:
                return False
            s.cluster_span = value & 0xFFFF
        elif name == "REF_RATIO":
            s.ref_ratio = value & 0xFFFF
        elif name == "SAMPLE_COUNT":
            if self.enable:
                return False
            self.ddc.load_count(value)
            self.segment_index = self.store.size
            self.segment_count = value
        elif name == "IRQ_STATUS":
            self.irq_status &= ~value & 0x1F
        elif name == "IRQ_ENABLE":
            self.irq_enable = value & 0x1F
        elif name == "COUNTER_CLEAR":
            for bit, counter in enumerate(COUNTERS):
                if value >> bit & 1:
                    self.counters[counter] = 0
        elif name.startswith("FORMAT_"):
            field_name, c = name[7], int(name[8:])
            if field_name == "D":
                spacing = value & 0x1FFF
                if spacing and not 64 <= spacing <= 6144:
                    return False
                s.format_d[c] = spacing
            elif field_name == "L":
                s.format_l[c] = value & 0xFFFF
            else:
                if value & 0xFFFF == 0:
                    return False
                s.format_n[c] = value & 0xFFFF
        return True

    def _raw(self, name):
        s = self.settings
        if name.startswith("FORMAT_"):
            table = {"D": s.format_d, "L": s.format_l, "N": s.format_n}[name[7]]
            return table[int(name[8:])]
        return {
            "VERSION": VERSION,
            "CTRL": int(self.enable),
            "STATUS": self._status(),
            "CARRIER": s.carrier,
            "THRESHOLD": s.threshold,
            "DOPPLER_TOL": s.doppler_tol,
            "REPLICA_LEN": self.replica_len,
            "REPLICA_ADDR": self.replica_addr,
            "REPLICA_COUNT": self.replica_count,
            "REPLICA_K": s.replica_k,
            "CLUSTER_SPAN": s.cluster_span,
            "REF_RATIO": s.ref_ratio,
            "SAMPLE_COUNT": self.ddc.next_count,
            "FILL": self._fill(self.newest) if self.store.size > self.segment_index else 0,
            "IRQ_STATUS": self.irq_status,
            "IRQ_ENABLE": self.irq_enable,
            **self.counters,
        }.get(name, 0)

    def _status(self):
        queued = len(self.queue) + int(self.current is not None and not self.pop_at_start)
        return (int(self.detecting) | min(queued, 3) << 1 | len(self.sync.history) << 3
                | int(self.current is not None) << 7)

    def read(self, register):
        offset = register_offset(register)
        name = NAMES.get(offset)
        if name is None or offset & 3:
            return None
        return self._raw(name)

    def _start_detection(self):
        length = self.replica_len
        self.active_len = length
        self.replica_energy = replica_energy(self.replica[:length, 0], self.replica[:length, 1])
        self.detecting = True
        self.sync.start()

    def _stop_detection(self):
        self.detecting = False
        self.sync.stop()
        if self.store.size:
            self._advance(self.newest)
        if self.current is not None:
            self._finish(self.current.done)
        while self.queue:
            self._event("disable_drop", self.queue.pop(0))

    # stimulus

    def configure(self, replica=None, **registers):
        if replica is not None:
            replica = np.asarray(replica, dtype=np.int64)
            assert self.write("REPLICA_ADDR", 0)
            for entry_i, entry_q in replica:
                assert self.write("REPLICA_DATA", (int(entry_i) & 0xFF) | (int(entry_q) & 0xFF) << 8)
            assert self.write("REPLICA_LEN", len(replica))
        for name, value in registers.items():
            assert self.write(name, value), name

    def run(self, samples, writes=(), dropped=()):
        # writes are (beat, register, value[, strobe]), and the register RESET resets the block
        samples = np.asarray(samples, dtype=np.int64)
        first = self.beat
        end = first + samples.size
        writes = sorted(writes, key=lambda w: w[0])
        assert all(first <= w[0] <= end for w in writes), "write outside this run"
        dropped = np.asarray(sorted(dropped), dtype=np.int64)
        cuts = {first, end}
        cuts.update(w[0] for w in writes if first <= w[0] <= end)
        for begin, stop in self.stalls:
            cuts.update(x for x in (begin, stop) if first <= x <= end)
        edges = sorted(cuts)
        pending = list(writes)
        for begin, stop in zip(edges, edges[1:] + [None]):
            while pending and pending[0][0] <= begin:
                index, register, value, *strobe = pending.pop(0)
                self.beat = max(index, self.beat)
                if register == "RESET":
                    self.reset()
                else:
                    self.write(register, value, *(strobe or [0xF]))
            if stop is None:
                break
            self.beat = begin
            self._set_stall(begin)
            chunk = samples[begin - first:stop - first]
            beats = np.arange(begin, stop, dtype=np.int64)
            lost = (dropped >= begin) & (dropped < stop)
            if lost.any():
                keep = np.ones(chunk.size, dtype=bool)
                keep[dropped[lost] - begin] = False
                for _ in range(int(lost.sum())):
                    self._event("overrun")
                chunk = chunk[keep]
                beats = beats[keep]
            self._process(chunk, beats)
            self.beat = stop
        self.beat = end
        return self

    def _set_stall(self, beat):
        stalled = any(begin <= beat < stop for begin, stop in self.stalls)
        if stalled != self.stalled:
            if self.store.size:
                self._advance(self.newest)
            self.stalled = stalled

    def _process(self, chunk, beats):
        samples_i, samples_q, counts = self.ddc.process(chunk, self.settings.carrier)
        if counts.size == 0:
            return
        base = self.store.size
        self.store.append(samples_i, samples_q, beats[self.ddc.made_by])

        if self.detecting:
            length = self.active_len
            fill = np.minimum(np.arange(base, self.store.size) - self.segment_index + 1, FILL_MAX)
            work = np.flatnonzero(fill >= length)
            if work.size:
                begin = base + int(work[0])
                window_i = self.store.samples_i[begin - length + 1:self.store.size]
                window_q = self.store.samples_q[begin - length + 1:self.store.size]
                replica = self.replica[:length]
                big_i, big_q, metric, energy, above = corr_stage(
                    window_i, window_q, replica[:, 0], replica[:, 1], self.settings.threshold,
                    self.replica_energy,
                )
                self.sync.feed_block(counts[work], big_i, big_q, metric, energy, above)
        self._advance(self.newest)

    # results

    def result(self):
        return {
            "bursts": self.bursts,
            "counters": dict(self.counters),
            "irq_status": self.irq_status,
            "sequence": self.sync.sequence,
        }


# generator entry points

def setup_writes(replica, at=0, enable=True, **registers):
    replica = np.asarray(replica, dtype=np.int64)
    writes = [(at, "REPLICA_ADDR", 0)]
    writes += [(at, "REPLICA_DATA", (int(i) & 0xFF) | (int(q) & 0xFF) << 8) for i, q in replica]
    writes.append((at, "REPLICA_LEN", len(replica)))
    writes += [(at, name, value) for name, value in registers.items()]
    if enable:
        writes.append((at, "CTRL", 1))
    return writes


def run_model(samples, writes=(), stalls=(), dropped=(), pop_at_start=True):
    model = FeModel(stalls=stalls, pop_at_start=pop_at_start)
    model.run(samples, writes=writes, dropped=dropped)
    return model
