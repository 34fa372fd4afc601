import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import fe_model as fm  # noqa: E402
import fe_signal as fs  # noqa: E402

GAIN = float(np.prod([np.sqrt(1 + 2.0 ** (-2 * i)) for i in range(16)]))


# arithmetic blocks

def test_cordic_angles_follow_the_formula():
    expected = [round(np.arctan(2.0**-i) * 2**32 / (2 * np.pi)) for i in range(16)]
    assert fm.tables()["cordic_atan"] == expected


def test_cordic_rotation_against_float():
    rng = np.random.default_rng(1)
    x = rng.integers(-(1 << 17), 1 << 17, 20000)
    y = rng.integers(-(1 << 17), 1 << 17, 20000)
    z = rng.integers(0, 1 << 32, 20000)
    out_x, out_y = fm.cordic_rotate(x, y, z, 18)
    angle = z / 2**32 * 2 * np.pi
    ideal_x = GAIN * (x * np.cos(angle) - y * np.sin(angle))
    ideal_y = GAIN * (x * np.sin(angle) + y * np.cos(angle))
    # residual angle 2^-15 rad on a radius up to 2^17.5 G, plus 16 truncations
    bound = np.hypot(x, y) * GAIN * 2.0**-14 + 20
    assert np.all(np.abs(out_x - ideal_x) <= bound)
    assert np.all(np.abs(out_y - ideal_y) <= bound)


def test_cordic_vectoring_against_float():
    rng = np.random.default_rng(2)
    x = rng.integers(-(1 << 17), 1 << 17, 20000)
    y = rng.integers(-(1 << 17), 1 << 17, 20000)
    magnitude = fm.cordic_vector(x, y, 18)
    ideal = GAIN * np.hypot(x, y)
    assert np.all(np.abs(magnitude - ideal) <= ideal * 2.0**-28 + 20)
    assert magnitude.max() < 1 << 19


def test_cordic_scalar_and_edges():
    assert fm.cordic_rotate(1000, 0, 0) == fm.cordic_rotate(np.array([1000]), 0, 0)
    x, y = fm.cordic_rotate(1 << 15, 0, 1 << 31)
    assert abs(x + GAIN * (1 << 15)) < 8 and abs(y) < 8
    assert abs(fm.cordic_vector(-(1 << 17), -(1 << 17)) - GAIN * np.sqrt(2) * (1 << 17)) < 20


def test_divider():
    rng = np.random.default_rng(3)
    for _ in range(2000):
        n = int(rng.integers(0, 1 << 60))
        d = int(rng.integers(1, 1 << 32))
        assert fm.divide(n, d) == n // d
    assert fm.divide(12345, 0) == (1 << 60) - 1
    with pytest.raises(AssertionError):
        fm.divide(1 << 60, 3)


# down-conversion

def test_ddc_tone_to_baseband_tone():
    ddc = fm.Ddc()
    index = np.arange(48000)
    tone = 25500.0
    samples = np.round(12000 * np.cos(2 * np.pi * tone / 96000 * index + 0.3)).astype(np.int64)
    out_i, out_q, counts = ddc.process(samples, 0x40000000)
    assert np.array_equal(counts, np.arange(12000))
    value = (out_i + 1j * out_q)[64:]
    phase = np.unwrap(np.angle(value))
    frequency = np.polyfit(np.arange(phase.size), phase, 1)[0] * 24000 / (2 * np.pi)
    assert abs(frequency - 1500.0) < 0.01
    level = 12000 / 2 * GAIN
    assert np.all(np.abs(np.abs(value) - level) < 0.002 * level)


def test_ddc_blocks_match_one_block_and_count_load():
    rng = np.random.default_rng(4)
    samples = rng.integers(-30000, 30000, 4001)
    whole = fm.Ddc()
    one = whole.process(samples, 0x3F000123)
    parts = fm.Ddc()
    pieces = [parts.process(samples[a:b], 0x3F000123) for a, b in ((0, 7), (7, 1000), (1000, 4001))]
    for k in range(2):
        assert np.array_equal(one[k], np.concatenate([p[k] for p in pieces]))
    ddc = fm.Ddc()
    ddc.process(samples[:10], 0)
    ddc.load_count(0xFFFFFFFE)
    assert list(ddc.process(samples[10:30], 0)[2]) == [0xFFFFFFFE, 0xFFFFFFFF, 0, 1, 2]


def test_ddc_rounding_by_hand():
    # one input sample through the mixer at phase 0, then through the filter
    ddc = fm.Ddc()
    coef = fm.tables()["filter_coef"]
    out_i, out_q, _ = ddc.process([1000, 0, 0, 0], 0)
    mixed_i, _ = fm.cordic_rotate(4000, 0, 0, 18)
    u = (mixed_i + 4) >> 3
    assert out_i[0] == (int(coef[3]) * u + (1 << 14)) >> 15
    assert out_q[0] == 0


# correlation

def test_correlation_against_direct_sums():
    rng = np.random.default_rng(5)
    xi = rng.integers(-(1 << 15), 1 << 15, 300)
    xq = rng.integers(-(1 << 15), 1 << 15, 300)
    ri = rng.integers(-128, 128, 64)
    rq = rng.integers(-128, 128, 64)
    corr_i, corr_q, energy = fm.correlate(xi, xq, ri, rq)
    for end in (63, 100, 299):
        w = slice(end - 63, end + 1)
        assert corr_i[end - 63] == int(np.sum(ri * xi[w] + rq * xq[w]))
        assert corr_q[end - 63] == int(np.sum(ri * xq[w] - rq * xi[w]))
        assert energy[end - 63] == int(np.sum(xi[w] ** 2 + xq[w] ** 2))


