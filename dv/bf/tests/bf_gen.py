#!/usr/bin/env python3
"""Stimulus and expected outcome of one beamformer top-level test, from the reference model."""

import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "bf" / "model"))

import bf_model as bm  # noqa: E402
import bf_corner_scenes  # noqa: E402

CHANNELS = bm.CHANNELS
BEAMS = bm.BEAMS
ALL_CAUSES = 0x3F
FRAME = 960
COMMIT_CYCLES = bm.GEN_CYCLES

# cycle targets
LATENCY_LIMIT = 640
COMMIT_LIMIT = 16384

# register offsets
VERSION = bm.REG_VERSION
CTRL = bm.REG_CTRL
COMMIT = bm.REG_COMMIT
STATUS = bm.REG_STATUS
BEAM_MASK = bm.REG_BEAM_MASK
CHAN_MASK = bm.REG_CHAN_MASK
METER_WINDOW = bm.REG_METER_WINDOW
METER_SEQ = bm.REG_METER_SEQ
IRQ_STATUS = bm.REG_IRQ_STATUS
IRQ_ENABLE = bm.REG_IRQ_ENABLE
COUNTER_CLEAR = bm.REG_COUNTER_CLEAR
OVERRUNS = bm.REG_COUNTER_BASE
FRAME_ERRS = bm.REG_COUNTER_BASE + 4
DROPS = bm.REG_COUNTER_BASE + 8
CLIPS = bm.REG_COUNTER_BASE + 12
COUNTERS = [OVERRUNS, FRAME_ERRS, DROPS, CLIPS]


def meter_chan(channel):
    return bm.REG_METER_CHAN_BASE + 4 * channel


def meter_beam(beam):
    return bm.REG_METER_BEAM_BASE + 4 * beam


def steer(beam, channel):
    return bm.steer_address(beam, channel)


REGISTERS = ([VERSION, CTRL, COMMIT, STATUS, BEAM_MASK, CHAN_MASK, METER_WINDOW, METER_SEQ,
              IRQ_STATUS, IRQ_ENABLE, COUNTER_CLEAR] + COUNTERS
             + [meter_chan(c) for c in range(CHANNELS)] + [meter_beam(b) for b in range(BEAMS)])


class SceneError(Exception):
    pass


def field_module():
    import bf_field
    return bf_field


# stimulus under construction

class Scene:
    def __init__(self, name, seed):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.beats = {}
        self.apb = []
        self.stalls = []
        self.resets = []
        self.end = None
        self.notes = []
        self.targets = []
        self.checks = []
        self.apb_free = 0
        self.frame_number = 0
        self.signal = None
        self.frame_last = []

    # converter

    def noise_frame(self, rms=2000.0):
        return np.clip(np.round(self.rng.standard_normal(CHANNELS) * rms), -32768, 32767)

    def frame_samples(self):
        number = self.frame_number
        self.frame_number += 1
        if self.signal is None:
            return self.noise_frame()
        return self.signal[:, number % self.signal.shape[1]]

    def beat(self, cycle, data, last):
        cycle = int(cycle)
        if cycle in self.beats:
            raise SceneError(f"two input beats in cycle {cycle}")
        self.beats[cycle] = (int(data), int(last))

    def frame(self, start, spread=1, fault=None, samples=None):
        """One frame from start; fault: ('early', k), 'missing' or None. Returns its last cycle."""
        values = self.frame_samples() if samples is None else samples
        count = CHANNELS
        last_on = CHANNELS - 1
        if isinstance(fault, tuple) and fault[0] == "early":
            count = fault[1]
            last_on = fault[1] - 1
        elif fault == "missing":
            last_on = -1
        elif fault is not None:
            raise SceneError(f"unknown framing fault {fault}")
        cycle = start
        for k in range(count):
            cycle = start + k * spread
            self.beat(cycle, values[k], k == last_on)
        if fault is None:
            self.frame_last.append(cycle)
        return cycle

    def stream(self, start, stop, period=FRAME, spread=1, faults=None):
        """Frames from start every period while a frame fits before stop. Returns the next start."""
        faults = faults or {}
        index = 0
        cycle = start
        while cycle + (CHANNELS - 1) * spread < stop:
            self.frame(cycle, spread, faults.get(index))
            index += 1
            cycle += period
        return cycle

    # register accesses, each planned from the APB sequencing without resets

    def access(self, write, addr, data=0, strobe=0xF, at=None):
        request = self.apb_free if at is None else int(at)
        if self.apb:
            request = max(request, self.apb[-1][0])
        setup = max(request, self.apb_free)
        length = bm.STEER_READ_CYCLES if bm.is_steer_read(write, addr) else 1
        self.apb.append((request, int(write), addr, data & 0xFFFFFFFF, strobe))
        self.apb_free = setup + length + 1
        return setup + length

    def write(self, addr, data, strobe=0xF, at=None):
        return self.access(1, addr, data, strobe, at)

    def read(self, addr, at=None):
        return self.access(0, addr, 0, 0, at)

    def write_in(self, cycle, addr, data, strobe=0xF):
        """A write whose access phase is exactly in cycle."""
        if self.apb_free > cycle - 1:
            raise SceneError(f"APB busy for a write in cycle {cycle}")
        return self.write(addr, data, strobe, at=cycle - 1)

    def read_in(self, cycle, addr):
        if self.apb_free > cycle - 1:
            raise SceneError(f"APB busy for a read in cycle {cycle}")
        return self.read(addr, at=cycle - 1)

    def idle_until(self, cycle):
        self.apb_free = max(self.apb_free, int(cycle))

    def program(self, entries=None, beam_mask=None, chan_mask=None, at=None):
        if at is not None:
            self.idle_until(at)
        if entries is not None:
            for index, value in enumerate(entries):
                self.write(bm.REG_STEER_BASE + 4 * index, int(value))
        if beam_mask is not None:
            self.write(BEAM_MASK, beam_mask)
        if chan_mask is not None:
            self.write(CHAN_MASK, chan_mask)

    def commit(self, at=None):
        return self.write(COMMIT, 1, at=at)

    def enable(self, at=None):
        return self.write(CTRL, 1, at=at)

    def disable(self, at=None):
        return self.write(CTRL, 0, at=at)

    def read_all(self, at=None):
        if at is not None:
            self.idle_until(at)
        for addr in REGISTERS:
            self.read(addr)

    def read_counters(self, at=None):
        if at is not None:
            self.idle_until(at)
        for addr in COUNTERS + [IRQ_STATUS, STATUS]:
            self.read(addr)

    def bring_up(self, entries=None, beam_mask=None, chan_mask=None, irq_enable=ALL_CAUSES,
                 window=None):
        """Steering, commit and enable: returns (commit cycle, enable cycle)."""
        if irq_enable is not None:
            self.write(IRQ_ENABLE, irq_enable)
        if window is not None:
            self.write(METER_WINDOW, window)
        self.program(entries, beam_mask, chan_mask)
        commit = self.commit()
        enable = self.enable(at=commit + COMMIT_CYCLES + 1)
        return commit, enable

    # others

    def stall(self, first, last):
        self.stalls.append((int(first), int(last)))

    def reset(self, first, last):
        self.resets.append((int(first), int(last)))

    def note(self, text):
        self.notes.append(text)

    def check(self, function, message, full=False):
        """A condition on the model's outcome that the scenario needs to cover its case."""
        self.checks.append((function, message, full))

    # model

    def stimulus(self, end):
        beats = [(cycle, data, last) for cycle, (data, last) in sorted(self.beats.items())
                 if cycle < end]
        apb = sorted(self.apb, key=lambda access: access[0])
        return bm.Stimulus(end=int(end), beats=beats, apb=apb,
                           stalls=sorted(self.stalls), resets=sorted(self.resets))

    def probe(self, end):
        """The model's outcome of the stimulus so far, up to end."""
        saved = self.apb
        self.apb = [access for access in self.apb if access[0] < end - 8]
        try:
            return bm.simulate(self.stimulus(end))
        finally:
            self.apb = saved

    def default_end(self):
        last = [self.apb_free + 40]
        if self.beats:
            last.append(max(self.beats) + 1200)
        last += [span[1] + 1200 for span in self.stalls + self.resets]
        return max(last)


