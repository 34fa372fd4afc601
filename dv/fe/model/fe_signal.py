"""Behavioural models of a transmitting node, the channel and the converter."""

from dataclasses import dataclass, field

import numpy as np

INPUT_RATE = 96000.0
BASEBAND_RATE = 24000.0
CARRIER = 24000.0
DECIMATION = 4
CARRIER_WORD = 0x40000000

# group delay of the symmetric 48-tap filter, in input samples
FILTER_DELAY = 23.5

SYMBOL_SAMPLES = 2
ROLLOFF = 0.25
PULSE_SPAN = 8
TAPER = 0.05
REPLICA_PEAK = 127
FULL_SCALE = (1 << 15) - 1
CLASSES = 8


@dataclass(frozen=True)
class Format:
    spacing: int
    offset: int
    length: int


DEFAULT_FORMAT = Format(4096, 64, 2944)

# eight classes of full-size bursts, spacings far apart against the tolerance
FORMATS = (
    DEFAULT_FORMAT,
    Format(3072, 64, 1920),
    Format(2048, 64, 896),
    Format(5120, 64, 3968),
    Format(6144, 64, 4992),
    Format(3584, 64, 2432),
    Format(4608, 64, 3456),
    Format(5632, 64, 4480),
)


def chirps_ahead(fmt, gap=64):
    return Format(fmt.spacing, fmt.spacing + gap, fmt.length)


def short_formats(replica_length=128, offset=24):
    # eight small classes for simulation, 64 samples apart, data between the chirps
    return tuple(
        Format(2 * replica_length + 64 * (c + 1), offset, replica_length + 64 * (c + 1) - 2 * offset)
        for c in range(CLASSES)
    )


# transmitter

class Chirp:
    def __init__(self, length=1024, low=-8000.0, high=8000.0, carrier=CARRIER, taper=TAPER):
        self.length = length
        self.low = low
        self.high = high
        self.carrier = carrier
        self.taper = taper
        self.duration = length / BASEBAND_RATE
        self.f0 = carrier + low
        self.f1 = carrier + high
        self.k = (1.0 / self.f0 - 1.0 / self.f1) / self.duration

    @property
    def coupling(self):
        return int(round(self.length * self.f0 / (self.f1 - self.f0)))

    def __call__(self, time):
        time = np.asarray(time, dtype=np.float64)
        inside = (time >= 0) & (time < self.duration)
        clipped = np.clip(time, 0.0, self.duration)
        sweep = -2 * np.pi / self.k * np.log1p(-self.k * self.f0 * clipped)
        phase = sweep - 2 * np.pi * self.carrier * clipped
        return np.where(inside, self.window(clipped) * np.exp(1j * phase), 0.0)

    def window(self, time):
        ramp = self.taper * self.duration
        if ramp <= 0:
            return np.ones_like(time)
        rise = 0.5 - 0.5 * np.cos(np.pi * np.clip(time / ramp, 0, 1))
        fall = 0.5 - 0.5 * np.cos(np.pi * np.clip((self.duration - time) / ramp, 0, 1))
        return rise * fall

    def replica(self):
        samples = self(np.arange(self.length) / BASEBAND_RATE) * REPLICA_PEAK
        rounded = np.stack([np.round(samples.real), np.round(samples.imag)], axis=1)
        return np.clip(rounded, -128, 127).astype(np.int64)


def rrc(time, rolloff=ROLLOFF):
    t = np.asarray(time, dtype=np.float64)
    beta = rolloff
    out = np.empty_like(t)
    zero = np.abs(t) < 1e-9
    edge = np.abs(np.abs(t) - 1 / (4 * beta)) < 1e-9
    rest = ~(zero | edge)
    tr = t[rest]
    out[rest] = (np.sin(np.pi * tr * (1 - beta)) + 4 * beta * tr * np.cos(np.pi * tr * (1 + beta))) / (
        np.pi * tr * (1 - (4 * beta * tr) ** 2)
    )
    out[zero] = 1 - beta + 4 * beta / np.pi
    out[edge] = beta / np.sqrt(2) * (
        (1 + 2 / np.pi) * np.sin(np.pi / (4 * beta)) + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta))
    )
    return out