def test_threshold_in_wide_integers():
    rng = np.random.default_rng(6)
    energy = rng.integers(0, 1 << 41, 5000)
    reference = int(rng.integers(1, 1 << 25))
    metric = rng.integers(0, 1 << 35, 5000)
    flags = fm.above_threshold(metric, energy, reference, 1638)
    for m, e, f in zip(metric[:500], energy[:500], flags[:500]):
        assert bool(f) == (int(m) << 16 >= 1638 * (reference * int(e) >> 32))
    big_i, _, _ = fm.correlation_output(np.array([(1 << 33), -(1 << 33), 3 << 15]), np.zeros(3))
    assert list(big_i) == [(1 << 17) - 1, -(1 << 17), 2]


# sync on synthetic metric streams

def peak_stream(length, peaks, floor=40.0, width=0.67, span=3):
    # sinc-shaped peaks (time, amplitude) over a floor, as C^I with C^Q zero
    times = np.arange(length, dtype=np.float64)
    magnitude = np.full(length, floor)
    for at, amplitude in peaks:
        near = np.abs(times - at) < span * 4
        magnitude[near] = np.maximum(magnitude[near], amplitude * np.abs(np.sinc((times[near] - at) * width)))
    corr_i = np.round(magnitude).astype(np.int64)
    return corr_i, np.zeros(length, dtype=np.int64), corr_i * corr_i


def feed_all(sync, counts, corr_i, corr_q, metric, above, block=True):
    energy = np.full(counts.size, 1 << 30, dtype=np.int64)
    if block:
        return sync.feed_block(counts, corr_i, corr_q, metric, energy, above)
    events = []
    for k in range(counts.size):
        events += sync.feed(int(counts[k]), corr_i[k], corr_q[k], metric[k], energy[k], above[k])
    return events


def make_sync(**changes):
    settings = fm.Settings()
    for name, value in changes.items():
        setattr(settings, name, value)
    sync = fm.Sync(settings)
    sync.start()
    return sync


def records(events):
    return [e.payload for e in events if e.kind == "record"]


def test_block_path_equals_sample_path():
    rng = np.random.default_rng(7)
    peaks = [(float(t), float(a)) for t, a in zip(rng.uniform(100, 39000, 60), rng.uniform(300, 3000, 60))]
    peaks += [(5000.3, 2000.0), (9096.1, 1900.0), (20000.0, 2500.0), (24081.6, 2400.0)]
    corr_i, corr_q, metric = peak_stream(40000, peaks)
    above = metric > 250**2
    counts = (np.arange(40000) + 0xFFFF0000) & fm.MASK32
    slow = feed_all(make_sync(), counts, corr_i, corr_q, metric, above, block=False)
    fast = feed_all(make_sync(), counts, corr_i, corr_q, metric, above, block=True)
    assert [(e.kind, e.count) for e in slow] == [(e.kind, e.count) for e in fast]
    assert records(slow) == records(fast)
    assert len(records(fast)) >= 2
    assert any(e.kind == "unpaired" for e in fast)


def test_clean_pair_gives_step_and_scale():
    corr_i, corr_q, metric = peak_stream(8000, [(1000.25, 3000.0), (1000.25 + 4080.0, 3000.0)])
    events = feed_all(make_sync(), np.arange(8000), corr_i, corr_q, metric, metric > 500**2)
    (record,) = records(events)
    assert record.format_class == 0 and record.sequence == 0
    assert record.first_time == 1000 and record.second_time == 5080
    assert abs(record.step / 2**30 - 4080 / 4096) < 2e-6
    assert abs(record.scale / 2**30 - (4096 / 4080 - 1)) < 2e-6


def test_fr2_echo_inside_tolerance_takes_the_reference_arrivals():
    # direct path and an echo 12 samples later at -2 dB, a = -2e-3
    spacing = 4096 * 1.002
    echo = 10 ** (-2 / 20)
    peaks = []
    for start in (1000.0, 1000.0 + spacing):
        peaks += [(start, 3000.0), (start + 12, 3000.0 * echo)]
    corr_i, corr_q, metric = peak_stream(8000, peaks)
    events = feed_all(make_sync(), np.arange(8000), corr_i, corr_q, metric, metric > 500**2)
    (record,) = records(events)
    assert record.first_time == 1000 and record.second_time == int(round(1000 + spacing))
    assert abs(record.scale / 2**30 + 2e-3) < 2e-5


def test_fr3_ten_arrivals_make_one_cluster_per_chirp():
    peaks = []
    for start in (1000.0, 1000.0 + 4096):
        peaks += [(start + 30 * k, 3000.0 - 50 * k) for k in range(10)]
    corr_i, corr_q, metric = peak_stream(8000, peaks)
    events = feed_all(make_sync(), np.arange(8000), corr_i, corr_q, metric, metric > 500**2)
    assert [e.kind for e in events if e.kind != "discard"] == ["record"]
    (record,) = records(events)
    assert record.first_time == 1000 and record.second_time == 5096