# steering helpers

def uniform_entries(delay=0, weight=0x0800):
    return [bm.steer_value(delay, weight)] * (BEAMS * CHANNELS)


def bearing_entries(bearings, weights=None):
    field = field_module()
    entries = []
    for beam in range(BEAMS):
        entries += field.steering_entries(bearings[beam % len(bearings)], weights)
    return entries


def scene_field(scene, frames, bearings, levels=None, snr_db=10.0, dead=()):
    field = field_module()
    levels = [-20.0] * len(bearings) if levels is None else levels
    samples, _ = field.field(frames, bearings, levels, snr_db, scene.rng, dead=dead)
    return samples


def moving_field(scene, frames, first, last, segments):
    """A source that steps from one bearing to another over the frames."""
    field = field_module()
    length = frames // segments
    parts = []
    for index in range(segments):
        bearing = first + (last - first) * index / max(segments - 1, 1)
        signal = field.band_signal(length, field.dbfs_rms(-20.0), scene.rng)
        wave = field.plane_wave(signal, bearing)
        noise = field.band_signal(length, field.dbfs_rms(-40.0), scene.rng, count=CHANNELS)
        parts.append(wave + noise)
    return field.quantize(np.concatenate(parts, axis=1))


def random_entries(rng, delay_max=bm.DELAY_MAX, weight_max=0x1000):
    delays = rng.integers(0, delay_max + 1, size=BEAMS * CHANNELS)
    weights = rng.integers(-weight_max, weight_max + 1, size=BEAMS * CHANNELS)
    return [bm.steer_value(d, w) for d, w in zip(delays, weights)]


def takes(outcome):
    return [t for t, _ in outcome.log["takes"]]


def clip_cycles(outcome):
    return [t for t, _ in outcome.log["clips"]]


def pass_of_frame(last_beat):
    """Pass start of a frame on a free line, from the pass schedule."""
    return last_beat + 17


# scenarios

def scene_broadside(s):
    frames = 48
    s.signal = scene_field(s, 64, [0.0])
    s.stream(0, 16 * FRAME + frames * FRAME)
    _, enable = s.bring_up(window=4)
    s.read_all(at=enable + frames * FRAME - 600)
    s.check(lambda o: len(takes(o)) >= frames - 4, "passes run")
    s.check(lambda o: len(o.log["latches"]) >= 2, "meter windows latched")


def scene_steered(s):
    bearings = [-55.0, -35.0, -20.0, -7.5, 5.0, 17.0, 33.0, 50.0]
    s.signal = scene_field(s, 128, [-35.0, 33.0], levels=[-20.0, -26.0], snr_db=20.0)
    s.stream(0, 16 * FRAME + 44 * FRAME)
    _, enable = s.bring_up(entries=bearing_entries(bearings), window=4)
    s.read_all(at=enable + 44 * FRAME - 600)
    for beam in range(BEAMS):
        s.read(steer(beam, CHANNELS - 1))
    s.check(lambda o: len(o.log["latches"]) >= 2, "meter windows latched")


def scene_fan_moving(s):
    bearings = [-52.5 + 15.0 * b for b in range(BEAMS)]
    frames = 56
    s.signal = moving_field(s, 64 * 8, -60.0, 60.0, 8)
    s.stream(0, 16 * FRAME + frames * FRAME, period=FRAME)
    _, enable = s.bring_up(entries=bearing_entries(bearings), window=4)
    s.read_all(at=enable + frames * FRAME - 600)
    s.check(lambda o: len(o.beats) >= BEAMS * (frames - 4), "a group per frame")


def scene_dead_element(s):
    dead = 5
    s.signal = scene_field(s, 64, [20.0], dead=(dead,))
    s.stream(0, 16 * FRAME + 40 * FRAME)
    _, enable = s.bring_up(entries=bearing_entries([20.0, -20.0, 0.0, 45.0]),
                           chan_mask=0xFFFF & ~(1 << dead), window=4)
    s.read(CHAN_MASK)
    s.read_all(at=enable + 40 * FRAME - 600)