class Burst:
    def __init__(self, fmt=DEFAULT_FORMAT, chirp=None, seed=0, phase=None):
        self.fmt = fmt
        self.chirp = chirp if chirp is not None else Chirp()
        rng = np.random.default_rng(seed)
        symbols = (fmt.length + SYMBOL_SAMPLES - 1) // SYMBOL_SAMPLES + 1
        bits = rng.integers(0, 4, symbols)
        self.symbols = np.exp(1j * (np.pi / 4 + np.pi / 2 * bits))
        self.phase = rng.uniform(0, 2 * np.pi) if phase is None else phase
        peak = self.chirp.length - 1
        self.data_start = (peak + fmt.offset) / BASEBAND_RATE
        self.second_start = fmt.spacing / BASEBAND_RATE
        symbol_time = SYMBOL_SAMPLES / BASEBAND_RATE
        self.symbol_time = symbol_time
        data_end = self.data_start + fmt.length / BASEBAND_RATE
        self.duration = max(self.second_start + self.chirp.duration, data_end + PULSE_SPAN * symbol_time)
        self.begin = min(0.0, self.data_start - PULSE_SPAN * symbol_time)

    def data(self, time):
        time = np.asarray(time, dtype=np.float64)
        out = np.zeros(time.shape, dtype=np.complex128)
        position = (time - self.data_start) / self.symbol_time
        nearest = np.floor(position).astype(np.int64)
        for shift in range(-PULSE_SPAN, PULSE_SPAN + 1):
            index = nearest + shift
            valid = (index >= 0) & (index < self.symbols.size)
            offset = position - index
            pulse = rrc(offset) * (np.abs(offset) <= PULSE_SPAN)
            out += np.where(valid, self.symbols[np.clip(index, 0, self.symbols.size - 1)] * pulse, 0)
        return out

    def __call__(self, time):
        time = np.asarray(time, dtype=np.float64)
        return self.chirp(time) + self.data(time) + self.chirp(time - self.second_start)

    def data_times(self):
        return self.data_start + np.arange(self.fmt.length) / BASEBAND_RATE

    def data_samples(self):
        return self.data(self.data_times())

    def power(self):
        time = np.arange(int(np.ceil(self.duration * INPUT_RATE))) / INPUT_RATE
        return float(np.mean(np.abs(self(time)) ** 2))


# channel and converter

@dataclass
class Path:
    delay: float = 0.0
    gain: float = 1.0


@dataclass
class Placement:
    burst: Burst
    at: float
    scale: float = 0.0
    paths: list = field(default_factory=lambda: [Path()])


@dataclass
class Truth:
    at: float
    scale: float
    fmt: Format
    first_peak: float
    positions: np.ndarray
    ideal: np.ndarray


def received_time(at, scale, transmit):
    return at + np.asarray(transmit) * INPUT_RATE / (1 + scale)


def count_of(input_time, count_base=0):
    return (np.asarray(input_time) + FILTER_DELAY - (DECIMATION - 1)) / DECIMATION + count_base


def render(placement, samples):
    out = np.zeros(samples, dtype=np.float64)
    burst = placement.burst
    for path in placement.paths:
        origin = placement.at + path.delay * DECIMATION
        stretch = INPUT_RATE / (1 + placement.scale)
        first = max(int(np.floor(origin + burst.begin * stretch)) - 64, 0)
        last = min(int(np.ceil(origin + burst.duration * stretch)) + 64, samples)
        if last <= first:
            continue
        index = np.arange(first, last, dtype=np.float64)
        transmit = (index - origin) / stretch
        carrier = np.exp(1j * (2 * np.pi * CARRIER * transmit + burst.phase))
        out[first:last] += path.gain * np.sqrt(2) * np.real(burst(transmit) * carrier)
    return out