def test_fr4_rising_metric_extends_the_cluster():
    # weak path, and a strong one 8 samples later, with the span ending on the rising edge
    peaks = []
    for start in (1000.0, 1000.0 + 4096):
        peaks += [(start, 900.0), (start + 8, 3000.0)]
    corr_i, corr_q, metric = peak_stream(8000, peaks)
    sync = make_sync(cluster_span=8, ref_ratio=65535)
    events = feed_all(sync, np.arange(8000), corr_i, corr_q, metric, metric > 500**2)
    (record,) = records(events)
    assert record.first_time == 1008 and record.second_time == 5104
    for refined, time in ((record.first_refined, 1008), (record.second_refined, 5104)):
        assert abs(refined - (time << 16)) <= 1 << 15


def test_first_eight_arrivals_and_the_strongest():
    # nine weak arrivals then a strong one: the reference is the strongest, the ninth is never a candidate
    peaks = [(1000.0 + 20 * k, 600.0) for k in range(9)] + [(1200.0, 3000.0)]
    corr_i, corr_q, metric = peak_stream(3000, peaks)
    sync = make_sync(ref_ratio=65535)
    feed_all(sync, np.arange(3000), corr_i, corr_q, metric, metric > 500**2)
    assert [entry.time for entry in sync.history] == [1200]
    sync = make_sync(ref_ratio=0)
    feed_all(sync, np.arange(3000), corr_i, corr_q, metric, metric > 500**2)
    assert [entry.time for entry in sync.history] == [1000]


def test_history_full_and_ageing():
    # twelve lone clusters 300 apart: none pairs, the oldest leave as the history fills, then by age
    peaks = [(1000.0 + 300 * k, 3000.0) for k in range(12)]
    corr_i, corr_q, metric = peak_stream(30000, peaks)
    sync = make_sync(cluster_span=64)
    events = feed_all(sync, np.arange(30000), corr_i, corr_q, metric, metric > 500**2)
    unpaired = [e for e in events if e.kind == "unpaired"]
    assert [e.payload.time for e in unpaired] == [1000 + 300 * k for k in range(12)]
    above = metric > 500**2
    opened = [int(np.flatnonzero(above[900 + 300 * k:])[0]) + 900 + 300 * k for k in range(12)]
    assert [e.count for e in unpaired[:4]] == [opened[k] + 64 for k in range(8, 12)]
    span = fm.ageing_span(fm.Settings())
    assert span == 4096 + 18
    assert [e.count for e in unpaired[4:]] == [1000 + 300 * k + span for k in range(4, 12)]


def test_busy_and_sequence():
    peaks = []
    for k in range(3):
        peaks += [(1000.0 + 9000 * k, 3000.0), (1000.0 + 9000 * k + 4096, 3000.0)]
    corr_i, corr_q, metric = peak_stream(30000, peaks)
    sync = make_sync()
    sync.occupancy = lambda count: 2
    events = feed_all(sync, np.arange(30000), corr_i, corr_q, metric, metric > 500**2)
    busy = [e.payload for e in events if e.kind == "busy"]
    assert [r.sequence for r in busy] == [0, 1, 2]
    assert sync.sequence == 3


def test_earliest_fitting_entry_and_removal():
    # two first-chirp clusters fit the second: the earlier is taken and both leave
    settings = dict(doppler_tol=65535, cluster_span=8)
    peaks = [(1000.0, 3000.0), (1200.0, 3000.0), (1000.0 + 4096 + 100, 3000.0)]
    corr_i, corr_q, metric = peak_stream(8000, peaks)
    sync = make_sync(**settings)
    events = feed_all(sync, np.arange(8000), corr_i, corr_q, metric, metric > 500**2)
    (record,) = records(events)
    assert record.first_time == 1000
    assert sync.history == []


def test_stop_clears_without_counting():
    corr_i, corr_q, metric = peak_stream(3000, [(1000.0, 3000.0)])
    sync = make_sync()
    events = feed_all(sync, np.arange(3000), corr_i, corr_q, metric, metric > 500**2)
    assert len(sync.history) == 1
    sync.stop()
    assert sync.history == [] and sync.cluster is None and not events


# peak refinement

def test_normalization_by_hand():
    # largest component 3000 has 12 bits, so the shift is 4
    assert fm.normalize((1000, -200), (3000, 500), (2000, 100)) == ((16000, -3200), (48000, 8000), (32000, 1600))
    assert fm.normalize((0, 0), (1, 1), (0, 1)) == ((0, 0), (32768, 32768), (0, 32768))
    assert fm.normalize((0, 0), (32767, 0), (0, 0)) == ((0, 0), (65534, 0), (0, 0))
    assert fm.normalize((0, 0), (-32768, 0), (0, 0)) == ((0, 0), (-32768, 0), (0, 0))
    assert fm.normalize((5, -131072), (0, 0), (0, 0)) == ((1, -32768), (0, 0), (0, 0))
    assert fm.normalize((70000, -3), (0, 0), (0, 0)) == ((35000, -2), (0, 0), (0, 0))
    assert fm.normalize((0, 0), (0, 0), (0, 0)) == ((0, 0), (0, 0), (0, 0))


def test_half_sample_values_by_hand():
    assert fm.tables()["half_coef"] == [-6252, 22816, 16204]
    # late I: -6252 * 1000 + 22816 * 3000 + 16204 * 2000 = 94604000, plus 2^14, >> 15 gives 2887
    # early Q: 16204 * -200 + 22816 * 500 - 6252 * 100 = 7542000, plus 2^14, >> 15 gives 230
    early, late = fm.half_samples((1000, -200), (3000, 500), (2000, 100))
    assert late == (2887, 436) and early == (2202, 230)
    # the coefficients sum to exactly 2^15, so three equal values give that value on both sides
    assert fm.half_samples((131071, 0), (131071, 0), (131071, 0)) == ((131071, 0), (131071, 0))
    assert fm.half_samples((-131072, 5), (-131072, 5), (-131072, 5)) == ((-131072, 5), (-131072, 5))