def scene_commit_midstream(s):
    s.stream(0, 16 * FRAME + 38 * FRAME)
    _, enable = s.bring_up(entries=bearing_entries([-30.0, 30.0]), window=4)
    s.program(bearing_entries([10.0, -45.0, 0.0, 60.0]), beam_mask=0xF5, at=enable + 3 * FRAME)
    commit = s.commit()
    s.read(STATUS, at=commit + 2000)
    s.read(STATUS, at=commit + COMMIT_CYCLES + 700)
    s.read_all(at=commit + COMMIT_CYCLES + 6 * FRAME)

    def new_set_marked(o):
        swaps = [t for t in o.log["swaps"] if t > commit]
        if not swaps:
            return False
        after = [beat for beat in o.beats if beat[0] > swaps[0] + 75]
        return bool(after) and after[0][3] == 1 and len(o.beats) > 0
    s.check(new_set_marked, "the first group of the new set is marked")
    s.check(lambda o: any(enable < t for t in o.log["swaps"]), "a swap while enabled")


def scene_br1_disable_at_swap(s):
    period = FRAME
    s.stream(0, 16 * FRAME + 40 * FRAME, period=period)
    _, enable = s.bring_up(entries=bearing_entries([0.0, 40.0]))

    # pass k of the stream, generation ends 100 cycles into it, ENABLE cleared 50 cycles into it
    last_beats = [t for t in s.frame_last if t > enable + 2 * FRAME]
    pass_k = pass_of_frame(last_beats[18])
    commit = pass_k + 100 - COMMIT_CYCLES
    s.program(bearing_entries([-40.0, 10.0]), at=commit - 300)
    s.commit(at=commit - 1)
    if s.apb_free != commit + 1:
        raise SceneError("COMMIT not placed")
    s.read_in(pass_k + 20, STATUS)
    s.write_in(pass_k + 50, CTRL, 0)
    s.read_in(pass_k + 120, STATUS)
    s.write_in(pass_k + 200, COMMIT, 1)
    s.read_in(pass_k + 300, STATUS)
    s.read_in(pass_k + 513, STATUS)
    s.write_in(pass_k + 530, COMMIT, 1)
    s.read_in(pass_k + 540, STATUS)
    s.enable(at=pass_k + 600)
    s.read_all(at=pass_k + 5 * FRAME)

    def swap_after_pass(o):
        return any(t >= pass_k + 512 and t <= pass_k + 513 for t in o.log["swaps"])
    s.check(lambda o: pass_k in takes(o), "pass k starts where planned")
    s.check(swap_after_pass, "the swap waits for the end of pass k")


def scene_br1_enable_before_swap(s):
    s.stream(0, 16 * FRAME + 36 * FRAME)
    _, enable = s.bring_up(entries=bearing_entries([15.0, -15.0]))
    disable = s.disable(at=enable + 4 * FRAME)
    s.program(bearing_entries([50.0, -5.0, 25.0]), beam_mask=0x7F, at=disable + 10)

    # COMMIT while disabled, ENABLE set 9,000 cycles later, generation ending 200 cycles into a pass
    last = next(a for a in s.frame_last
                if pass_of_frame(a) + 200 - COMMIT_CYCLES > s.apb_free + 2)
    pass_j = pass_of_frame(last)
    commit = pass_j + 200 - COMMIT_CYCLES
    s.write_in(commit, COMMIT, 1)
    s.read(STATUS)
    s.enable(at=commit + 9000)
    s.read_in(commit + COMMIT_CYCLES + 1, STATUS)
    s.read_in(pass_j + 513, STATUS)
    s.read_all(at=commit + COMMIT_CYCLES + 6 * FRAME)
    s.check(lambda o: pass_j in takes(o), "a pass runs as generation ends")
    s.check(lambda o: pass_j + 512 in o.log["swaps"], "the swap waits for that pass to end")


def scene_br2_disable_before_pass(s):
    s.stream(0, 16 * FRAME + 40 * FRAME)
    _, enable = s.bring_up()
    last_beats = [t for t in s.frame_last if t > enable + 2 * FRAME]

    # clear in W + 14 (write in progress), W + 15 (frame written, not taken), W + 16 (taken)
    for round_index, offset in enumerate((14, 15, 16, 13)):
        last = last_beats[4 + 5 * round_index]
        write_start = last + 1
        s.write_in(write_start + offset, CTRL, 0)
        s.read_in(write_start + offset + 3, STATUS)
        s.enable(at=last + 2 * FRAME - 400)
    s.read_all(at=last_beats[26])
    s.check(lambda o: len(o.log["aborted"]) >= 1, "a line write abandoned")
    s.check(lambda o: len(o.log["writes"]) > len(takes(o)), "a written frame discarded untaken")


def scene_br3_toggle_in_pass(s):
    s.stream(0, 16 * FRAME + 40 * FRAME)
    _, enable = s.bring_up(window=4)
    last_beats = [t for t in s.frame_last if t > enable + 2 * FRAME]

    # cleared and set again 100 cycles in, late in the run, and in the busy tail
    for index, offset in ((3, 100), (9, 500), (15, 515), (21, 2)):
        start = pass_of_frame(last_beats[index])
        s.write_in(start + offset, CTRL, 0)
        s.write_in(start + offset + 2, CTRL, 1)
        s.read(STATUS)
    s.read_all(at=last_beats[28])
    s.check(lambda o: len(o.log["latches"]) >= 1, "a meter window latched")


def scene_br4_overrun(s):
    _, enable = s.bring_up()
    start = s.stream(0, enable + 6 * FRAME)
    start = s.stream(start, start + 12 * 300, period=300)
    start = s.stream(start + FRAME, start + FRAME + 12 * 300, period=300, spread=18)
    start = s.stream(start + 100, start + 8 * 545, period=545)
    start = s.stream(start, start + 6 * FRAME)
    s.read_counters(at=start - FRAME)
    s.check(lambda o: len(o.log["overruns"]) >= 4, "overruns")


