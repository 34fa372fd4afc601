import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import bf_field as bfd  # noqa: E402
import bf_float as bfl  # noqa: E402
import bf_model as bm  # noqa: E402

WRITE = 1
READ = 0
ALL = 0xF


# farrow table and taps

def test_farrow_table_parsed():
    order, frac, coef = bm.farrow_table()
    assert order == 6 and frac == 22
    assert coef.shape == (16, 7) and coef.dtype == np.int64
    assert coef[7, 0] == 4194364 and coef[15, 6] == 8741


def test_farrow_table_unparsable(tmp_path, monkeypatch):
    broken = tmp_path / "pkg.sv"
    broken.write_text("package enm_bf_farrow_pkg;\nendpackage\n")
    monkeypatch.setattr(bm, "FARROW_PKG", broken)
    bm.farrow_table.cache_clear()
    try:
        with pytest.raises(RuntimeError):
            bm.farrow_table()
    finally:
        monkeypatch.undo()
        bm.farrow_table.cache_clear()
    assert bm.farrow_table()[0] == 6


@pytest.mark.parametrize("weight", [0x0800, 1, -1, 16384, 32767, -32768, -12345])
def test_zero_fraction_is_a_centred_impulse(weight):
    for m in (0, 1, 192):
        expected = np.zeros(16, dtype=np.int64)
        expected[7] = weight
        assert np.array_equal(bm.taps(256 * m, weight, True), expected)


def test_muted_channel_is_zero():
    assert not np.any(bm.taps(300, 32767, False))
    bank = bm.tap_bank(np.full((8, 16), 300), np.full((8, 16), 4096), 0xFFFF & ~(1 << 5))
    assert not np.any(bank[:, 5])
    assert np.array_equal(bank[2, 4], bm.taps(300, 4096, True))


def test_taps_by_hand():
    # f = 128, weight 0x0800: Horner by hand on the table
    _, _, coef = bm.farrow_table()
    for j in (0, 7, 8, 15):
        acc = int(coef[j, 6])
        for p in range(5, -1, -1):
            acc = int(coef[j, p]) + ((acc * 128 + 128) >> 8)
        assert bm.taps(128, 0x0800, True)[j] == (acc * 0x0800 + (1 << 21)) >> 22
    assert list(bm.taps(128, 0x0800, True)[6:10]) == [-419, 1254, 1254, -419]


def test_tap_saturation(monkeypatch):
    # the committed table never saturates, so a larger coefficient stands in for one that would
    fake = np.zeros((256, 16), dtype=np.int64)
    fake[:, 7] = (1 << 23) - 1
    fake[:, 8] = -(1 << 23)
    monkeypatch.setattr(bm, "_horner_all", lambda: fake)
    t = bm.taps(0, 32767, True)
    assert t[7] == 32767 and t[8] == -32768
    t = bm.taps(0, -32768, True)
    assert t[7] == -32768 and t[8] == 32767


def test_table_never_saturates_a_tap():
    h = bm._horner_all()
    assert np.all(np.abs(h) < 1 << 23)
    for w in (32767, -32768):
        raw = (h * w + (1 << 21)) >> 22
        assert raw.max() <= 32767 and raw.min() >= -32768


def test_taps_range_checks():
    with pytest.raises(ValueError):
        bm.taps(49153, 0, True)
    with pytest.raises(ValueError):
        bm.taps(0, 32768, True)


# beams

def test_pass_beams_by_hand():
    history = np.zeros((16, 256), dtype=np.int64)
    taps = np.zeros((8, 16, 16), dtype=np.int64)
    delays = np.zeros((8, 16), dtype=np.int64)
    history[3, 12] = 1000
    history[4, 200] = -7
    taps[0, 3] = bm.taps(5 * 256, 16384, True)
    delays[0, 3] = 5
    taps[1, 4, 8] = 32767
    delays[1, 4] = 192
    taps[2, 3, 7] = -32768
    delays[2, 3] = 5
    y, clip = bm.pass_beams(history, taps, delays)
    assert y[0] == 500
    assert y[1] == (32767 * -7 + (1 << 14)) >> 15 == -7
    assert y[2] == -1000
    assert list(y[3:]) == [0] * 5 and not clip.any()