@pytest.mark.parametrize("grid, vertex, fraction", [
    # centre 0: 10 * 2^15 // 60 = 5461, bin 10 adds 668
    ([100, 180, 200, 190, 120], 5461, 6129),
    # centre 0 and p < 0: -(45 * 2^15 // 110), bin 26 takes 1194 off
    ([100, 195, 200, 150, 60], -13405, -14599),
    # centre -1/2: -2^15 + 100 * 2^15 // 240, bin 37 takes 796 off
    ([100, 210, 200, 150, 90], -19115, -19911),
    # equal half-sample magnitudes above the centre take the early one: -2^15 + 110 * 2^15 // 240,
    # bin 34 takes 974 off
    ([90, 205, 200, 205, 90], -17750, -18724),
    # centre +1/2 with q = 10: 15 * 2^15 // 10 clamps to 2^14, bin 96 takes 1270 off
    ([50, 100, 120, 130, 135], 49152, 47882),
    # q < 0 beside an off-centre maximum clamps towards the larger side, bin 96 takes 1270 off
    ([50, 100, 120, 130, 145], 49152, 47882),
    # q = 0 at the centre, bin 0 holds 0
    ([100, 150, 150, 150, 100], 0, 0),
    # a flat grid reads the centre
    ([150, 150, 150, 150, 150], 0, 0),
])
def test_grid_fraction_by_hand(grid, vertex, fraction):
    table = fm.tables()["correction"]
    assert (table[0], table[10], table[26], table[34], table[37], table[64], table[96]) == \
        (0, 668, 1194, 974, 796, 0, -1270)
    assert fm.grid_vertex(grid) == vertex
    assert fm.grid_fraction(grid) == fraction


def test_refined_time_from_time_and_fraction():
    assert fm.refine(fm.Entry(5, -19493, 0, 0)) == 5 * 65536 - 19493
    assert fm.refine(fm.Entry(0, -1, 0, 0)) == fm.MASK48
    assert fm.refine(fm.Entry(fm.MASK32, 47882, 0, 0)) == ((fm.MASK32 << 16) + 47882) & fm.MASK48
    # the correction never carries a fraction past three quarters of a sample
    assert max(abs(fm.correct(u)) for u in range(-3 << 14, (3 << 14) + 1)) < 3 << 14


def refinement_grid(before, at, after):
    before, at, after = fm.normalize(before, at, after)
    early, late = fm.half_samples(before, at, after)
    return [fm.cordic_vector(v[0], v[1], 18) for v in (before, early, at, late, after)]


@pytest.mark.parametrize("values, centre, vertex, fraction", [
    # late neighbour one CORDIC step above the late half-sample value, q = 4: vertex clamped
    (((29215, 10392), (36935, 10537), (36935, -10537)), 1, 49152, 47882),
    # the same with q = -4 keeps the clamp, so one LSB does not move the time
    (((29215, 10324), (36935, 10537), (36935, -10537)), 1, 49152, 47882),
    # values of 2^16 and more are shifted right, so a peak half way to t + 1 reads half a sample
    (((131000, 0), (131071, 0), (131071, 0)), 1, 32768, 32768),
    # equal neighbours below the centre: both half-sample values stay below it
    (((49000, 0), (50000, 0), (49000, 0)), 0, 0, 0),
    # equal half-sample magnitudes above the centre take the early one:
    # -2^15 + 3245 * 2^15 // 8326, bin 39 takes 692 off
    (((41000, 25021), (50000, 0), (41000, -25021)), -1, -19997, -20689),
    # the largest normalizing shift, 15
    (((0, 0), (1, 1), (0, 1)), 0, 14451, 15636),
])
def test_refinement_corners(values, centre, vertex, fraction):
    grid = refinement_grid(*values)
    assert fm.grid_centre(grid) == centre
    assert fm.grid_vertex(grid) == vertex
    assert fm.peak_fraction(*values) == fraction


@pytest.mark.parametrize("value", [
    (131071, 131071), (-131072, -131072), (131071, 0), (-131072, 5), (50000, 0), (-70000, 90000),
    (1, -1), (0, 0),
])
def test_flat_peak_reads_zero(value):
    # a saturated correlator gives equal values at the arrival and both neighbours
    import fe_float as ff
    early, late = fm.half_samples(*fm.normalize(value, value, value))
    assert early == late == fm.normalize(value, value, value)[1]
    grid = refinement_grid(value, value, value)
    assert len(set(grid)) == 1
    assert fm.grid_centre(grid) == 0
    assert fm.peak_fraction(value, value, value) == 0
    assert ff.peak_fraction(*[complex(*value)] * 3) == 0.0


# bias of the refinement on an ideal peak of the flat 16 kHz band sampled at 24 kHz,
# and of the whole chain on noise-free bursts, against the bounds of the timing budget
PEAK_BIAS_BOUND = 0.005
CHAIN_BIAS_BOUND = 0.05


def ideal_peak(fraction, amplitude, phase):
    values = amplitude * np.sinc(2 / 3 * (np.arange(-1, 2) - fraction)) * np.exp(1j * phase)
    return [(int(round(v.real)), int(round(v.imag))) for v in values]