def scene_br5_swap_fifo_full(s):
    s.stream(0, 16 * FRAME + 46 * FRAME)
    _, enable = s.bring_up(entries=bearing_entries([0.0, 30.0]))

    # m_beam stalled over a swap so that the first pass of the new set is dropped
    s.program(bearing_entries([-30.0, 0.0, 45.0]), at=enable + 2 * FRAME)
    commit = s.commit()
    swap = commit + COMMIT_CYCLES
    stall_first = swap - 6 * FRAME
    stall_last = swap + 2 * FRAME
    s.stall(stall_first, stall_last)
    s.read_counters(at=stall_last + 100)

    # then an overrun, marking the next group
    tail = [t for t in s.frame_last if t > stall_last + 4 * FRAME]
    s.stream(tail[0] + 300, tail[0] + 300 + 3 * 300, period=300)
    s.read_counters(at=tail[0] + 8 * FRAME)

    def swap_drop(o):
        swaps = [t for t in o.log["swaps"] if t > commit]
        return any(any(t > S for t in takes(o)) and
                   min(t for t in takes(o) if t > S) in o.log["drops"] for S in swaps)
    s.check(swap_drop, "the first pass after the swap drops its group")
    s.check(lambda o: len(o.log["overruns"]) >= 1, "an overrun")


def scene_br5_marks(s):
    _, enable = s.bring_up()
    start = s.stream(0, enable + 4 * FRAME)
    start = s.stream(start, start + 10 * 250, period=250)
    start = s.stream(start + FRAME, start + 4 * FRAME, faults={1: ("early", 6)})
    start = s.stream(start, start + 4 * FRAME, faults={1: "missing"})
    start = s.stream(start, start + 6 * FRAME)
    first_pass = pass_of_frame(s.frame_last[-5])
    s.stall(first_pass, first_pass + 5 * FRAME)
    start = s.stream(start, start + 6 * FRAME)
    s.read_counters(at=start - FRAME)
    s.check(lambda o: len(o.log["drops"]) >= 1 and len(o.log["overruns"]) >= 1
            and len(o.log["frame_errors"]) >= 2, "drop, overrun and framing errors")


def scene_br6_framing(s):
    _, enable = s.bring_up(window=4)
    start = s.stream(0, enable + FRAME)
    faults = {2: ("early", 5), 4: ("early", 1), 6: "missing", 9: ("early", 15), 12: "missing",
              13: ("early", 1), 16: ("early", 2)}
    start = s.stream(start, start + 20 * FRAME, faults=faults)
    start = s.stream(start, start + 8 * FRAME, spread=37, faults={2: ("early", 9), 4: "missing"})
    start = s.stream(start, start + 5 * FRAME)
    s.read_counters(at=start - FRAME)
    s.check(lambda o: len(o.log["frame_errors"]) >= 8, "framing errors")


def scene_br7_meter(s):
    period = 600
    s.stream(0, 16 * FRAME + 80 * period, period=period)
    commit, enable = s.bring_up(window=4)

    # a window, a swap inside the next, then ENABLE cleared and set inside a window
    s.program(bearing_entries([20.0]), at=enable + 20 * period)
    second = s.commit()
    s.read(METER_SEQ, at=enable + 17 * period + 600)
    s.read(meter_beam(0))
    restart = second + COMMIT_CYCLES + 20 * period
    s.read(METER_SEQ, at=restart - 100)
    s.disable(at=restart)
    s.enable(at=restart + 100)
    s.read_all(at=restart + 19 * period)
    s.check(lambda o: len(o.log["latches"]) >= 3, "meter windows latched")


def scene_stall_drop(s):
    s.stream(0, 16 * FRAME + 30 * FRAME)
    _, enable = s.bring_up()
    first = enable + 3 * FRAME
    s.stall(first, first + 7 * FRAME)
    for index in range(12):
        t = first + 9 * FRAME + index * 700 + int(s.rng.integers(0, 300))
        s.stall(t, t + int(s.rng.integers(1, 200)))
    s.read_counters(at=first + 8 * FRAME)
    s.read_counters(at=first + 20 * FRAME)
    s.check(lambda o: len(o.log["drops"]) >= 3, "dropped groups")


def scene_clip(s):
    frames = 30
    field = field_module()
    signal = field.band_signal(64, field.dbfs_rms(-3.0), s.rng)
    s.signal = field.quantize(np.broadcast_to(signal, (CHANNELS, 64)))
    s.stream(0, 16 * FRAME + frames * FRAME)
    entries = uniform_entries(weight=0x1000)
    for channel in range(CHANNELS):
        entries[1 * CHANNELS + channel] = bm.steer_value(0, -0x1000)
        entries[2 * CHANNELS + channel] = bm.steer_value(128, 0x7FFF)
        entries[6 * CHANNELS + channel] = bm.steer_value(300, 0x0800)
    _, enable = s.bring_up(entries=entries, beam_mask=0x37)
    s.read_counters(at=enable + 12 * FRAME)
    s.write(COUNTER_CLEAR, 0x8)
    s.write(IRQ_STATUS, 0x8)
    s.read_counters(at=enable + frames * FRAME - 700)
    s.check(lambda o: len(o.log["clips"]) > 0, "clipped samples")