def test_pass_beams_saturate():
    history = np.full((16, 256), 32767, dtype=np.int64)
    taps = np.zeros((8, 16, 16), dtype=np.int64)
    taps[0, :, :] = 32767
    taps[1, :, :] = -32768
    taps[2, 0, 0] = 32767
    y, clip = bm.pass_beams(history, taps, np.zeros((8, 16), dtype=np.int64))
    assert y[0] == 32767 and y[1] == -32768 and y[2] == 32766
    assert list(clip) == [True, True] + [False] * 6


def test_broadside_beam_is_the_channel_sum_delayed_by_seven():
    rng = np.random.default_rng(4)
    x = rng.integers(-32768, 32768, (16, 600))
    bank = bm.tap_bank(np.zeros((8, 16)), np.full((8, 16), 0x0800), 0xFFFF)
    y, clip = bm.beam_stream(x, bank[0], np.zeros(16, dtype=np.int64))
    total = np.concatenate([np.zeros(7, dtype=np.int64), x.sum(axis=0)[:-7]])
    assert np.array_equal(y, (total * 2048 + (1 << 14)) >> 15)
    assert not clip.any()


def test_beam_stream_matches_pass_beams():
    rng = np.random.default_rng(5)
    x = rng.integers(-20000, 20000, (16, 400))
    delays = rng.integers(0, 49153, (8, 16))
    weights = rng.integers(-32768, 32768, (8, 16))
    bank = bm.tap_bank(delays, weights, 0xBFFF)
    for n in (0, 100, 250, 399):
        fill = min(n + 1, 256)
        history = np.zeros((16, 256), dtype=np.int64)
        history[:, :fill] = x[:, n::-1][:, :fill]
        y, clip = bm.pass_beams(history, bank, delays >> 8)
        for b in (0, 7):
            ys, cs = bm.beam_stream(x, bank[b], delays[b] >> 8)
            assert ys[n] == y[b] and cs[n] == clip[b]


def test_float_taps_follow_the_bit_exact_taps():
    for delay in (0, 77, 128, 255, 49152):
        exact = bm.taps(delay, 32767, True) / 32768.0
        assert np.max(np.abs(bfl.float_taps(delay, 32767 / 32768.0) - exact)) < 1.0 / 32768


def test_ideal_beam_of_a_steered_plane_wave():
    rng = np.random.default_rng(6)
    signal = bfd.band_signal(2048, 3000.0, rng)
    waves = bfd.plane_wave(signal, 35.0)
    delays, weights = bfd.steering(35.0)
    beam = bfl.ideal_beam(waves, delays, weights / 32768.0)
    arrival = bfd.arrival_delays(35.0)
    want = bfl.fft_delay(signal, arrival.max() - arrival.min() + 7)
    assert np.max(np.abs(beam - want)) < 0.01 * 3000


def test_sinc_delay_matches_the_fft_delay():
    rng = np.random.default_rng(11)
    signal = bfd.band_signal(4096, 1000.0, rng)
    long = np.tile(signal, 3)
    for delay in (0.0, 7.25, 30.6):
        got = bfl.sinc_delay(long, delay)[4096:8192]
        assert np.max(np.abs(got - bfl.fft_delay(signal, delay))) < 1e-3 * 1000


# flow

def commit_and_enable(at=0):
    """COMMIT with its access phase in at + 1, swap in at + 14401, ENABLE from at + 14404."""
    return [(at, WRITE, bm.REG_COMMIT, 1, ALL), (at + 14402, WRITE, bm.REG_CTRL, 1, ALL)]


ENABLED = 14404


def frame(first, values=None, last_at=15, count=16, spacing=1):
    values = list(range(1, 17)) if values is None else list(values)
    return [(first + spacing * k, values[k % 16], int(k == last_at)) for k in range(count)]