@pytest.mark.parametrize("amplitude", [300.0, 1000.0, 60000.0])
def test_refinement_bias_on_an_ideal_peak(amplitude):
    import fe_float as ff
    worst = 0.0
    for fraction in np.linspace(-0.5, 0.5, 201):
        values = ideal_peak(fraction, amplitude, 2.0 * fraction + 0.3)
        fixed = fm.peak_fraction(*values) / 2**16
        floating = ff.peak_fraction(*[complex(*v) for v in values])
        assert abs(fixed - floating) < 2e-3
        worst = max(worst, abs(fixed - fraction), abs(floating - fraction))
    assert worst <= PEAK_BIAS_BOUND


@pytest.mark.parametrize("scale", [-4e-3, 0.0, 4e-3])
def test_noise_free_timing_bias(scale):
    import fe_float as ff
    for fraction in (0.0, 0.25, 0.5, 0.75):
        lead = (1024 + 256) * 4 + 4 * fraction
        stream, chirp, fmt = fs.burst_stream(scale=scale, seed=21, lead=lead)
        truth = stream.truths[0]
        model = configured_model(chirp)
        model.run(stream.samples)
        (burst,) = model.bursts
        positions = (burst.record.start * 2**14 + np.arange(fmt.length) * burst.record.step) / 2**30
        assert np.max(np.abs(positions - truth.positions)) <= CHAIN_BIAS_BOUND
        ideal = chirp(np.arange(chirp.length) / fs.BASEBAND_RATE)
        (record,) = ff.FloatChain(ideal, model.settings).run(stream.samples)[0]
        positions = record.start + np.arange(fmt.length) * record.step
        assert np.max(np.abs(positions - truth.positions)) <= CHAIN_BIAS_BOUND


# resampling and output

def test_farrow_on_a_tone_and_beats():
    taps = fm.tables()["farrow_taps"]
    omega = 2 * np.pi * 0.21
    counts = np.arange(4000)
    signal = 6000 * np.exp(1j * omega * counts)
    store = (np.round(signal.real).astype(np.int64), np.round(signal.imag).astype(np.int64))

    def lookup(wanted):
        return store[0][wanted], store[1][wanted]

    record = fm.Record(3, 77, 100, 4100, 100 << 16, 4100 << 16, int(round(0.9973 * 2**30)), 0,
                       (1000 << 16) + 12345, 0, 2000, 64, 4096, 1 << 30, 1 << 31, 1 << 40)
    values_i, values_q = fm.resample(record, lookup)
    position = (record.start * 2**14 + np.arange(2000) * record.step) / 2**30
    ideal = 6000 * np.exp(1j * omega * position) / GAIN
    error = (values_i + 1j * values_q) - ideal
    assert 10 * np.log10(np.mean(np.abs(error) ** 2) / np.mean(np.abs(ideal) ** 2)) < -50
    beats = fm.out_stage(record, lookup)
    assert len(beats) == 8 + 2000
    assert beats[0] == ((0xF5 << 24) | (3 << 16) | 77, 1, 0)
    assert beats[2][0] == (((1000 << 16) + 12345) * 0 + ((100 << 16) & 0xFFFF) << 16 | 2000)
    assert beats[-1][2] == 1 and all(b[2] == 0 for b in beats[:-1])
    cut = fm.out_stage(record, lookup, delivered=5)
    assert cut[:13] == [(b[0], b[1], 0) for b in beats[:13]]
    assert cut[13] == (5, 2, 1) and len(cut) == 14
    assert taps % 2 == 0


def test_rotation_removes_a_carrier_step():
    values = np.full(100, 5000, dtype=np.int64)
    rot = 1 << 26
    out_i, out_q = fm.rotate(values, np.zeros(100, dtype=np.int64), rot)
    angle = np.arange(100) * rot / 2**32 * 2 * np.pi
    assert np.all(np.abs(out_i - 5000 * GAIN * np.cos(angle)) < 3)
    assert np.all(np.abs(out_q - 5000 * GAIN * np.sin(angle)) < 3)


# whole chain

def configured_model(chirp, stalls=(), **registers):
    model = fm.FeModel(stalls=stalls)
    model.configure(chirp.replica(), REPLICA_K=chirp.coupling, **registers)
    assert model.write("CTRL", 1)
    return model


@pytest.mark.parametrize("scale", [0.0, 4e-3, -4e-3])
def test_clean_burst_syncs_with_the_right_class(scale):
    fmt = fs.FORMATS[5]
    stream, chirp, fmt = fs.burst_stream(scale=scale, fmt=fmt, seed=11)
    model = configured_model(chirp, FORMAT_D5=fmt.spacing, FORMAT_L5=fmt.offset, FORMAT_N5=fmt.length)
    model.run(stream.samples)
    (burst,) = model.bursts
    record = burst.record
    truth = stream.truths[0]
    assert record.format_class == 5 and not burst.cut
    assert len(burst.beats) == 8 + fmt.length
    assert abs(record.step / 2**30 - 1 / (1 + scale)) < 0.2 / fmt.spacing
    positions = (record.start * 2**14 + np.arange(fmt.length) * record.step) / 2**30
    assert np.max(np.abs(positions - truth.positions)) < 0.25
    assert model.counters == {"SYNCS": 1, "UNPAIRED": 0, "BUSY": 0, "CUT": 0, "OVERRUN": 0}
    assert model.irq_status == 1