def scene_refused_writes(s):
    expect = []

    def write(addr, data, strobe=0xF, refused=None):
        s.write(addr, data, strobe)
        expect.append((len(s.apb) - 1, refused))

    write(CTRL, 1, refused=True)
    write(CTRL, 0, refused=False)
    write(steer(0, 0), bm.steer_value(49153, 0x0800), refused=True)
    write(steer(0, 1), bm.steer_value(49152, 0x0800), refused=False)
    write(steer(0, 2), bm.steer_value(0xFFFF, 0x0800), refused=True)
    write(steer(0, 3), bm.steer_value(100, 0x0800), strobe=0x3, refused=True)
    write(steer(0, 3), bm.steer_value(100, 0x0800), strobe=0xE, refused=True)
    write(steer(0, 3), bm.steer_value(100, 0x0800), strobe=0x0, refused=False)
    write(BEAM_MASK, 0, refused=True)
    write(BEAM_MASK, 0x100, strobe=0x1, refused=True)
    write(BEAM_MASK, 0x000, strobe=0x2, refused=False)
    write(BEAM_MASK, 0x3C, refused=False)
    write(METER_WINDOW, 3, refused=True)
    write(METER_WINDOW, 17, refused=True)
    write(METER_WINDOW, 0x24, refused=False)
    write(METER_WINDOW, 16, refused=False)
    write(METER_WINDOW, 0, strobe=0x0, refused=False)
    for addr in (VERSION, STATUS, METER_SEQ, OVERRUNS, CLIPS, meter_chan(3), meter_beam(7)):
        write(addr, 0xFFFFFFFF, refused=True)
    for addr in (0x02C, 0x040, 0x0FC, 0x160, 0x200, 0x3FC, 0x600, 0xFFC, 0x005, 0x402, 0x013):
        write(addr, 0xFFFFFFFF, refused=True)
        s.read(addr)
    write(COMMIT, 0, refused=False)
    s.read_all()
    commit = s.commit()

    # while pending
    write(COMMIT, 1, refused=True)
    write(COMMIT, 1, strobe=0xE, refused=False)
    write(COMMIT, 0, refused=False)
    write(steer(3, 4), bm.steer_value(5, 5), refused=True)
    write(steer(3, 4), bm.steer_value(5, 5), strobe=0x0, refused=False)
    write(CHAN_MASK, 0x00FF, strobe=0x0, refused=False)
    write(BEAM_MASK, 0xFF, refused=True)
    write(CHAN_MASK, 0x00FF, refused=True)
    write(CTRL, 1, refused=True)
    write(METER_WINDOW, 5, refused=False)
    write(IRQ_ENABLE, 0x3F, refused=False)
    s.read(steer(3, 4))
    s.read(STATUS)

    # the commit is pending through the swap cycle, here c + 14,400 because no pass runs
    s.idle_until(commit + COMMIT_CYCLES - 3)
    write(BEAM_MASK, 0x0F, refused=True)
    s.idle_until(commit + COMMIT_CYCLES - 1)
    write(BEAM_MASK, 0x0F, refused=True)
    in_swap = len(s.apb) - 1
    write(BEAM_MASK, 0x0F, refused=False)
    s.read(STATUS)
    write(CTRL, 1, refused=False)
    write(CTRL, 3, refused=False)
    write(CTRL, 0, strobe=0x2, refused=False)
    s.read(CTRL)
    write(CTRL, 0, refused=False)
    s.read_all()

    def responses_match(o):
        return all(o.apb[index][2] == int(refused) for index, refused in expect)
    s.check(lambda o: o.apb[in_swap][0] == commit + COMMIT_CYCLES, "write in the swap cycle")
    s.check(responses_match, "refused writes answered as the table gives")
    s.expect_order = expect


def scene_reg_reset(s):
    s.read_all()
    for beam, channel in ((0, 0), (3, 7), (7, 15)):
        s.read(steer(beam, channel))
    patterns = [(BEAM_MASK, 0xA5), (BEAM_MASK, 0x5A00FF01), (CHAN_MASK, 0x1234),
                (CHAN_MASK, 0xFFFF0000 | 0xEDCB), (METER_WINDOW, 0x2B), (METER_WINDOW, 4),
                (IRQ_ENABLE, 0x2A), (IRQ_ENABLE, 0xFFFFFFD5)]
    for addr, value in patterns:
        s.write(addr, value)
        s.read(addr)
    for strobe in (0x1, 0x2, 0x4, 0x8):
        s.write(CHAN_MASK, 0x5AA5C33C, strobe)
        s.read(CHAN_MASK)
    for index in range(24):
        beam, channel = int(s.rng.integers(0, BEAMS)), int(s.rng.integers(0, CHANNELS))
        value = bm.steer_value(int(s.rng.integers(0, bm.DELAY_MAX + 1)),
                               int(s.rng.integers(-32768, 32768)))
        s.write(steer(beam, channel), value)
        s.read(steer(beam, channel))
    s.write(IRQ_STATUS, 0x3F)
    s.write(COUNTER_CLEAR, 0xF)
    s.read_all()
    reset_first = s.apb_free + 10
    s.reset(reset_first, reset_first + 5)
    s.idle_until(reset_first + 6)
    s.read_all()
    for index in range(0, BEAMS * CHANNELS, 9):
        s.read(bm.REG_STEER_BASE + 4 * index)


def reset_then_recover(s, reset_first, length=3, apb=STATUS):
    s.reset(reset_first, reset_first + length - 1)
    after = reset_first + length
    s.idle_until(after)
    if s.apb_free != after:
        raise SceneError("APB busy at the end of a reset")
    s.read(apb, at=after)
    s.read_counters()
    s.read_all()
    return after


def scene_reset_pass(s):
    s.stream(0, 16 * FRAME + 40 * FRAME)
    _, enable = s.bring_up(window=4)
    last_beats = [t for t in s.frame_last if t > enable + 4 * FRAME]
    after = reset_then_recover(s, pass_of_frame(last_beats[0]) + 200)
    _, enable = s.bring_up(entries=bearing_entries([10.0]), window=4)
    if enable < after:
        raise SceneError("bring-up before the reset ended")
    s.read_counters(at=enable + 8 * FRAME)


def scene_reset_generation(s):
    s.stream(0, 40 * FRAME)
    s.program(bearing_entries([-25.0, 25.0]))
    commit = s.commit()
    s.read(STATUS, at=commit + 4000)
    after = reset_then_recover(s, commit + 5000, length=2, apb=STATUS)
    _, enable = s.bring_up(window=4)
    if enable < after:
        raise SceneError("bring-up before the reset ended")
    s.read_counters(at=enable + 8 * FRAME)


def scene_reset_group(s):
    s.stream(0, 16 * FRAME + 40 * FRAME)
    _, enable = s.bring_up()
    last_beats = [t for t in s.frame_last if t > enable + 4 * FRAME]
    start = pass_of_frame(last_beats[0])

    # three beats of the group accepted, then m_beam stalled and the block reset
    stall_first = start + 2 * 64 + 76
    s.stall(stall_first, stall_first + 300)
    after = reset_then_recover(s, stall_first + 150, length=4, apb=IRQ_STATUS)
    _, enable = s.bring_up()
    if enable < after:
        raise SceneError("bring-up before the reset ended")
    s.read_counters(at=enable + 8 * FRAME)