def read(cycle, addr):
    """A read whose access phase is in cycle."""
    return (cycle - 1, READ, addr, 0, 0)


def test_frames_with_the_line_free():
    rng = np.random.default_rng(7)
    values = rng.integers(-30000, 30000, (10, 16))
    beats = frame(15000)
    for k in range(10):
        beats += frame(20000 + 960 * k, values[k])
    out = bm.simulate(bm.Stimulus(end=30500, beats=beats, apb=commit_and_enable()))
    assert out.log["swaps"] == [14401]
    last = [20015 + 960 * k for k in range(10)]
    assert out.log["writes"] == [a + 1 for a in last]
    assert out.log["takes"] == [(a + 17, k) for k, a in enumerate(last)]
    assert [b[0] for b in out.beats] == [a + 17 + 64 * b + 75 for a in last for b in range(8)]
    assert [b[2] for b in out.beats] == list(range(8)) * 10
    assert [b[3] for b in out.beats] == [1] * 8 + [0] * 72
    assert [b[4] for b in out.beats] == ([0] * 7 + [1]) * 10

    # reset set: delay 0 and weight 1/16, so every beam is the channel sum of frame n - 7 over 16
    for n in range(10):
        want = (int(values[n - 7].sum()) * 2048 + (1 << 14)) >> 15 if n >= 7 else 0
        assert [b[1] for b in out.beats[8 * n:8 * n + 8]] == [want] * 8
    history = np.zeros((16, 256), dtype=np.int64)
    history[:, :10] = values[::-1].T
    reset_set = bm.generate_set([bm.ENTRY_RESET] * 128, 0xFF, 0xFFFF)
    y, _ = bm.pass_beams(history, reset_set.taps, reset_set.delays)
    assert [b[1] for b in out.beats[72:]] == list(y)


def test_enable_cleared_before_a_pass():
    # a frame written but not yet taken is discarded, and the busy pass drains
    beats = frame(15000) + frame(20000) + frame(20200)
    clear = 20215 + 10
    apb = commit_and_enable() + [(clear - 1, WRITE, bm.REG_CTRL, 0, ALL), read(clear + 2, bm.REG_STATUS),
                                 read(20032 + 522, bm.REG_STATUS), read(20032 + 523, bm.REG_STATUS)]
    out = bm.simulate(bm.Stimulus(end=24000, beats=beats, apb=apb))
    assert out.log["takes"] == [(20032, 0)]
    assert len(out.beats) == 8
    assert [r[1] for r in out.apb[-3:]] == [0b110, 0b110, 0b010]


def test_enable_set_again_restarts_the_fill():
    rng = np.random.default_rng(8)
    values = rng.integers(-30000, 30000, (12, 16))
    beats = frame(15000)
    for k in range(9):
        beats += frame(20000 + 960 * k, values[k])
    again = 20000 + 960 * 9
    beats += frame(again + 100) + frame(again + 1000, values[9]) + frame(again + 2000, values[10])
    apb = commit_and_enable() + [(again - 3, WRITE, bm.REG_CTRL, 0, ALL), (again - 1, WRITE, bm.REG_CTRL, 1, ALL)]
    out = bm.simulate(bm.Stimulus(end=again + 3000, beats=beats, apb=apb))
    passes = out.log["passes"]
    assert [p["fill"] for p in passes] == list(range(1, 10)) + [1, 2]
    assert [p["user"] for p in passes] == [1] + [0] * 8 + [1, 0]
    assert passes[8]["y"] == [(int(values[1].sum()) * 2048 + (1 << 14)) >> 15] * 8
    assert passes[10]["y"] == [0] * 8