def test_fr2_multipath_burst_at_negative_doppler():
    paths = [fs.Path(0.0, 1.0), fs.Path(12.0, 10 ** (-2 / 20))]
    stream, chirp, fmt = fs.burst_stream(scale=-2e-3, paths=paths, seed=12, replica_length=1024)
    model = configured_model(chirp)
    model.run(stream.samples)
    (burst,) = model.bursts
    assert abs(burst.record.scale / 2**30 + 2e-3) < 5e-5


def test_chirps_ahead_layout():
    stream, chirp, fmt = fs.burst_stream(scale=3e-3, layout="ahead", replica_length=256, seed=13,
                                         fmt=fs.Format(1024, 0, 1500))
    # a 256-entry replica needs a higher normalized threshold than the default sweep's
    model = configured_model(chirp, THRESHOLD=1638, FORMAT_D0=fmt.spacing, FORMAT_L0=fmt.offset,
                             FORMAT_N0=fmt.length)
    model.run(stream.samples)
    (burst,) = model.bursts
    positions = (burst.record.start * 2**14 + np.arange(fmt.length) * burst.record.step) / 2**30
    assert np.max(np.abs(positions - stream.truths[0].positions)) < 0.5
    assert not burst.cut


def test_enable_clear_cuts_and_drops():
    stream, chirp, fmt = fs.burst_stream(seed=14, replica_length=256, fmt=fs.Format(1024, 0, 900),
                                         layout="ahead")
    model = configured_model(chirp, FORMAT_D0=fmt.spacing, FORMAT_L0=fmt.offset, FORMAT_N0=fmt.length)
    second_peak = int(fs.received_time(stream.truths[0].at, 0.0, (fmt.spacing + 255) / fs.BASEBAND_RATE))
    clear_at = second_peak + 4 * (480 + 200)
    model.run(stream.samples, writes=[(clear_at, "CTRL", 0)])
    (burst,) = model.bursts
    assert burst.cut and 0 < burst.delivered < fmt.length
    assert burst.beats[-1] == (burst.delivered, 2, 1)
    assert model.counters["CUT"] == 1 and model.irq_status & 8


def test_stalled_output_gives_busy_and_cuts():
    chirp = fs.Chirp(128)
    fmt = fs.Format(512, 64, 300)
    bursts = [fs.Burst(fmt, chirp, seed=k) for k in range(5)]
    placements = [fs.Placement(b, 3000.0 + 4 * 1200 * k) for k, b in enumerate(bursts)]
    stream = fs.make_stream(placements, 3000 + 4 * 1200 * 5 + 40000, snr_db=None, seed=1)
    model = configured_model(chirp, stalls=[(0, 3000 + 4 * 1200 * 5 + 38000)], FORMAT_D0=fmt.spacing,
                             FORMAT_L0=fmt.offset, FORMAT_N0=fmt.length, CLUSTER_SPAN=64)
    model.run(stream.samples)
    # one burst stalled in progress, two queued, two dropped as busy; all three cut or dropped
    assert model.counters["SYNCS"] == 3 and model.counters["BUSY"] == 2
    assert model.counters["CUT"] == 3
    assert len(model.bursts) == 1 and model.bursts[0].cut and model.bursts[0].delivered == 0
    assert [r.sequence for r in [model.bursts[0].record]] == [0]


def test_registers_and_errors():
    model = fm.FeModel()
    assert model.read("VERSION") == 0x00010001 and model.read("THRESHOLD") == 1100
    assert not model.write("VERSION", 1)
    assert not model.write(0x08C, 1) and not model.write(0x002, 1)
    assert not model.write("CTRL", 1)
    assert not model.write("REPLICA_LEN", 64)
    for k in range(64):
        assert model.write("REPLICA_DATA", k)
    assert model.read("REPLICA_COUNT") == 64 and model.read("REPLICA_ADDR") == 64
    assert not model.write("REPLICA_LEN", 65) and not model.write("REPLICA_LEN", 63)
    assert not model.write("CLUSTER_SPAN", 7) and model.write("CLUSTER_SPAN", 8)
    assert not model.write("FORMAT_D3", 63) and not model.write("FORMAT_D3", 6145) and model.write("FORMAT_D3", 0)
    assert not model.write("FORMAT_N3", 0)
    assert model.write("CARRIER", 0x12345678, strobe=0b0010)
    assert model.read("CARRIER") == 0x40005600
    assert model.write("CTRL", 1)
    assert not model.write("REPLICA_DATA", 1) and not model.write("SAMPLE_COUNT", 5)
    assert model.write("SAMPLE_COUNT", 5, strobe=0)
    assert model.read("REPLICA_COUNT") == 64


def test_burst_across_the_count_wrap():
    base = (1 << 32) - 1500
    stream, chirp, fmt = fs.burst_stream(scale=2e-3, seed=15, replica_length=256, fmt=fs.Format(1024, 64, 600),
                                         count_base=base)
    model = fm.FeModel()
    model.configure(chirp.replica(), REPLICA_K=chirp.coupling, FORMAT_D0=fmt.spacing, FORMAT_L0=fmt.offset,
                    FORMAT_N0=fmt.length, SAMPLE_COUNT=base)
    assert model.write("CTRL", 1)
    model.run(stream.samples)
    (burst,) = model.bursts
    record = burst.record
    positions = (record.start * 2**14 + np.arange(fmt.length) * record.step) / 2**30
    truth = stream.truths[0].positions % 2**32
    assert np.max(np.abs((positions - truth + 2**31) % 2**32 - 2**31)) < 0.25
    assert not burst.cut