def scene_reset_apb(s):
    # a write set up in reset, a read set up in reset, a STEER read caught in its wait states
    s.write(IRQ_ENABLE, 0x15)
    s.write(METER_WINDOW, 5)
    first = 100
    s.reset(first, first + 3)
    s.write(IRQ_ENABLE, 0x3F, at=first + 3)
    s.read(METER_WINDOW, at=s.apb_free)
    s.read(IRQ_ENABLE)
    s.read(METER_WINDOW)

    first = 200
    s.idle_until(first - 10)
    s.write(BEAM_MASK, 0x0F)
    s.reset(first, first + 5)
    s.read(BEAM_MASK, at=first + 1)
    s.read(BEAM_MASK, at=first + 6)

    first = 300
    s.write(steer(2, 2), bm.steer_value(1000, 0x1234), at=first - 50)
    s.read(steer(2, 2), at=first - 2)
    s.reset(first, first + 2)
    s.read(steer(2, 2), at=first + 3)

    first = 400
    s.write(CTRL, 0, at=first - 1)
    s.reset(first, first + 1)
    s.write(IRQ_ENABLE, 0x01, at=first + 2)
    s.read(IRQ_ENABLE)

    first = 500
    s.write(IRQ_ENABLE, 0x02, at=first - 1)
    s.reset(first, first)
    s.read(IRQ_ENABLE, at=first + 1)
    s.read_all()
    s.stream(0, 800)


def scene_clear_events(s, offset):
    """Counter and cause clears with their access phase one cycle before, in or after an event."""
    period = 600
    weights = uniform_entries()
    for channel in range(CHANNELS):
        weights[channel] = bm.steer_value(0, 0x4000)
    s.write(IRQ_ENABLE, ALL_CAUSES)
    s.write(METER_WINDOW, 4)
    s.program(weights)
    commit = s.commit()
    swap = commit + COMMIT_CYCLES
    s.write_in(swap + offset, IRQ_STATUS, 1 << bm.EV_COMMIT_DONE)
    enable = s.enable(at=swap + 10)

    # quiet frames, with loud ones for clips, faults for framing errors and bursts for overruns
    quiet = np.zeros(CHANNELS)
    loud = np.full(CHANNELS, 20000)
    start = enable + 1000
    plan = []
    for index in range(26):
        begin = start + index * period
        if index in (3, 9):
            s.frame(begin, samples=loud)
        elif index in (5, 11):
            s.frame(begin, fault=("early", 4), samples=quiet)
        else:
            s.frame(begin, samples=quiet)
        plan.append(begin)
    burst = start + 26 * period
    for index in range(5):
        s.frame(burst + index * 200, samples=quiet)
    burst2 = burst + 3000
    for index in range(5):
        s.frame(burst2 + index * 200, samples=quiet)
    tail = burst2 + 2000
    for index in range(12):
        s.frame(tail + index * period, samples=quiet)
    stall_first = tail + 600
    s.stall(stall_first, stall_first + 8 * period)
    end = tail + 16 * period
    s.end = end

    probe = s.probe(end)
    log = probe.log
    kinds = [("frame_errors", bm.EV_FRAME_ERR), ("overruns", bm.EV_OVERRUN),
             ("drops", bm.EV_DROP), ("clips", bm.EV_CLIP), ("latches", bm.EV_METER_READY)]
    planned = []
    for key, cause in kinds:
        events = clip_cycles(probe) if key == "clips" else log[key]
        if key == "clips":
            events = [t for t in events if all(abs(t - u) > 40 for u in events if u != t)]
            events = events or clip_cycles(probe)
        if key == "drops" or key == "overruns":
            events = [t for t in events if all(abs(t - u) > 40 for u in events if u != t)]
        if len(events) < 2:
            raise SceneError(f"fewer than two {key} events to clear against")
        counter_event = events[0]
        cause_event = events[1] if key != "latches" else events[0]
        if cause != bm.EV_METER_READY:
            planned.append((counter_event + offset, COUNTER_CLEAR, 1 << cause, key))
            planned.append((counter_event + 4, COUNTERS[cause], None, key))

        # only this cause enabled and every cause clear, so irq shows the clear
        planned.append((cause_event + offset - 12, IRQ_ENABLE, 1 << cause, key))
        planned.append((cause_event + offset - 8, IRQ_STATUS, ALL_CAUSES, key))
        planned.append((cause_event + offset, IRQ_STATUS, 1 << cause, key))
        planned.append((cause_event + offset + 3, IRQ_STATUS, None, key))
    planned.sort()
    for cycle, addr, data, key in planned:
        if data is None:
            s.read(addr, at=cycle - 1)
        else:
            s.write_in(cycle, addr, data)
    s.read_counters()
    s.end = None
    s.planned = [(cycle, addr, data) for cycle, addr, data, _ in planned if data is not None]
    s.write(IRQ_ENABLE, ALL_CAUSES)

    def events_kept(o):
        return all(o.log[key] == log[key] for key, _ in kinds) and o.log["swaps"] == log["swaps"]

    def clears_placed(o, stim):
        placed = {(response[0], access[2], access[3]) for access, response in zip(stim.apb, o.apb)
                  if access[1]}
        return all((cycle, addr, data) in placed for cycle, addr, data in s.planned)
    s.check(events_kept, "the clears move no event")
    s.check(clears_placed, "every clear in its planned cycle", full=True)
    s.check(lambda o: swap in o.log["swaps"], "swap while disabled in c + 14,400")