def test_frames_before_alignment_are_discarded():
    # beats from ENABLED up to the first TLAST align, the next beat starts a frame
    beats = frame(ENABLED - 5, count=16) + frame(16000)
    out = bm.simulate(bm.Stimulus(end=17000, beats=beats, apb=commit_and_enable()))
    assert out.log["takes"] == [(16015 + 17, 0)]
    beats = [(ENABLED + 3, 5, 1)] + frame(ENABLED + 4)
    out = bm.simulate(bm.Stimulus(end=17000, beats=beats, apb=commit_and_enable()))
    assert out.log["takes"] == [(ENABLED + 4 + 15 + 17, 0)]


def test_overrun_at_the_first_beat():
    a0 = 20000
    beats = frame(15000)
    for k in range(4):
        beats += frame(a0 + 100 * k)
    beats += frame(a0 + 559) + frame(a0 + 600)
    apb = commit_and_enable() + [read(a0 + 301, bm.REG_COUNTER_BASE), read(a0 + 302, bm.REG_COUNTER_BASE)]
    out = bm.simulate(bm.Stimulus(end=24000, beats=beats, apb=apb))
    # frame B is written after the first pass, frame D at a0 + 300 finds B and C held
    assert out.log["writes"][:2] == [a0 + 16, a0 + 544]
    assert out.log["overruns"] == [a0 + 301, a0 + 560]
    assert [r[1] for r in out.apb[2:]] == [0, 1]
    assert len(out.log["takes"]) == 4
    assert not out.log["frame_errors"]


def test_early_and_missing_tlast():
    beats = frame(15000)
    beats += frame(20000, last_at=4, count=5)
    beats += frame(20005)
    beats += frame(21000, last_at=99, count=16)
    beats += frame(21016)
    beats += frame(22000)
    apb = commit_and_enable() + [read(20005, bm.REG_COUNTER_BASE + 4), read(20007, bm.REG_COUNTER_BASE + 4)]
    out = bm.simulate(bm.Stimulus(end=25000, beats=beats, apb=apb))
    assert out.log["frame_errors"] == [20005, 21016]
    assert [f for _, f in out.log["takes"]] == [0, 1]
    assert out.log["takes"][0][0] == 20020 + 17
    assert out.log["takes"][1][0] == 22015 + 17
    assert [(r[0], r[1]) for r in out.apb[2:]] == [(20005, 0), (20007, 1)]
    users = [b[3] for b in out.beats]
    assert users == [1] * 16