def test_dropped_beats_count_overruns():
    chirp = fs.Chirp(64)
    model = fm.FeModel()
    model.configure(chirp.replica(), IRQ_ENABLE=0x10)
    model.run(np.zeros(100, dtype=np.int64), dropped=[5, 6, 50])
    assert model.counters["OVERRUN"] == 3 and model.irq == 1
    assert model.ddc.index == 97
    assert model.write("COUNTER_CLEAR", 0x10) and model.counters["OVERRUN"] == 0
    assert model.write("IRQ_STATUS", 0x10) and model.irq == 0


def test_writes_land_between_beats():
    chirp = fs.Chirp(64)
    model = fm.FeModel()
    model.configure(chirp.replica())
    model.run(np.zeros(40, dtype=np.int64), writes=[(8, "SAMPLE_COUNT", 1000), (40, "CTRL", 1)])
    # beats 0..7 give counts 0 and 1, beats 8..39 give 1000 to 1007
    assert model.read("SAMPLE_COUNT") == 1008 and model.read("FILL") == 8
    assert model.read("CTRL") == 1 and model.write_log[-1][-1]


def test_signal_truth_and_coupling():
    chirp = fs.Chirp(1024)
    assert chirp.coupling == 1024 and fs.Chirp(128).coupling == 128
    replica = chirp.replica()
    assert replica.shape == (1024, 2) and replica.max() <= 127 and replica.min() >= -128
    burst = fs.Burst(fs.DEFAULT_FORMAT, chirp, seed=1)
    placement = fs.Placement(burst, 4000.0, 0.0)
    truth = fs.truth_of(placement)
    assert truth.first_peak == pytest.approx((4000 + 1023 * 4 + 20.5) / 4)
    assert truth.positions[0] - truth.first_peak == pytest.approx(64)
    assert abs(burst.power() - 1) < 0.15


def test_float_model_syncs_a_clean_burst():
    import fe_float as ff
    stream, chirp, fmt = fs.burst_stream(scale=-3e-3, seed=16, replica_length=512, fmt=fs.Format(2048, 64, 1400))
    settings = fm.Settings()
    settings.format_d[0], settings.format_l[0], settings.format_n[0] = fmt.spacing, fmt.offset, fmt.length
    settings.replica_k = chirp.coupling
    ideal = chirp(np.arange(chirp.length) / fs.BASEBAND_RATE)
    chain = ff.FloatChain(ideal, settings)
    (record,) = chain.run(stream.samples)[0]
    assert abs(record.start - stream.truths[0].positions[0]) < 0.25
    assert abs(record.step - 1 / (1 - 3e-3)) < 0.2 / fmt.spacing


def test_reset_in_a_waiting_burst():
    stream, chirp, fmt = fs.burst_stream(seed=17, replica_length=128, fmt=fs.Format(512, 0, 700), layout="ahead")
    writes = fm.setup_writes(chirp.replica(), REPLICA_K=chirp.coupling, FORMAT_D0=fmt.spacing,
                             FORMAT_L0=fmt.offset, FORMAT_N0=fmt.length, CLUSTER_SPAN=64)
    second_peak = stream.truths[0].at + 4 * (fmt.spacing + 127)
    reset_at = int(second_peak + 4 * (64 + 300))
    writes.append((reset_at, "RESET", 0))
    model = fm.run_model(stream.samples, writes)
    (burst,) = model.bursts
    assert burst.ended_by_reset and 0 < burst.delivered < fmt.length
    assert len(burst.beats) == 8 + burst.delivered and burst.beats[-1][2] == 0
    assert model.counters["SYNCS"] == 0 and model.read("REPLICA_COUNT") == 0
    assert not model.write("CTRL", 1)


def test_every_short_class_in_one_stream():
    chirp = fs.Chirp(128)
    formats = fs.short_formats(128)
    scales = np.linspace(-4e-3, 4e-3, len(formats))
    placements = [fs.Placement(fs.Burst(fmt, chirp, seed=c), 3000.0 + 4 * 1000.0 * c, float(scales[c]))
                  for c, fmt in enumerate(formats)]
    stream = fs.make_stream(placements, 3000 + 4 * 1000 * len(formats) + 4000, snr_db=10.0, seed=18)
    registers = {"REPLICA_K": chirp.coupling, "CLUSTER_SPAN": 48, "THRESHOLD": 8800}
    for c, fmt in enumerate(formats):
        registers.update({f"FORMAT_D{c}": fmt.spacing, f"FORMAT_L{c}": fmt.offset, f"FORMAT_N{c}": fmt.length})
    model = fm.run_model(stream.samples, fm.setup_writes(chirp.replica(), **registers))
    assert [b.record.format_class for b in model.bursts] == list(range(len(formats)))
    assert [b.record.sequence for b in model.bursts] == list(range(len(formats)))
    for burst, truth in zip(model.bursts, stream.truths):
        positions = (burst.record.start * 2**14 + np.arange(burst.record.length) * burst.record.step) / 2**30
        assert np.max(np.abs(positions - truth.positions)) < 0.5
    assert model.counters["UNPAIRED"] == 0


# sample count loads

def test_sample_cycles_and_write_slot():
    # taken in cycle 1: complete in 73, offered from 74, an odd count waits for a cycle 1 mod 4
    assert fm.sample_cycles(1, 0) == (73, 74)
    assert fm.sample_cycles(1, 1) == (73, 77)
    assert fm.sample_cycles(4, 1) == (76, 77)
    assert [fm.sample_cycles(t, 3)[1] % 4 for t in range(8)] == [1] * 8