def scene_meter_latch_read(s):
    period = 600
    s.stream(0, 16 * FRAME + 60 * period, period=period)
    _, enable = s.bring_up(window=4)
    end = enable + 52 * period
    s.end = end
    log = s.probe(end).log
    latches = log["latches"]
    if len(latches) < 3:
        raise SceneError("fewer than three meter latches")
    first, second, third = latches[:3]
    s.read_in(first - 1, METER_SEQ)
    s.read_in(first + 1, METER_SEQ)
    s.read_in(second, METER_SEQ)
    s.read_in(second + 2, meter_beam(3))
    s.read_in(third - 2, meter_chan(0))
    s.read_in(third, meter_chan(0))
    s.read_in(third + 2, meter_chan(0))
    s.read_all()
    s.end = None
    s.check(lambda o: o.log["latches"][:3] == latches[:3], "latches kept")


def scene_meter_channels(s):
    period = 600
    levels = 500.0 * np.arange(1, CHANNELS + 1)
    noise = s.rng.standard_normal((CHANNELS, 64)) * levels[:, None]
    s.signal = np.clip(np.round(noise), -32768, 32767)
    s.stream(0, 16 * FRAME + 60 * period, period=period)
    bearings = [20.0, -35.0, 0.0, 50.0, -10.0, 35.0, -55.0, 8.0]
    _, enable = s.bring_up(entries=bearing_entries(bearings), window=4)
    end = enable + 52 * period
    s.end = end
    latches = s.probe(end).log["latches"]
    if len(latches) < 2:
        raise SceneError("fewer than two meter latches")

    # every channel and beam result after the first two latches
    for latch in latches[:2]:
        s.idle_until(latch + 20)
        for channel in range(CHANNELS):
            s.read(meter_chan(channel))
        for beam in range(BEAMS):
            s.read(meter_beam(beam))
    s.end = None
    s.check(lambda o: o.log["latches"][:2] == latches[:2], "latches kept")


def scene_single_beam(s):
    # one enabled beam: every group is one beat that carries TLAST, then a commit moves it
    frames = 40
    s.signal = scene_field(s, 96, [30.0], snr_db=20.0)
    s.stream(0, 16 * FRAME + 20 * FRAME + frames * FRAME)
    commit, enable = s.bring_up(entries=bearing_entries([30.0, -30.0, 0.0, 45.0]), beam_mask=0x10,
                                window=4)
    s.idle_until(enable + 12 * FRAME)
    s.program(beam_mask=0x01)
    s.commit()
    s.read_all(at=enable + 20 * FRAME + frames * FRAME - 600)

    def single_beats(o):
        groups = [beat for beat in o.beats if beat[4]]
        return len(groups) == len(o.beats) and {beat[2] for beat in o.beats} == {0, 4}

    s.check(single_beats, "every group one beat, beams 4 and then 0")
    s.check(lambda o: len(o.log["swaps"]) == 2, "two swaps")


def scene_fill_full(s):
    # more than 256 frames after one enable, so the fill stops at 256 and the oldest taps
    # read a full line, with the largest delays on some pairs
    frames = 272
    period = 600
    rng = s.rng
    delays = rng.integers(bm.DELAY_MAX - 4 * 256, bm.DELAY_MAX + 1, size=BEAMS * CHANNELS)
    delays[::5] = bm.DELAY_MAX
    weights = rng.integers(0x0200, 0x0C00, size=BEAMS * CHANNELS)
    entries = [bm.steer_value(int(d), int(w)) for d, w in zip(delays, weights)]
    s.stream(0, 16 * FRAME + frames * period + 4 * period, period=period)
    _, enable = s.bring_up(entries=entries, window=6)
    s.read_all(at=enable + frames * period - 600)
    s.check(lambda o: max(p["fill"] for p in o.log["passes"]) == 256, "a pass with the full fill")
    s.check(lambda o: sum(1 for p in o.log["passes"] if p["fill"] == 256) >= 8,
            "several passes at the full fill")


def scene_random(s):
    rng = s.rng
    period = int(rng.integers(600, 1100))
    frames = 30
    stop = 16 * FRAME + frames * period
    faults = {}
    for index in rng.choice(np.arange(18, 16 + frames), size=4, replace=False):
        kind = int(rng.integers(0, 3))
        faults[int(index)] = ("early", int(rng.integers(1, 16))) if kind < 2 else "missing"
    s.stream(0, stop, period=period, spread=int(rng.integers(1, 30)), faults=faults)
    beam_mask = int(rng.integers(1, 256))
    chan_mask = int(rng.integers(0, 1 << 16)) | 1
    _, enable = s.bring_up(entries=random_entries(rng), beam_mask=beam_mask, chan_mask=chan_mask,
                           window=int(rng.integers(4, 6)))
    for _ in range(10):
        first = int(rng.integers(enable, stop))
        s.stall(first, first + int(rng.integers(1, 1500)))
    toggle = int(rng.integers(enable + 6 * period, stop - 6 * period))
    s.disable(at=toggle)
    s.enable(at=toggle + int(rng.integers(2, 900)))
    # a read drawn after the host is busy past stop is placed when the host frees
    for _ in range(6):
        first = min(s.apb_free, stop - 1)
        s.read(int(rng.choice(REGISTERS)), at=int(rng.integers(first, stop)))
    s.read_all(at=stop - 200)


def scene_targets(s):
    frames = 46
    s.signal = scene_field(s, 64, [25.0], snr_db=10.0)
    stop = 16 * FRAME + frames * FRAME
    s.stream(0, stop)
    _, enable = s.bring_up(entries=bearing_entries([25.0, -25.0, 0.0, 50.0, -50.0, 12.0, -12.0,
                                                    35.0]), irq_enable=1 << bm.EV_COMMIT_DONE)
    s.write(IRQ_STATUS, ALL_CAUSES, at=enable + 10)
    s.program(bearing_entries([-25.0, 25.0, 5.0, -50.0]), at=enable + 4 * FRAME)
    s.commit()
    s.commit_index = len(s.apb) - 1
    s.read(STATUS, at=s.apb_free + COMMIT_CYCLES + 600)
    s.idle_until(stop + 700)
    s.read(DROPS)
    s.drops_index = len(s.apb) - 1
    s.read(OVERRUNS)
    s.overruns_index = len(s.apb) - 1
    s.read_counters()
    s.measure_latency = True
    s.check(lambda o: not o.log["drops"] and not o.log["overruns"] and not o.log["frame_errors"],
            "nothing dropped at a frame every 960 cycles")