def test_drop_with_a_stalled_sink_marks_the_next_group():
    beats = frame(15000)
    for k in range(7):
        beats += frame(20000 + 960 * k)
    stalls = [(0, 20000 + 960 * 4 + 600)]
    out = bm.simulate(bm.Stimulus(end=30000, beats=beats, apb=commit_and_enable(), stalls=stalls))
    starts = [p for p, _ in out.log["takes"]]
    assert len(starts) == 7
    assert out.log["drops"] == [starts[4]]
    groups = [out.beats[8 * g:8 * g + 8] for g in range(len(out.beats) // 8)]
    assert len(groups) == 6
    assert [g[0][3] for g in groups] == [1, 0, 0, 0, 1, 0]
    assert [b[0] for b in out.beats[:32]] == list(range(stalls[0][1] + 1, stalls[0][1] + 33))
    assert [b[0] for b in groups[4]] == [starts[5] + 64 * b + 75 for b in range(8)]


def test_swap_held_by_a_running_pass():
    # generation is done inside the pass of the frame at 30000, so the swap waits for its end
    beats = frame(15000) + frame(16000) + frame(30000) + frame(40000)
    c = 30100 - bm.GEN_CYCLES
    apb = commit_and_enable() + [(c - 3, WRITE, bm.steer_address(0, 0), bm.steer_value(256, 0x4000), ALL),
                                 (c - 1, WRITE, bm.REG_COMMIT, 1, ALL)]
    out = bm.simulate(bm.Stimulus(end=42000, beats=beats, apb=apb))
    assert [r[0] for r in out.apb[-2:]] == [c - 2, c]
    running = 30015 + 17
    assert out.log["swaps"] == [14401, running + 512]
    assert [p for p, _ in out.log["takes"]] == [16015 + 17, running, 40015 + 17]
    groups = [out.beats[8 * g:8 * g + 8] for g in range(3)]
    assert [g[0][3] for g in groups] == [1, 0, 1]
    entries = [bm.ENTRY_RESET] * 128
    history = np.zeros((16, 256), dtype=np.int64)
    history[:, :3] = np.arange(1, 17)[:, None]
    old = bm.generate_set(entries, 0xFF, 0xFFFF)
    entries[0] = bm.steer_value(256, 0x4000)
    new = bm.generate_set(entries, 0xFF, 0xFFFF)
    history[:, 2] = 0
    assert [b[1] for b in groups[1]] == list(bm.pass_beams(history, old.taps, old.delays)[0])
    history[:, 2] = history[:, 1]
    assert [b[1] for b in groups[2]] == list(bm.pass_beams(history, new.taps, new.delays)[0])


def test_swap_and_pass_in_the_same_cycle():
    a = 40015
    c = a + 17 - bm.GEN_CYCLES
    beats = frame(15000) + frame(16000) + frame(40000)
    apb = commit_and_enable() + [(c - 1, WRITE, bm.REG_COMMIT, 1, ALL),
                                 read(a + 17, bm.REG_STATUS), read(a + 19, bm.REG_STATUS)]
    out = bm.simulate(bm.Stimulus(end=42000, beats=beats, apb=apb))
    assert out.log["swaps"] == [14401, a + 17]
    assert [p for p, _ in out.log["takes"]] == [16015 + 17, a + 18]
    assert [r[1] for r in out.apb[-2:]] == [0b011, 0b010]


def test_commit_refusals_while_pending():
    apb = [(0, WRITE, bm.REG_COMMIT, 1, ALL),
           (1, WRITE, bm.REG_COMMIT, 1, ALL),
           (1, WRITE, bm.REG_COMMIT, 0, ALL),
           (1, WRITE, bm.REG_BEAM_MASK, 1, ALL),
           (1, WRITE, bm.steer_address(3, 4), 5, ALL),
           (1, WRITE, bm.REG_CTRL, 1, ALL),
           (1, WRITE, bm.REG_METER_WINDOW, 4, ALL),
           (14400, WRITE, bm.REG_CTRL, 1, ALL),
           (14400, WRITE, bm.REG_BEAM_MASK, 1, ALL)]
    out = bm.simulate(bm.Stimulus(end=14500, apb=apb))
    assert [r[0] for r in out.apb] == [1, 3, 5, 7, 9, 11, 13, 14401, 14403]
    assert [r[2] for r in out.apb] == [0, 1, 0, 1, 1, 1, 0, 1, 0]


def test_register_write_rules():
    apb = [(0, WRITE, bm.REG_BEAM_MASK, 0x100, 0x2),
           (0, WRITE, bm.REG_BEAM_MASK, 0x00, 0x1),
           (0, WRITE, bm.REG_BEAM_MASK, 0x5A, 0x1),
           (0, WRITE, bm.REG_METER_WINDOW, 17, ALL),
           (0, WRITE, bm.REG_METER_WINDOW, 0x23, ALL),
           (0, WRITE, bm.REG_METER_WINDOW, 16, 0),
           (0, WRITE, bm.steer_address(1, 1), 0x1234C001, ALL),
           (0, WRITE, bm.steer_address(1, 1), 0x12340001, 0x3),
           (0, WRITE, bm.steer_address(1, 1), 0x1234C000, ALL),
           (0, WRITE, bm.REG_VERSION, 0, ALL),
           (0, WRITE, bm.REG_CHAN_MASK + 1, 0, ALL),
           (0, READ, 0x02C, 0, 0),
           (0, READ, bm.REG_BEAM_MASK, 0, 0),
           (0, READ, bm.REG_METER_WINDOW, 0, 0),
           (0, READ, bm.REG_VERSION, 0, 0),
           (0, READ, bm.REG_COMMIT, 0, 0)]
    out = bm.simulate(bm.Stimulus(end=200, apb=apb))
    errors = [r[2] for r in out.apb]
    assert errors[:11] == [0, 1, 0, 1, 1, 0, 1, 1, 0, 1, 1]
    assert out.apb[11][2] == 1
    assert [r[1] for r in out.apb[12:]] == [0x5A, 10, 0x100, 0]


def test_steer_read_takes_three_access_cycles():
    address = bm.steer_address(7, 15)
    apb = [(10, READ, address, 0, 0),
           (10, WRITE, address, bm.steer_value(49152, -3), ALL),
           (10, READ, address, 0, 0),
           (10, READ, bm.REG_STATUS, 0, 0)]
    out = bm.simulate(bm.Stimulus(end=100, apb=apb))
    assert out.apb == [(13, 0x08000000, 0), (15, 0, 0), (19, 0xFFFDC000, 0), (21, 0, 0)]


def clear_around_event(offset, register, value, result):
    # framing error beat in cycle e - 1 gives the event in e; the clear's access phase is e + offset
    e = 20005
    beats = frame(15000) + frame(20000, last_at=4, count=5)
    apb = commit_and_enable() + [read(e - 3, result), (e + offset - 1, WRITE, register, value, ALL),
                                 read(e + 5, result)]
    out = bm.simulate(bm.Stimulus(end=e + 100, beats=beats, apb=apb))
    assert out.log["frame_errors"] == [e]
    assert [r[0] for r in out.apb[2:]] == [e - 3, e + offset, e + 5]
    return out.apb[2][1], out.apb[4][1]


@pytest.mark.parametrize("offset, counter, cause", [(-1, 1, 2), (0, 0, 2), (1, 0, 0)])
def test_clear_meets_event(offset, counter, cause):
    assert clear_around_event(offset, bm.REG_COUNTER_CLEAR, 0x2, bm.REG_COUNTER_BASE + 4) == (0, counter)
    before, after = clear_around_event(offset, bm.REG_IRQ_STATUS, 0x2, bm.REG_IRQ_STATUS)
    assert (before & 0x2, after & 0x2) == (0, cause)


def test_clear_in_the_event_cycle_keeps_the_cause():
    b = 20004
    e = b + 1
    beats = frame(15000) + frame(20000, last_at=4, count=5)
    apb = commit_and_enable() + [(e - 1, WRITE, bm.REG_IRQ_STATUS, 0x12, ALL),
                                 (e + 1, READ, bm.REG_IRQ_STATUS, 0, 0)]
    out = bm.simulate(bm.Stimulus(end=e + 100, beats=beats, apb=apb))
    assert out.apb[-2][0] == e
    assert out.apb[-1][1] == 0x2


def test_irq_follows_the_enabled_causes():
    b = 20004
    beats = frame(15000) + frame(20000, last_at=4, count=5)
    apb = commit_and_enable() + [(20000, WRITE, bm.REG_IRQ_ENABLE, 0x2, ALL),
                                 (21000, WRITE, bm.REG_IRQ_STATUS, 0x2, ALL)]
    out = bm.simulate(bm.Stimulus(end=22000, beats=beats, apb=apb))
    assert out.irq == [(0, 0), (b + 2, 1), (21002, 0)]


def test_access_across_reset():
    apb = [(5, WRITE, bm.REG_IRQ_ENABLE, 0x3F, ALL),
           (5, READ, bm.REG_IRQ_ENABLE, 0, 0),
           (9, READ, bm.steer_address(0, 0), 0, 0),
           (20, READ, bm.REG_VERSION, 0, 0),
           (30, WRITE, bm.REG_IRQ_ENABLE, 0x01, ALL),
           (31, READ, bm.REG_IRQ_ENABLE, 0, 0)]
    resets = [(11, 20), (29, 30)]
    out = bm.simulate(bm.Stimulus(end=100, apb=apb, resets=resets))
    assert out.apb[0] == (6, 0, 0)
    assert out.apb[1] == (8, 0x3F, 0)
    # steer read set up in 9, access from 10, reset from 11: completes empty in 21
    assert out.apb[2] == (21, 0, 0)
    assert out.apb[3] == (23, 0x100, 0)
    # setup in reset: empty completion in the first cycle after it
    assert out.apb[4] == (31, 0, 0)
    assert out.apb[5] == (33, 0, 0)


def test_reset_in_mid_run():
    beats = frame(15000)
    for k in range(3):
        beats += frame(20000 + 960 * k)
    apb = commit_and_enable() + [read(21500, bm.REG_STATUS), read(21600, bm.REG_STATUS),
                                 read(21600 + 3, bm.steer_address(0, 0))]
    out = bm.simulate(bm.Stimulus(end=24000, beats=beats, apb=apb, resets=[(21100, 21104)]))
    assert out.apb[-3][1] == 0
    assert out.apb[-2][1] == 0
    assert out.apb[-1][1] == 0x08000000
    assert len(out.log["takes"]) == 2
    assert all(b[0] < 21100 for b in out.beats)


def test_meter_window_latch():
    beats = frame(15000)
    rng = np.random.default_rng(9)
    frames = rng.integers(-3000, 3000, (16, 16))
    for k in range(16):
        beats += frame(20000 + 960 * k, frames[k])
    apb = commit_and_enable() + [(15000, WRITE, bm.REG_METER_WINDOW, 4, ALL)]
    starts = [20015 + 17 + 960 * k for k in range(16)]
    latch = starts[-1] + 526
    apb += [read(latch, bm.REG_METER_SEQ), read(latch + 1, bm.REG_METER_SEQ),
            read(latch + 2, bm.REG_METER_CHAN_BASE + 4 * 3)]
    out = bm.simulate(bm.Stimulus(end=latch + 100, beats=beats, apb=apb))
    assert out.log["latches"] == [latch]
    assert [r[1] for r in out.apb[-3:-1]] == [0, 1]
    assert out.apb[-1][1] == int(np.sum(frames[:, 3].astype(np.int64) ** 2)) >> 4


def test_simulate_is_fast():
    import time
    rng = np.random.default_rng(10)
    beats = frame(15000)
    for k in range(100):
        beats += frame(20000 + 960 * k, rng.integers(-32768, 32768, 16))
    began = time.time()
    out = bm.simulate(bm.Stimulus(end=20000 + 960 * 100 + 1000, beats=beats, apb=commit_and_enable()))
    assert len(out.beats) == 800
    assert time.time() - began < 10


@pytest.mark.parametrize("early, dropped", [(1, False), (0, True)])
def test_group_place_held_through_its_last_beat(early, dropped):
    beats = frame(15000)
    for k in range(5):
        beats += frame(20000 + 960 * k)
    fifth = 20015 + 960 * 4 + 17
    stalls = [(0, fifth - early - 8)]
    out = bm.simulate(bm.Stimulus(end=26000, beats=beats, apb=commit_and_enable(), stalls=stalls))
    assert out.beats[7][0] == fifth - early and out.beats[7][4] == 1
    assert out.log["drops"] == ([fifth] if dropped else [])


def test_meter_restarts_after_a_swap():
    beats = frame(15000)
    for k in range(40):
        beats += frame(20000 + 960 * k)
    starts = [20015 + 17 + 960 * k for k in range(40)]
    c = starts[20] + 600 - bm.GEN_CYCLES
    apb = commit_and_enable() + [(15000, WRITE, bm.REG_METER_WINDOW, 4, ALL), (c - 1, WRITE, bm.REG_COMMIT, 1, ALL)]
    out = bm.simulate(bm.Stimulus(end=starts[-1] + 1000, beats=beats, apb=apb))
    assert out.log["swaps"][1] == starts[20] + 600
    # windows of 16 passes: the second is abandoned at the swap, the third starts at pass 21
    assert out.log["latches"] == [starts[15] + 526, starts[36] + 526]