def truth_of(placement, count_base=0):
    burst = placement.burst
    delay = placement.paths[0].delay * DECIMATION
    peak = received_time(placement.at + delay, placement.scale, (burst.chirp.length - 1) / BASEBAND_RATE)
    positions = count_of(received_time(placement.at + delay, placement.scale, burst.data_times()), count_base)
    return Truth(placement.at, placement.scale, burst.fmt, float(count_of(peak, count_base)), positions,
                 burst.data_samples())


def clicks(samples, rate_per_second, rng):
    expected = rate_per_second * samples / INPUT_RATE
    return np.sort(rng.integers(0, samples, rng.poisson(expected)))


def click_shape(rng, length=16):
    n = np.arange(length)
    return np.exp(-n / 3.0) * np.cos(2 * np.pi * rng.uniform(0.15, 0.35) * n)


@dataclass
class Stream:
    samples: np.ndarray
    truths: list
    clicks: np.ndarray
    noise_rms: float
    signal_rms: float


def make_stream(placements, samples, snr_db=None, seed=0, click_rate=0.0, click_db=20.0,
                full_rms=2048.0, signal_power=None, count_base=0):
    rng = np.random.default_rng(seed)
    clean = np.zeros(samples, dtype=np.float64)
    for placement in placements:
        clean += render(placement, samples)

    # in-band noise power is one third of white noise over 0 to 48 kHz
    if signal_power is None:
        powers = [p.burst.power() * sum(path.gain**2 for path in p.paths) for p in placements]
        signal_power = float(np.mean(powers)) if powers else 0.0
    if snr_db is None:
        noise_power = 0.0
    else:
        noise_power = 3.0 * signal_power / 10 ** (snr_db / 10) if signal_power else 1.0
    total = signal_power + noise_power
    scale = full_rms / np.sqrt(total) if total > 0 else 1.0
    noise_rms = np.sqrt(noise_power) * scale
    out = clean * scale + rng.standard_normal(samples) * noise_rms

    where = clicks(samples, click_rate, rng) if click_rate else np.zeros(0, dtype=np.int64)
    level = (noise_rms if noise_rms > 0 else full_rms) * 10 ** (click_db / 20)
    for position in where:
        shape = click_shape(rng) * level * rng.choice((-1.0, 1.0))
        stop = min(samples, position + shape.size)
        out[position:stop] += shape[:stop - position]

    truths = [truth_of(p, count_base) for p in placements]
    quantized = np.clip(np.round(out), -FULL_SCALE - 1, FULL_SCALE).astype(np.int64)
    return Stream(quantized, truths, where, float(noise_rms), float(np.sqrt(signal_power) * scale))


def burst_stream(scale=0.0, snr_db=None, paths=None, fmt=DEFAULT_FORMAT, layout="between",
                 replica_length=1024, seed=0, lead=None, tail=None, count_base=0, click_rate=0.0):
    chirp = Chirp(replica_length)
    if layout == "ahead":
        fmt = chirps_ahead(fmt)
    burst = Burst(fmt, chirp, seed=seed)
    lead = (replica_length + 256) * DECIMATION if lead is None else lead
    extent = (burst.duration - burst.begin) * INPUT_RATE * (1 + 0.01)
    tail = (2048 + 256) * DECIMATION if tail is None else tail
    samples = int(lead + extent + tail)
    placement = Placement(burst, float(lead), scale, paths if paths is not None else [Path()])
    stream = make_stream([placement], samples, snr_db, seed=seed + 1, click_rate=click_rate,
                         count_base=count_base)
    return stream, chirp, fmt


def noise_stream(seconds, seed=0, click_rate=0.0, full_rms=2048.0):
    samples = int(seconds * INPUT_RATE)
    return make_stream([], samples, snr_db=0.0, seed=seed, click_rate=click_rate, full_rms=full_rms,
                       signal_power=0.0)