@pytest.mark.parametrize("count", [0, 1])
def test_load_around_a_completion(count):
    # the sample of a beat taken in cycle 1 keeps the old count for a load in its completion
    # cycle or later, and FILL never counts it; the next sample starts the new fill
    taken = 1
    complete, accept = fm.sample_cycles(taken, count)
    for load in range(complete - 3, accept + 4):
        stale = fm.keeps_old_count(load, taken)
        assert stale == (load >= complete)
        assert fm.fill_at(load + 1, [(taken, count)], load) == 0
        assert fm.fill_at(accept + 1, [(taken, count)], load) == int(not stale)
        assert fm.fill_at(accept, [(taken, count)], load) == 0
        following = [(taken, count), (taken + 1200, count + 1)]
        assert fm.fill_at(taken + 1300, following, load) == 2 - int(stale)

        model = fm.FeModel()
        beats = np.zeros(8, dtype=np.int64)
        model.run(beats[:4], writes=[] if stale else [(3, "SAMPLE_COUNT", 0x12345670)])
        if stale:
            assert model.write("SAMPLE_COUNT", 0x12345670)
        assert model.read("FILL") == int(not stale)
        assert model.read("SAMPLE_COUNT") == 0x12345670 + int(not stale)
        model.run(beats[4:])
        assert model.read("FILL") == 2 - int(stale)
        assert model.read("SAMPLE_COUNT") == 0x12345671 + int(not stale)
        # the sample of the old numbering is never readable
        assert model._state(0, model.newest) == ("gone" if stale else "ok")


def test_fill_reads_zero_after_a_load_and_ignores_earlier_samples():
    samples = [(1 + 400 * k, k) for k in range(5)]
    assert fm.fill_at(2000, samples) == 5
    assert fm.fill_at(1000, samples, load=900) == 0
    assert fm.fill_at(2000, samples, load=900) == 2
    model = fm.FeModel()
    model.run(np.zeros(20, dtype=np.int64))
    assert model.read("FILL") == 5
    assert model.write("SAMPLE_COUNT", 77) and model.read("FILL") == 0
    assert model.write("SAMPLE_COUNT", 0x12345678, strobe=0) and model.read("SAMPLE_COUNT") == 77


# classes in use

def pair_stream(spacings, start=1000.0, apart=3000.0):
    peaks = []
    for k, spacing in enumerate(spacings):
        peaks += [(start + apart * k, 3000.0), (start + apart * k + spacing, 3000.0)]
    return peak_stream(int(start + apart * len(spacings) + 1000), peaks)


def test_class_with_zero_length_is_not_in_use():
    settings = fm.Settings()
    settings.format_d[0], settings.format_n[0] = 200, 8
    settings.format_d[2] = 150
    assert fm.tolerances(settings)[2] is None and fm.tolerances(settings)[0] == 2
    sync = fm.Sync(settings)
    sync.settings.cluster_span = 64
    sync.start()
    corr_i, corr_q, metric = pair_stream([150, 200])
    events = feed_all(sync, np.arange(corr_i.size), corr_i, corr_q, metric, metric > 500**2)
    (record,) = records(events)
    assert record.format_class == 0 and record.length == 8 and record.sequence == 0
    assert record.second_time - record.first_time == 200
    assert [e.payload.time for e in events if e.kind == "unpaired"] == [1000, 1150]

    # the same class pairs once its N is written
    settings.format_n[2] = 8
    sync = fm.Sync(settings)
    sync.start()
    events = feed_all(sync, np.arange(corr_i.size), corr_i, corr_q, metric, metric > 500**2)
    assert [r.format_class for r in records(events)] == [2, 0]


def test_class_with_zero_length_has_no_part_in_the_ageing_span():
    settings = fm.Settings()
    settings.format_d[0], settings.format_n[0] = 200, 8
    settings.format_d[3] = 6144
    assert fm.ageing_span(settings) == 202
    settings.format_n[0] = 0
    assert fm.ageing_span(settings) == 0
    settings.format_n[0] = 8
    settings.cluster_span = 64

    # a pair that fits no class: each entry leaves after the sample 202 after its time, when
    # the next sample is 203 after it
    sync = fm.Sync(settings)
    sync.start()
    assert sync.span == 202
    corr_i, corr_q, metric = pair_stream([400])
    events = feed_all(sync, np.arange(corr_i.size), corr_i, corr_q, metric, metric > 500**2)
    unpaired = [e for e in events if e.kind == "unpaired"]
    assert [e.payload.time for e in unpaired] == [1000, 1400]
    assert [e.count for e in unpaired] == [1000 + 202, 1400 + 202]
    assert sync.span == 202


def test_float_model_follows_the_class_rule():
    import fe_float as ff
    settings = fm.Settings()
    settings.format_d[0], settings.format_n[0] = 200, 8
    settings.format_d[2] = 150
    settings.cluster_span = 64
    sync = ff.FloatSync(settings)
    sync.start()
    assert sync.span == 202
    corr_i, corr_q, metric = pair_stream([150, 200])
    events = feed_all(sync, np.arange(corr_i.size), corr_i, corr_q, metric, metric > 500**2)
    assert [r.format_class for r in records(events)] == [0]
    assert sum(e.kind == "unpaired" for e in events) == 2