SCENES = {
    "broadside": scene_broadside,
    "steered": scene_steered,
    "fan_moving": scene_fan_moving,
    "dead_element": scene_dead_element,
    "commit_midstream": scene_commit_midstream,
    "br1_disable_at_swap": scene_br1_disable_at_swap,
    "br1_enable_before_swap": scene_br1_enable_before_swap,
    "br2_disable_before_pass": scene_br2_disable_before_pass,
    "br3_toggle_in_pass": scene_br3_toggle_in_pass,
    "br4_overrun": scene_br4_overrun,
    "br5_swap_fifo_full": scene_br5_swap_fifo_full,
    "br5_marks": scene_br5_marks,
    "br6_framing": scene_br6_framing,
    "br7_meter": scene_br7_meter,
    "stall_drop": scene_stall_drop,
    "clip": scene_clip,
    "refused_writes": scene_refused_writes,
    "reg_reset": scene_reg_reset,
    "reset_pass": scene_reset_pass,
    "reset_generation": scene_reset_generation,
    "reset_group": scene_reset_group,
    "reset_apb": scene_reset_apb,
    "clear_before": lambda s: scene_clear_events(s, -1),
    "clear_in": lambda s: scene_clear_events(s, 0),
    "clear_after": lambda s: scene_clear_events(s, 1),
    "meter_latch_read": scene_meter_latch_read,
    "meter_channels": scene_meter_channels,
    "random": scene_random,
    "single_beam": scene_single_beam,
    "fill_full": scene_fill_full,
    "targets": scene_targets,
}
SCENES.update(bf_corner_scenes.scenes(sys.modules[__name__]))


# expected outcome and files

def origins(scene, outcome):
    """Last input beat of the frame of every output beat, for the latency target."""
    lasts = sorted(scene.frame_last)
    placed = [t for t in takes(outcome) if t not in set(outcome.log["drops"])]
    result = []
    group = 0
    for beat in outcome.beats:
        start = placed[group] if group < len(placed) else None
        candidates = [a for a in lasts if start is not None and a + 17 <= start]
        if not candidates or candidates[-1] + 17 != start:
            raise SceneError(f"the pass in cycle {start} does not follow its frame's last beat")
        result.append(candidates[-1])
        if beat[4]:
            group += 1
    return result


def write_files(scene, stim, outcome, folder):
    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    end = stim.end

    settings = [f"end {end}", f"watchdog {end + 20000}"]
    settings += [f"note {text}" for text in scene.notes]
    settings += scene.targets
    measure = getattr(scene, "measure_latency", False)
    beat_origins = origins(scene, outcome) if measure else [-1] * len(outcome.beats)

    def dump(name, lines):
        with open(folder / name, "w") as handle:
            handle.write(f"count {len(lines)}\n")
            for line in lines:
                handle.write(line + "\n")

    dump("stim.txt", settings)
    dump("beats.txt", [f"{c} {d & 0xFFFF:04x} {int(l)}" for c, d, l in stim.beats])
    dump("stalls.txt", [f"{a} {b}" for a, b in stim.stalls])
    dump("resets.txt", [f"{a} {b}" for a, b in stim.resets])
    apb_lines = []
    for (request, write, addr, data, strobe), (complete, prdata, slverr) in zip(stim.apb,
                                                                                outcome.apb):
        apb_lines.append(f"{request} {write} {addr:03x} {data:08x} {strobe:x} {complete} "
                         f"{prdata & 0xFFFFFFFF:08x} {int(slverr)}")
    dump("apb.txt", apb_lines)
    dump("expect_beats.txt",
         [f"{c} {d & 0xFFFF:04x} {dest} {int(u)} {int(l)} {o}"
          for (c, d, dest, u, l), o in zip(outcome.beats, beat_origins)])
    dump("expect_irq.txt", [f"{c} {int(v)}" for c, v in outcome.irq])


def build(name, seed):
    if name not in SCENES:
        raise SceneError(f"unknown test {name}")
    scene = Scene(name, seed)
    SCENES[name](scene)
    end = scene.end or scene.default_end()
    stim = scene.stimulus(end)
    outcome = bm.simulate(stim)
    if len(outcome.apb) != len(stim.apb) or any(r is None for r in outcome.apb):
        raise SceneError("an APB access does not complete before the end")

    # indices into the sorted access list for the targets
    order = sorted(range(len(scene.apb)), key=lambda i: scene.apb[i][0])
    position = {original: sorted_index for sorted_index, original in enumerate(order)}
    if hasattr(scene, "commit_index"):
        scene.targets.append(f"target latency {LATENCY_LIMIT}")
        scene.targets.append(f"target commit {COMMIT_LIMIT} {position[scene.commit_index]}")
        groups = len(takes(outcome)) - len(outcome.log["drops"])
        scene.targets.append(f"target rate {FRAME} {position[scene.drops_index]} "
                             f"{position[scene.overruns_index]} {groups}")
    failed = [message for check, message, full in scene.checks
              if not (check(outcome, stim) if full else check(outcome))]
    if failed:
        raise SceneError("the stimulus misses its case: " + "; ".join(failed))
    return scene, stim, outcome


def summary(scene, stim, outcome):
    log = outcome.log
    counts = ", ".join(f"{key} {len(value)}" for key, value in log.items())
    errors = sum(1 for response in outcome.apb if response[2])
    print(f"test {scene.name} seed {scene.seed}: {stim.end} cycles, {len(stim.beats)} input beats, "
          f"{len(stim.apb)} APB accesses ({errors} with pslverr), {len(outcome.beats)} m_beam beats, "
          f"{len(outcome.irq)} irq levels")
    print(f"model events: {counts}")
    for text in scene.notes:
        print(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name")
    parser.add_argument("seed", type=int)
    parser.add_argument("--folder", required=True)
    args = parser.parse_args()
    try:
        scene, stim, outcome = build(args.name, args.seed)
    except SceneError as error:
        sys.exit(f"{args.name}: {error}")
    write_files(scene, stim, outcome, args.folder)
    summary(scene, stim, outcome)


if __name__ == "__main__":
    main()
