#!/usr/bin/env python3
"""Stimulus and expected outcomes of one front end test, from the reference model."""

import argparse
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "fe" / "model"))

import fe_model as fm  # noqa: E402
import fe_signal as fs  # noqa: E402

# expected burst flags, as the testbench reads them
CUT_OK = 1
DROP_OK = 2
RESET_OK = 4
MEASURE = 8
MUST_CUT = 16

CAUSE_CUT = 1 << fm.CAUSES.index("CUT")
ALL_CAUSES = (1 << len(fm.CAUSES)) - 1

# cycle targets
LATENCY_LIMIT = 8000
GAP_LIMIT = 64
RATE_LIMIT = 960

# input spacing in cycles: near chirps, and over quiet stretches
GAP_BUSY = 200
NEVER = 1 << 40


class SceneError(Exception):
    pass


# stimulus under construction

@dataclass
class Scene:
    name: str
    seed: int
    ops: list = field(default_factory=list)
    beats: int = 0
    outcome_options: list = field(default_factory=lambda: [None])
    loose: set = field(default_factory=set)
    measure: bool = False
    truths: list = field(default_factory=list)
    stall_cuts: dict = field(default_factory=dict)
    enable_cuts: dict = field(default_factory=dict)
    reference_delay: float = None
    expected_header: dict = None
    rng: np.random.Generator = None

    def __post_init__(self):
        self.rng = np.random.default_rng(self.seed)

    def samples(self, values, gap=GAP_BUSY):
        values = np.asarray(values, dtype=np.int64)
        gaps = np.broadcast_to(np.asarray(gap, dtype=np.int64), values.shape).copy()
        self.ops.append(("beats", values, gaps))
        self.beats += values.size

    def quiet(self, count, gap=GAP_BUSY, rms=256.0):
        self.samples(np.round(self.rng.standard_normal(count) * rms), gap)

    def write(self, register, value, strobe=0xF):
        self.ops.append(("write", fm.register_offset(register), value & fm.MASK32, strobe))

    def read(self, register, mask=fm.MASK32):
        self.ops.append(("read", fm.register_offset(register), mask))

    def tb(self, line):
        self.ops.append(("tb", line))

    def model_stall(self, on):
        self.ops.append(("stall", on))

    def trigger_write(self, burst, beat, register, value, model_beat):
        self.ops.append(("on_write", burst, beat, fm.register_offset(register), value, model_beat))

    def overrun(self, run, phase=0):
        """A run of beats in consecutive cycles, a count of them or their values, starting in a
        cycle whose number after reset is phase modulo 4."""
        # the input FIFO must be empty and the ddc free when the run starts
        self.tb("pause 2000")
        self.tb(f"align {SLOT_FRAME} {phase}")
        if np.isscalar(run):
            run = np.round(self.rng.standard_normal(run) * 64.0)
        values = np.asarray(run, dtype=np.int64)
        self.ops.append(("overrun", values, phase))
        self.beats += values.size

    def race(self, register, value, model_beats, pause):
        """A write played after a pause; the model sees it at the beat of the chosen outcome."""
        self.ops.append(("race", fm.register_offset(register), value & fm.MASK32, model_beats, pause))

    def watch(self, name):
        """Marks the first cycle in which irq is high from here on."""
        self.tb(f"watch {name}")

    def at(self, name, offset, register, value, model_beat):
        """A write with its access phase offset cycles after an earlier mark, counted from the
        end of reset; the model sees it before the segment's beat model_beat."""
        self.ops.append(("at", name, offset, fm.register_offset(register), value & fm.MASK32,
                         model_beat))

    def count_load(self, offset, value, fill_parity=None):
        """A SAMPLE_COUNT write with its access phase offset cycles after the last input beat,
        which must complete a baseband sample and reach an empty FIFO and a free ddc. Given the
        count parity of that sample, FILL is read back to back behind the write."""
        self.ops.append(("count_load", offset, value & fm.MASK32, fill_parity))

    def reset(self, cycles=8, access=None, early=False):
        """A reset, and an APB access across its end: its setup phase in the last reset cycle, or
        with early set, its access phase from the cycle reset is asserted."""
        self.ops.append(("reset", cycles, access, early))


# settings

# CLUSTER_SPAN at reset, and for chirps closer than twice that
RESET_SPAN = 480
SHORT_SPAN = 64


@dataclass
class Setup:
    """Registers a test writes beyond the replica; None leaves a register at its reset value."""
    chirp: fs.Chirp
    formats: list = None
    threshold: int = None
    span: int = None

    @property
    def format(self):
        return self.formats[0] if self.formats else fs.DEFAULT_FORMAT

    @property
    def cluster_span(self):
        return RESET_SPAN if self.span is None else self.span


def threshold_for(length):
    # normalized metric threshold well above the 1/R of noise windows; the reset value suits 1,024
    if length <= 64:
        return 19661
    if length <= 128:
        return 13107
    if length <= 256:
        return 9830
    if length < fm.REPLICA_SIZE:
        return 6554
    return None


def short_classes(length, count=8):
    """Classes with both chirps around a short data part, spacings far apart against the tolerance."""
    formats = []
    for c in range(count):
        spacing = length + 192 + 96 * c
        formats.append(fs.Format(spacing, 32, spacing - length - 32 - 24))
    return formats


def make_setup(length=128, formats=None, **changes):
    # Chirps closer than twice the reset span need a shorter CLUSTER_SPAN, so that the cluster of
    # one chirp has completed well before the next chirp crosses the threshold.
    setup = Setup(fs.Chirp(length), formats, threshold_for(length))
    if formats and min(f.spacing for f in formats) < 2 * RESET_SPAN:
        setup.span = SHORT_SPAN
    for key, value in changes.items():
        setattr(setup, key, value)
    return setup


def load_replica(scene, chirp, length=None):
    replica = chirp.replica()
    scene.write("REPLICA_ADDR", 0)
    for entry_i, entry_q in replica[:length]:
        scene.write("REPLICA_DATA", (int(entry_i) & 0xFF) | (int(entry_q) & 0xFF) << 8)


def configure(scene, setup, irq_enable=ALL_CAUSES):
    load_replica(scene, setup.chirp)
    scene.write("REPLICA_LEN", setup.chirp.length)
    scene.write("REPLICA_K", setup.chirp.coupling & 0xFFFF)
    if setup.threshold is not None:
        scene.write("THRESHOLD", setup.threshold)
    if setup.span is not None:
        scene.write("CLUSTER_SPAN", setup.span)
    for c, fmt in enumerate(setup.formats or []):
        scene.write(f"FORMAT_D{c}", fmt.spacing)
        scene.write(f"FORMAT_L{c}", fmt.offset)
        scene.write(f"FORMAT_N{c}", fmt.length)
    scene.write("IRQ_ENABLE", irq_enable)
    scene.write("CTRL", 1)


def lead_in(scene, setup, gap=GAP_BUSY):
    """Quiet input until the correlator runs on full windows and the filter has settled."""
    scene.quiet((setup.chirp.length + 96) * fs.DECIMATION, gap)


def burst_samples(setup, fmt, scale=0.0, snr_db=20.0, paths=None, seed=0, layout="between",
                  tail=None, lead=0, truths=None):
    """Converter samples of one burst: chirp, data, chirp, then enough quiet for its pairing."""
    if layout == "ahead":
        fmt = fs.chirps_ahead(fmt, setup.chirp.length)
    burst = fs.Burst(fmt, setup.chirp, seed=seed)
    extent = (burst.duration - burst.begin) * fs.INPUT_RATE * 1.01
    delays = [p.delay for p in paths] if paths else [0.0]
    if tail is None:
        tail = (setup.cluster_span + max(delays) + 96) * fs.DECIMATION
    count = int(lead + extent + tail)
    placement = fs.Placement(burst, float(lead + 64), scale, paths if paths is not None else [fs.Path()])
    stream = fs.make_stream([placement], count, snr_db, seed=seed + 1)
    if truths is not None:
        truths.extend(stream.truths)
    return stream.samples


def add_burst(scene, setup, fmt=None, gap=GAP_BUSY, **options):
    fmt = fmt or setup.format
    options.setdefault("seed", int(scene.rng.integers(1 << 30)))
    truths = []
    samples = burst_samples(setup, fmt, truths=truths, **options)
    # counts of the first reset segment, valid while no beat is dropped and SAMPLE_COUNT is not
    # loaded
    scene.truths.extend((t.first_peak + scene.beats / fs.DECIMATION, t.scale) for t in truths)
    scene.samples(samples, gap)


def finish(scene, quiet=20000, most=4_000_000):
    scene.tb(f"drain {quiet} {most}")
    scene.tb("check")


# rendering through the model

@dataclass
class Entry:
    beats: list
    flags: int
    complete: int
    outcome: str
    cut_min: int = 0
    cut_max: int = 0


class Segment:
    """The model between two resets."""

    def __init__(self, first_beat, stalls, dropped):
        self.first_beat = first_beat
        self.model = fm.FeModel(stalls=stalls)
        self.dropped = dropped


# input FIFO service, from the interface specification ("Converter stream")
FIFO_DEPTH = fm.FIFO_DEPTH
DDC_BUSY = fm.DDC_BUSY
SLOT_FRAME = fm.SLOT_FRAME


def fifo_kept(arrivals, kept_before):
    """Whether each beat of a run is kept, from the arrival cycles counted from the first cycle
    after reset (exact modulo 4 at least), with the FIFO empty and the ddc free at the start of
    the run, kept_before beats kept since reset and no SAMPLE_COUNT load."""
    arrivals = list(arrivals)
    kept = []
    held = 0
    free_from = arrivals[0]
    taken = kept_before
    next_arrival = 0
    for cycle in range(arrivals[0], arrivals[-1] + 1):
        holds = held
        if next_arrival < len(arrivals) and arrivals[next_arrival] == cycle:
            kept.append(holds < FIFO_DEPTH)
            held += int(holds < FIFO_DEPTH)
            next_arrival += 1
        if holds and cycle >= free_from:
            held -= 1
            taken += 1
            if taken % 4:
                free_from = cycle + DDC_BUSY
            else:
                # this beat completes the baseband sample with count taken / 4 - 1
                _, accept = fm.sample_cycles(cycle, taken // 4 - 1)
                free_from = accept + 1
    return kept


# beats at least this far apart each find the FIFO empty and the ddc free
SPACED_BEATS = 100


def prescan(scene):
    """Beat index of every op, stall windows and dropped beats per segment."""
    positions = []
    segments = [[0, [], [], None]]
    beat = 0
    count_loaded = False
    spacing = []
    waited = 0
    for op in scene.ops:
        positions.append(beat)
        kind = op[0]
        current = segments[-1]
        if kind == "beats":
            beat += op[1].size
            if op[1].size:
                gaps = [int(g) for g in op[2][-4:]]
                if op[1].size <= 4:
                    gaps[0] = max(gaps[0], waited)
                spacing = (spacing + gaps)[-4:]
                waited = 0
        elif kind == "tb" and op[1].startswith("pause "):
            waited += int(op[1].split()[1])
        elif kind == "write" and op[1] == fm.REGISTERS["SAMPLE_COUNT"]:
            count_loaded = True
        elif kind == "count_load":
            kept = beat - current[0] - len(current[2])
            if kept == 0 or kept % 4:
                raise SceneError("a timed count load after a beat that completes no sample")
            if len(spacing) < 4 or min(spacing) < SPACED_BEATS:
                raise SceneError("a timed count load after beats closer than the ddc's service")
            count_loaded = True
        elif kind == "overrun":
            if count_loaded:
                raise SceneError("an input run after a SAMPLE_COUNT load")
            _, values, phase = op
            first = beat - current[0]
            start = SLOT_FRAME * 1000 + phase
            kept = fifo_kept(range(start, start + values.size), first - len(current[2]))
            current[2].extend(first + i for i, keep in enumerate(kept) if not keep)
            beat += values.size
        elif kind == "stall":
            if op[1]:
                current[3] = beat - current[0]
            else:
                current[1].append((current[3], beat - current[0]))
                current[3] = None
        elif kind == "reset":
            segments.append([beat, [], [], None])
            count_loaded = False
    for current in segments:
        if current[3] is not None:
            current[1].append((current[3], NEVER))
    return positions, segments


def render(scene, outcome=None):
    """Plays the scene through the model; returns the stimulus lines, entries, counters and causes."""
    positions, layout = prescan(scene)
    lines = []
    entries = []
    segment = None
    segment_number = -1
    deferred = []

    def start_segment(first):
        nonlocal segment, segment_number
        segment_number += 1
        first_beat, stalls, dropped, _ = layout[segment_number]
        assert first_beat == first
        segment = Segment(first_beat, stalls, dropped)

    def play(values):
        """Beats through the model, split where deferred writes land."""
        model = segment.model
        start = model.beat
        done = 0
        while done < values.size:
            stop = values.size
            if deferred and deferred[0][0] - segment.first_beat < start + stop:
                stop = max(deferred[0][0] - segment.first_beat - start, done)
            if stop > done:
                chunk_first = start + done
                chunk_dropped = [d for d in segment.dropped if chunk_first <= d < start + stop]
                model.run(values[done:stop], dropped=chunk_dropped)
                done = stop
            flush()
        return model

    def flush():
        model = segment.model
        while deferred and deferred[0][0] - segment.first_beat <= model.beat:
            _, offset, value, *checked = deferred.pop(0)
            if not model.write(offset, value) and checked:
                raise SceneError(f"the model refuses the write to {fm.NAMES.get(offset)}")

    start_segment(0)
    total_cycles = 0
    for op, position in zip(scene.ops, positions):
        if op[0] == "race":
            deferred.append((op[3][outcome], op[1], op[2]))
        elif op[0] == "count_load":
            # the load acts LOAD_DELAY cycles after the access phase; the ddc took the beat in
            # the cycle after it arrived
            load = op[1] + fm.LOAD_DELAY
            stale = fm.keeps_old_count(load, 1)
            deferred.append((position if stale else position - 1, fm.REGISTERS["SAMPLE_COUNT"],
                             op[2], True))
    deferred.sort(key=lambda item: item[0])
    for op, position in zip(scene.ops, positions):
        kind = op[0]
        if kind == "beats":
            values, gaps = op[1], op[2]
            play(values)
            total_cycles += int(gaps.sum())
            lines.extend(f"s {int(v)} {int(g)}" for v, g in zip(values, gaps))
        elif kind == "overrun":
            values = op[1]
            play(values)
            total_cycles += values.size + SLOT_FRAME
            lines.extend(f"s {int(v)} 1" for v in values)
        elif kind == "write":
            _, offset, value, strobe = op
            ok = segment.model.write(offset, value, strobe)
            lines.append(f"w {offset:03x} {value:08x} {strobe:x} {0 if ok else 1}")
        elif kind == "read":
            _, offset, mask = op
            value = segment.model.read(offset)
            if value is None:
                lines.append(f"r {offset:03x} 00000000 00000000 1")
            else:
                lines.append(f"r {offset:03x} {value & fm.MASK32:08x} {mask:08x} 0")
        elif kind == "tb":
            lines.append(op[1])
            words = op[1].split()
            if words[0] == "pause":
                total_cycles += int(words[1])
        elif kind == "stall":
            pass
        elif kind == "race":
            _, offset, value, _, pause = op
            lines.append(f"pause {pause}")
            lines.append(f"w {offset:03x} {value:08x} f 0")
        elif kind == "on_write":
            _, burst, beat, offset, value, model_beat = op
            if model_beat < position:
                raise SceneError(f"trigger write placed at beat {model_beat}, before beat {position}")
            check_trigger_write(offset)
            lines.append(f"on {burst} {beat} w {offset:03x} {value:08x} f 0")
            deferred.append((model_beat, offset, value))
            deferred.sort(key=lambda item: item[0])
        elif kind == "at":
            _, name, offset_cycles, offset, value, model_beat = op
            check_trigger_write(offset)
            lines.append(f"at {name} {offset_cycles} w {offset:03x} {value:08x} f 0")
            deferred.append((position + model_beat, offset, value))
            deferred.sort(key=lambda item: item[0])
        elif kind == "count_load":
            _, offset_cycles, value, fill_parity = op
            if segment.model.enable:
                raise SceneError("a count load while ENABLE is set")
            flush()
            lines.append("mark load")
            address = fm.REGISTERS["SAMPLE_COUNT"]
            line = f"at load {offset_cycles} w {address:03x} {value:08x} f 0"
            if fill_parity is not None:
                line += " r " + fill_after_load(offset_cycles + fm.LOAD_DELAY, fill_parity)
            lines.append(line)
        elif kind == "reset":
            _, cycles, access, early = op
            entries.extend(collect(scene, segment, final=False))
            start_segment(position)
            # an access across reset reads zero and changes nothing, so the model does not see it
            kind_code, offset, value = 0, 0, 0
            if access is not None:
                offset = fm.register_offset(access[1])
                if access[0] == "read":
                    kind_code = 1
                else:
                    kind_code, value = 2, access[2]
                if early:
                    kind_code += 2
            lines.append(f"reset {cycles} {kind_code} {offset:03x} {value & fm.MASK32:08x} ffffffff 0")
            total_cycles += cycles
        else:
            raise SceneError(f"unknown op {kind}")
    if deferred:
        raise SceneError("a trigger write lies beyond the last beat")
    entries.extend(collect(scene, segment, final=True))
    scene.last_model = segment.model

    result = segment.model.result()
    counters = [result["counters"][name] for name in fm.COUNTERS]
    irq = result["irq_status"]
    watchdog = 2 * total_cycles + 8_000_000
    lines[0:0] = [f"watchdog {watchdog}", "reset 8 0 000 00000000 ffffffff 0"]
    scene.cycles = total_cycles
    return lines, entries, counters, irq


def fill_after_load(load, parity):
    """The read of FILL in the cycle after a load acting load cycles after the marked beat, whose
    sample has a count of the given parity. The interface specification has it read 0."""
    fill = fm.fill_at(load + 1, [(1, parity)], load)
    if fill != 0:
        raise SceneError(f"the model reads FILL {fill} in the cycle after a load, not 0")
    return f"{fm.REGISTERS['FILL']:03x} {fill:08x} {fm.MASK32:08x} 0"


def check_trigger_write(offset):
    # a triggered write lands at a time the generator does not know, so only registers that
    # accept every write at any time may be used
    name = fm.NAMES.get(offset)
    if name not in ("CTRL", "IRQ_STATUS", "IRQ_ENABLE", "COUNTER_CLEAR", "THRESHOLD"):
        raise SceneError(f"trigger write to {name} is not supported")


def input_beat(segment, store_index):
    """Global beat index of the converter beat that completed baseband sample store_index."""
    accepted = 4 * store_index + 3
    dropped = sorted(segment.dropped)
    beat = accepted
    for d in dropped:
        if d <= beat:
            beat += 1
    return segment.first_beat + beat


def available_beats(model, record):
    """The burst's header and every sample whose window is already in the model's store."""
    counts, _ = fm.window_counts(record)
    newest = np.array([model._index_of(int(c)) for c in counts[:, -1]])
    ready = int(np.count_nonzero(np.cumprod(newest < model.store.size)))
    if ready == record.length:
        return [data for data, _, _ in fm.out_stage(record, model._lookup)], True
    return [data for data, _, _ in fm.out_stage(record, model._lookup, ready)[:-1]], False


def collect(scene, segment, final):
    """Expected entries of one segment, in pairing order."""
    model = segment.model
    if model.current is not None or model.queue:
        if final:
            raise SceneError("records still waiting at the end of the stimulus")
    outcomes = []
    for kind, _, payload in model.log:
        if kind in ("burst", "cut", "drop", "disable_drop"):
            outcomes.append((kind, payload))
    if not final:
        if model.current is not None:
            outcomes.append(("pending", model.current.record))
        outcomes.extend(("pending", record) for record in model.queue)
    entries = []
    for kind, record in outcomes:
        store_index = model._index_of(record.made_at)
        complete = input_beat(segment, store_index)
        flags = MEASURE if scene.measure else 0
        loose = record.sequence in scene.loose
        beats, whole = available_beats(model, record)
        cut_min, cut_max = 0, max(record.length - 1, 0)
        if kind == "burst":
            if loose:
                flags |= CUT_OK
        elif kind == "cut":
            if not whole:
                raise SceneError(f"cut burst {record.sequence} without its full data")
            flags |= CUT_OK if loose else MUST_CUT
            if record.sequence in scene.stall_cuts:
                cut_min, cut_max = stall_cut_range(segment, record, *scene.stall_cuts[record.sequence])
            elif record.sequence in scene.enable_cuts:
                cut_min, cut_max = enable_cut_range(*scene.enable_cuts[record.sequence])
        elif kind in ("drop", "disable_drop"):
            if not loose:
                continue
            if not whole:
                raise SceneError(f"dropped burst {record.sequence} without its full data")
            flags |= DROP_OK | CUT_OK
        else:
            flags |= RESET_OK
        if not final:
            flags |= RESET_OK
        entries.append(Entry(beats, flags, complete, kind, cut_min, cut_max))
    return entries


def stall_cut_range(segment, record, accepted, exact):
    """Samples delivered before the cut beat of a burst whose data is overwritten while m_bb is
    stalled, after accepted beats of it (interface specification, "Cut bursts")."""
    model = segment.model
    counts, _ = fm.output_positions(record)
    last = max(accepted, 7) - 3
    if last + 1 >= record.length:
        raise SceneError(f"burst {record.sequence} is too short for its stall to cut it")
    extra = int(counts[last + 1] == counts[last])
    if record.length <= last + 1 + extra:
        raise SceneError(f"burst {record.sequence} would be delivered in full")

    # the window of output D must be readable when m_bb stalls, and the next sample gone after it
    half = fm.tables()["farrow_taps"] // 2
    held = model._index_of(int(counts[last]) + half)
    needed = held + 1
    made = model._index_of(record.made_at)
    if held > made or made - held >= fm.RING_LIMIT - 64:
        raise SceneError(f"the window of burst {record.sequence} is not readable when m_bb stalls")
    ends = [end for begin, end in model.stalls if begin <= model.beat_of(record.made_at) < end]
    if not ends or ends[0] >= NEVER:
        raise SceneError(f"burst {record.sequence} is cut outside a stall that ends")
    newest = int(np.searchsorted(model.store.beats[:model.store.size], ends[0])) - 1
    if newest - needed < fm.RING_LIMIT:
        raise SceneError(f"the stall of burst {record.sequence} ends before its data is overwritten")
    return (last + extra, last + extra) if exact else (last - 1, last + extra)


def enable_cut_range(accepted, filled):
    """Samples delivered before the cut beat of a burst cut by an ENABLE clear while m_bb has been
    stalled since accepted beats of it (interface specification, "Detection"). Filled tells that
    the block had filled its pipeline before the write."""
    if filled:
        return max(accepted, 7) - 5, max(accepted, 7) - 5
    if accepted < fm.HEADER_BEATS:
        return 0, 2
    delivered = accepted - fm.HEADER_BEATS
    return delivered, delivered + 3


def expected_world(scene, entries, counters, irq):
    lines = ["world"]
    # the counters are those of the last reset segment, whose entries alone lack RESET_OK
    last = [e for e in entries if not e.flags & RESET_OK]
    # counts of cuts that may or may not happen are added from the bursts seen
    cut_add = any(e.flags & (CUT_OK | DROP_OK) for e in last)
    base = list(counters)
    if cut_add:
        listed = sum(1 for e in last if e.outcome in ("cut", "drop", "disable_drop")
                     and e.flags & (CUT_OK | MUST_CUT | DROP_OK))
        base[3] = counters[3] - listed
        if base[3] < 0:
            raise SceneError("more listed cuts than counted")
        irq &= ~CAUSE_CUT
    for entry in entries:
        lines.append(f"burst {entry.flags} {entry.complete} {len(entry.beats)} {entry.cut_min} "
                     f"{entry.cut_max}")
        lines.extend(f"{b & fm.MASK32:08x}" for b in entry.beats)
    lines.append("counters " + " ".join(str(c) for c in base) + f" {int(cut_add)}")
    lines.append(f"irq {irq:02x} {ALL_CAUSES:02x}")
    return lines


def check_references(scene, entries):
    """Each burst read off the path the test means, by its header's T1 and a against the truth."""
    for entry in entries:
        if entry.outcome != "burst":
            continue
        first = entry.beats[1] + (entry.beats[2] >> 16) / 65536.0
        scale = fm.wrap(entry.beats[4], 32) / (1 << 30)
        peak, truth_scale = min(scene.truths, key=lambda truth: abs(truth[0] - first))
        peak += scene.reference_delay * (1 + truth_scale)
        if abs(first - peak) > 1.0 or abs(scale - truth_scale) > 3e-4:
            raise SceneError(f"burst with T1 {first:.2f} and a {scale:+.5f} is not read off the path "
                             f"at {peak:.2f} with a {truth_scale:+.5f}")


def check_header(scene, entries):
    """The model's header fields that a test fixes, on every burst it outputs."""
    for entry in entries:
        if entry.outcome != "burst":
            continue
        fields = {"fraction": entry.beats[2] >> 16, "step": entry.beats[3], "scale": entry.beats[4]}
        for name, want in scene.expected_header.items():
            if fields[name] != want:
                raise SceneError(f"the model gives a header {name} of 0x{fields[name]:x} where the test "
                                 f"needs 0x{want:x}")


def generate(scene, folder):
    folder.mkdir(parents=True, exist_ok=True)
    stimulus = None
    worlds = []
    summary = []
    for outcome in scene.outcome_options:
        lines, entries, counters, irq = render(scene, outcome)
        if stimulus is None:
            stimulus = lines
        elif lines != stimulus:
            raise SceneError("the stimulus or a register read differs between outcomes")
        if scene.reference_delay is not None and not worlds:
            check_references(scene, entries)
        if scene.expected_header is not None and not worlds:
            check_header(scene, entries)
        worlds.append(expected_world(scene, entries, counters, irq))
        summary.append((outcome, len(entries), counters, irq, [e.outcome for e in entries]))
    (folder / "stimulus.txt").write_text("\n".join(stimulus) + "\n")
    text = []
    for world in worlds:
        text.extend(world)
    (folder / "expected.txt").write_text("\n".join(text) + "\n")
    return summary


# tests

TESTS = {}


def test(function):
    TESTS[function.__name__.removeprefix("t_")] = function
    return function


def expect_syncs(scene, count):
    scene.expected_syncs = count


def doppler_test(scale):
    def build(scene):
        setup = make_setup(256, [fs.Format(1024, 32, 640)])
        configure(scene, setup)
        lead_in(scene, setup)
        add_burst(scene, setup, scale=scale, snr_db=15.0)
        finish(scene)
        expect_syncs(scene, 1)
    return build


for _name, _scale in (("burst_am4", -4e-3), ("burst_am2", -2e-3), ("burst_a0", 0.0),
                      ("burst_ap2", 2e-3), ("burst_ap4", 4e-3)):
    TESTS[_name] = doppler_test(_scale)


def default_test(scale):
    def build(scene):
        setup = make_setup(1024)
        configure(scene, setup)
        lead_in(scene, setup, gap=400)
        add_burst(scene, setup, scale=scale, snr_db=10.0, gap=400)
        finish(scene)
        expect_syncs(scene, 1)
    return build


TESTS["burst_default"] = default_test(4e-3)
TESTS["burst_default_am4"] = default_test(-4e-3)


@test
def t_format_classes(scene):
    setup = make_setup(64, short_classes(64, 8))
    configure(scene, setup)
    lead_in(scene, setup)
    order = scene.rng.permutation(8)
    for c in order:
        add_burst(scene, setup, setup.formats[c], scale=float(scene.rng.uniform(-4e-3, 4e-3)))
    finish(scene)
    expect_syncs(scene, 8)


@test
def t_layout_ahead(scene):
    setup = make_setup(128, [fs.chirps_ahead(fs.Format(512, 32, 400), 128)])
    configure(scene, setup)
    lead_in(scene, setup)
    add_burst(scene, setup, fs.Format(512, 32, 400), layout="ahead", scale=-3e-3)
    finish(scene)
    expect_syncs(scene, 1)


@test
def t_bursts_close(scene):
    setup = make_setup(128, short_classes(128, 2))
    configure(scene, setup)
    lead_in(scene, setup)
    add_burst(scene, setup, setup.formats[0], tail=8 * fs.DECIMATION, scale=1e-3)
    add_burst(scene, setup, setup.formats[1], scale=-1e-3)
    finish(scene)
    expect_syncs(scene, 2)


def overlapping_bursts(scene, setup, parts, snr_db=20.0):
    """One stream of several bursts, each part (format, layout, start in baseband samples, scale)."""
    placements = []
    end = 0.0
    for fmt, layout, start, scale in parts:
        if layout == "ahead":
            fmt = fs.chirps_ahead(fmt, setup.chirp.length)
        burst = fs.Burst(fmt, setup.chirp, seed=int(scene.rng.integers(1 << 30)))
        at = 64.0 + start * fs.DECIMATION
        placements.append(fs.Placement(burst, at, scale))
        end = max(end, at + (burst.duration - burst.begin) * fs.INPUT_RATE * 1.01)
    count = int(end + (setup.cluster_span + 96) * fs.DECIMATION)
    return fs.make_stream(placements, count, snr_db, seed=int(scene.rng.integers(1 << 30))).samples


@test
def t_chirp_during_output(scene):
    # the first burst carries its data behind both chirps, so it is still being output when the
    # next burst's first chirp arrives in the middle of that data
    first = fs.Format(448, 32, 900)
    second = fs.Format(640, 32, 400)
    setup = make_setup(128, [fs.chirps_ahead(first, 128), second])
    configure(scene, setup)
    lead_in(scene, setup)
    scene.tb("ready 60")
    data_start = setup.chirp.length - 1 + first.spacing + 64
    scene.samples(overlapping_bursts(scene, setup, [(first, "ahead", 0, 0.0),
                                                   (second, "between", data_start + 300, 2e-3)]))
    finish(scene)
    expect_syncs(scene, 2)


@test
def t_multipath_echo(scene):
    # echo inside the tolerance at negative Doppler
    setup = make_setup(256, [fs.Format(2048, 32, 1600)])
    configure(scene, setup)
    lead_in(scene, setup)
    add_burst(scene, setup, scale=-2e-3, paths=[fs.Path(0.0, 1.0), fs.Path(8.0, 10 ** (-2 / 20))])
    finish(scene)
    expect_syncs(scene, 1)
    scene.reference_delay = 0.0


@test
def t_multipath_ten(scene):
    setup = make_setup(256, [fs.Format(1024, 32, 640)])
    configure(scene, setup)
    lead_in(scene, setup)
    paths = [fs.Path(30.0 * i, 0.9 ** i) for i in range(10)]
    add_burst(scene, setup, scale=1e-3, paths=paths)
    finish(scene)
    expect_syncs(scene, 1)
    scene.reference_delay = 0.0


@test
def t_multipath_rising(scene):
    # The cluster opens on the direct path one sample ahead of its peak, so a span of 8 ends on
    # the rising edge of the echo 8 samples later and must grow to reach it. At 2.5 dB below the
    # echo the direct path stays the reference at the reset REF_RATIO.
    setup = make_setup(128, [fs.Format(640, 32, 400)], span=8)
    configure(scene, setup)
    lead_in(scene, setup)
    add_burst(scene, setup, scale=2e-3, paths=[fs.Path(0.0, 0.75), fs.Path(8.0, 1.0)])
    finish(scene)
    expect_syncs(scene, 1)
    scene.reference_delay = 0.0


@test
def t_noise_only(scene):
    setup = make_setup(128, short_classes(128, 4))
    configure(scene, setup)
    stream = fs.noise_stream(0.15, seed=scene.seed)
    scene.samples(stream.samples, 120)
    finish(scene)
    expect_syncs(scene, 0)


@test
def t_noise_impulsive(scene):
    setup = make_setup(128, short_classes(128, 4))
    configure(scene, setup)
    stream = fs.noise_stream(0.15, seed=scene.seed, click_rate=100.0)
    scene.samples(stream.samples, 120)
    finish(scene)
    expect_syncs(scene, 0)


@test
def t_unpaired_age(scene):
    # chirp pairs whose spacing fits no class
    setup = make_setup(128, [fs.Format(700, 32, 400)], span=SHORT_SPAN)
    configure(scene, setup)
    lead_in(scene, setup)
    for _ in range(2):
        add_burst(scene, setup, fs.Format(420, 32, 200))
    scene.quiet(900 * fs.DECIMATION, 120)
    finish(scene)
    expect_syncs(scene, 0)


@test
def t_history_full(scene):
    setup = make_setup(64, [fs.Format(6144, 32, 400)], span=SHORT_SPAN)
    configure(scene, setup)
    lead_in(scene, setup)
    for _ in range(6):
        add_burst(scene, setup, fs.Format(300, 32, 150))
    finish(scene)
    expect_syncs(scene, 0)


@test
def t_queue_busy(scene):
    # the first burst holds m_bb while three more pair; the last finds the queue full
    setup = make_setup(64, short_classes(64, 1))
    configure(scene, setup)
    lead_in(scene, setup)
    scene.tb("on 0 12 stall 1000000000")
    scene.model_stall(True)
    add_burst(scene, setup)
    for _ in range(3):
        add_burst(scene, setup)
    scene.quiet(64 * fs.DECIMATION)
    scene.model_stall(False)
    scene.tb("release")
    scene.quiet(64 * fs.DECIMATION)
    finish(scene)
    expect_syncs(scene, 3)


@test
def t_stall_cut(scene):
    setup = make_setup(64, short_classes(64, 1))
    configure(scene, setup)
    lead_in(scene, setup)
    scene.tb("on 0 12 stall 1000000000")
    scene.model_stall(True)
    add_burst(scene, setup)
    scene.quiet(8400 * fs.DECIMATION, 60)
    scene.model_stall(False)
    scene.tb("release")
    add_burst(scene, setup)
    finish(scene)
    expect_syncs(scene, 2)
    # the stall takes effect after beat 12, so 13 beats were accepted; m_bb is ready after it
    scene.stall_cuts = {0: (13, True)}


@test
def t_queued_overwritten(scene):
    setup = make_setup(64, short_classes(64, 1))
    configure(scene, setup)
    lead_in(scene, setup)
    scene.tb("on 0 12 stall 1000000000")
    scene.model_stall(True)
    add_burst(scene, setup)
    add_burst(scene, setup)
    scene.quiet(8400 * fs.DECIMATION, 60)
    scene.model_stall(False)
    scene.tb("release")
    # the second record may be dropped at the head or cut with no sample delivered
    scene.loose = {1}
    add_burst(scene, setup)
    finish(scene)
    expect_syncs(scene, 3)
    scene.stall_cuts = {0: (13, True)}


@test
def t_overrun(scene):
    # Runs into an empty FIFO with the ddc free. The first two take their first beat in the
    # middle of a baseband sample, so the ddc is free again 18 cycles later. The third and fourth
    # take the beat that completes a sample. The third's sample has an odd count and waits 3
    # cycles for the ring's write slot, which keeps the run's last beat out, and the fourth's has
    # an even count and its run ends with the one beat kept after it is written. The last run
    # lies in the data of a burst, whose output then shows which beats were kept, and which is
    # 4.5 samples short after it, inside the tolerance of its class. Detection is on, but the
    # correlator and the sync unit have long finished their work when a run starts, so they
    # never hold the ring.
    fmt = fs.Format(1024, 32, 700)
    setup = make_setup(64, short_classes(64, 1) + [fmt])
    configure(scene, setup)
    lead_in(scene, setup)
    for count, kept_before, phase in ((12, 0, 0), (24, 1, 2), (79, 7, 0), (77, 3, 1)):
        pad_kept(scene, kept_before, 8)
        scene.overrun(count, phase)
        probe_count(scene)
    scene.quiet(64 * fs.DECIMATION)

    burst = burst_samples(setup, fmt, seed=int(scene.rng.integers(1 << 30)))
    middle = 64 + (setup.chirp.length - 1 + fmt.offset + fmt.length // 2) * fs.DECIMATION
    middle += (1 - kept_count(scene) - middle) % 4
    scene.samples(burst[:middle])
    scene.overrun(burst[middle:middle + 24], 1)
    scene.samples(burst[middle + 24:])
    finish(scene)
    expect_syncs(scene, 1)
    scene.expected_counts = {"OVERRUN": 7 + 18 + 74 + 71 + 18}


def probe_count(scene):
    """Single beats with SAMPLE_COUNT read after each, which shows the beats kept modulo 4."""
    for _ in range(4):
        scene.samples([int(scene.rng.integers(-256, 256))])
        scene.tb("pause 200")
        scene.read("SAMPLE_COUNT")


def kept_count(scene):
    """Beats kept since the last reset."""
    _, segments = prescan(scene)
    first, _, dropped, _ = segments[-1]
    return scene.beats - first - len(dropped)


def pad_kept(scene, remainder, modulus):
    """Quiet beats until the beats kept since reset are remainder modulo modulus."""
    scene.quiet((remainder - kept_count(scene)) % modulus)


def probe(scene_builder, name, seed):
    """Records of a first pass, for tests that place writes relative to them."""
    scene = Scene(name, seed)
    scene_builder(scene, None)
    _, entries, _, _ = render(scene)
    return entries


@test
def t_enable_mid_burst(scene):
    def build(scene, found):
        setup = make_setup(64, short_classes(64, 1))
        configure(scene, setup)
        lead_in(scene, setup)
        if found is not None:
            scene.tb("on 0 12 stall 1000000000")
            scene.model_stall(True)
            scene.trigger_write(0, 12, "CTRL", 0, found[0].complete + 40)
        add_burst(scene, setup, seed=11)
        scene.quiet(200 * fs.DECIMATION)
        if found is not None:
            scene.model_stall(False)
            scene.tb("release")
        scene.write("CTRL", 1)
        lead_in(scene, setup)
        add_burst(scene, setup, seed=12)
        finish(scene)

    found = probe(build, scene.name, scene.seed)
    build(scene, found)
    expect_syncs(scene, 2)
    # the write follows the stall by two cycles, before the block has filled
    scene.enable_cuts = {0: (13, False)}


@test
def t_enable_queued(scene):
    # a queued record is dropped and counted when enable clears
    setup = make_setup(64, short_classes(64, 1))
    configure(scene, setup)
    lead_in(scene, setup)
    scene.tb("on 0 12 stall 1000000000")
    scene.model_stall(True)
    add_burst(scene, setup)
    add_burst(scene, setup)
    scene.write("CTRL", 0)
    scene.quiet(64 * fs.DECIMATION)
    scene.model_stall(False)
    scene.tb("release")
    scene.write("CTRL", 1)
    lead_in(scene, setup)
    add_burst(scene, setup)
    finish(scene)
    expect_syncs(scene, 3)
    # the write comes a whole burst after the stall began, so the block has filled
    scene.enable_cuts = {0: (13, True)}


@test
def t_replica_enabled(scene):
    # replica and count writes while enabled are refused and change nothing
    setup = make_setup(128, short_classes(128, 1))
    configure(scene, setup)
    lead_in(scene, setup)
    scene.write("REPLICA_ADDR", 5)
    for value in (0x7F7F, 0x8080, 0x0000):
        scene.write("REPLICA_DATA", value)
    scene.write("SAMPLE_COUNT", 0x12345678)
    for name in ("REPLICA_ADDR", "REPLICA_COUNT", "REPLICA_LEN"):
        scene.read(name)
    add_burst(scene, setup, scale=-1e-3)
    finish(scene)
    expect_syncs(scene, 1)


ENABLED_ENTRY = 0x807F_807F


def check_enabled_refusals(setup):
    """The model against the interface specification ("Illegal writes"): with ENABLE set, a
    REPLICA_DATA write is refused when any strobe is set and succeeds without one, and neither
    REPLICA_ADDR nor REPLICA_COUNT moves."""
    model = fm.FeModel()
    model.configure(setup.chirp.replica(), CTRL=1)
    before = model.read("REPLICA_ADDR"), model.read("REPLICA_COUNT")
    for strobe in range(16):
        if model.write("REPLICA_DATA", ENABLED_ENTRY, strobe) != (strobe == 0):
            raise SceneError(f"the model answers a REPLICA_DATA write with strobes {strobe:04b} "
                             "while enabled against the specification")
        if (model.read("REPLICA_ADDR"), model.read("REPLICA_COUNT")) != before:
            raise SceneError("the model moves REPLICA_ADDR or REPLICA_COUNT on a write while "
                             "enabled")


@test
def t_replica_enabled_strobes(scene):
    # REPLICA_DATA written with every strobe pattern while enabled, first with REPLICA_ADDR equal
    # to REPLICA_COUNT, where a write taken would move both, then with REPLICA_ADDR inside the
    # replica, where it would also change the burst's correlation
    setup = make_setup(128, short_classes(128, 1))
    check_enabled_refusals(setup)
    configure(scene, setup)
    for address in (None, 5):
        if address is not None:
            scene.write("CTRL", 0)
            scene.write("REPLICA_ADDR", address)
            scene.write("CTRL", 1)
        for strobe in range(16):
            scene.write("REPLICA_DATA", ENABLED_ENTRY, strobe)
            scene.read("REPLICA_ADDR")
            scene.read("REPLICA_COUNT")
        scene.read("REPLICA_DATA")
    lead_in(scene, setup)
    add_burst(scene, setup, scale=-1e-3)
    finish(scene)
    expect_syncs(scene, 1)


@test
def t_replica_length(scene):
    # enable and lengths beyond the entries loaded are refused
    setup = make_setup(512, [fs.Format(1024, 32, 400)])
    scene.write("CTRL", 1)
    scene.read("CTRL")
    load_replica(scene, setup.chirp, 300)
    scene.read("REPLICA_COUNT")
    for length in (512, 1024, 301, 63, 1025, 2047):
        scene.write("REPLICA_LEN", length)
    scene.read("REPLICA_LEN")
    scene.write("REPLICA_LEN", 300)
    scene.read("REPLICA_LEN")
    load_replica(scene, setup.chirp)
    scene.read("REPLICA_COUNT")
    scene.write("REPLICA_LEN", 1024)
    scene.write("REPLICA_LEN", 513)
    configure(scene, setup)
    scene.read("REPLICA_LEN")
    lead_in(scene, setup, gap=300)
    add_burst(scene, setup, gap=300, scale=3e-3)
    finish(scene)
    expect_syncs(scene, 1)


@test
def t_pair_race(scene):
    # one format write lands somewhere in the cycles around a pairing; the pairing must use the
    # old value or the new one
    setup = make_setup(128, short_classes(128, 1))
    fmt = setup.formats[0]
    samples = burst_samples(setup, fmt, scale=1e-3, seed=scene.seed)
    probe_scene = Scene(scene.name, scene.seed)
    configure(probe_scene, setup)
    lead_in(probe_scene, setup)
    first = probe_scene.beats
    probe_scene.samples(samples)
    finish(probe_scene)
    _, entries, _, _ = render(probe_scene)
    if len(entries) != 1:
        raise SceneError("the race burst does not sync")
    complete = entries[0].complete

    choice = scene.seed % 3
    register, value = [("FORMAT_L0", fmt.offset + 7), ("FORMAT_N0", fmt.length - 9),
                       ("REPLICA_K", setup.chirp.coupling - 300)][choice]
    after = (scene.seed * 7) % 14
    pause = (scene.seed * 37) % 180
    configure(scene, setup)
    lead_in(scene, setup)
    assert scene.beats == first
    split = complete - first + 1 + after
    scene.samples(samples[:split])
    scene.race(register, value, {"before": complete, "after": complete + 1}, pause)
    scene.samples(samples[split:])
    finish(scene)
    scene.outcome_options = ["before", "after"]
    scene.note = f"{register} written {after} beats and {pause} cycles after the completing beat"
    expect_syncs(scene, 1)


@test
def t_count_wrap(scene):
    setup = make_setup(128, short_classes(128, 1))
    fmt = setup.formats[0]
    ahead = (setup.chirp.length + 96) + 16 + setup.chirp.length + fmt.spacing // 2
    scene.write("SAMPLE_COUNT", (1 << 32) - ahead)
    configure(scene, setup)
    lead_in(scene, setup)
    add_burst(scene, setup, scale=-3e-3)
    scene.read("SAMPLE_COUNT")
    finish(scene)
    expect_syncs(scene, 1)


def after_reset_beat(scene):
    # an input beat in the first cycle after reset
    scene.samples(np.round(scene.rng.standard_normal(1) * 256.0), 1)


@test
def t_reset_mid_burst(scene):
    setup = make_setup(128, short_classes(128, 1))
    configure(scene, setup)
    lead_in(scene, setup)
    samples = burst_samples(setup, setup.formats[0], seed=scene.seed)
    scene.samples(samples[: samples.size // 2])
    scene.reset(8, ("read", "VERSION"))
    after_reset_beat(scene)
    configure(scene, setup)
    lead_in(scene, setup)
    add_burst(scene, setup, scale=2e-3)
    finish(scene)
    expect_syncs(scene, 1)


@test
def t_reset_mid_output(scene):
    setup = make_setup(128, short_classes(128, 1))
    configure(scene, setup)
    lead_in(scene, setup)
    scene.tb("on 0 20 stall 1000000000")
    scene.model_stall(True)
    add_burst(scene, setup)
    scene.quiet(32 * fs.DECIMATION)
    scene.reset(5, ("write", "THRESHOLD", 3000))
    scene.tb("release")
    after_reset_beat(scene)
    scene.read("THRESHOLD")
    configure(scene, setup)
    lead_in(scene, setup)
    add_burst(scene, setup, scale=-2e-3)
    finish(scene)
    expect_syncs(scene, 1)


@test
def t_reset_mid_load(scene):
    setup = make_setup(128, short_classes(128, 1))
    load_replica(scene, setup.chirp, 70)
    scene.reset(3, ("write", "REPLICA_ADDR", 37))
    after_reset_beat(scene)
    scene.read("REPLICA_COUNT")
    scene.read("REPLICA_ADDR")
    configure(scene, setup)
    lead_in(scene, setup)
    add_burst(scene, setup, scale=4e-3)
    finish(scene)
    expect_syncs(scene, 1)


@test
def t_reset_apb_across(scene):
    # Each access has a reset of its own. Out of reset every write would change its register or
    # answer pslverr, and every read would return data.
    setup = make_setup(64, short_classes(64, 1))
    configure(scene, setup)
    lead_in(scene, setup)
    add_burst(scene, setup, scale=-1e-3)
    accesses = [
        (("write", "THRESHOLD", 3000), ["THRESHOLD"]),
        (("write", "IRQ_ENABLE", 0x1F), ["IRQ_ENABLE"]),
        (("write", "SAMPLE_COUNT", 0x12345678), ["SAMPLE_COUNT"]),
        (("write", "REPLICA_DATA", 0x5A5A), ["REPLICA_ADDR", "REPLICA_COUNT"]),
        (("write", "REPLICA_ADDR", 300), ["REPLICA_ADDR"]),
        (("write", "FORMAT_D0", 100), ["FORMAT_D0"]),
        (("write", "FORMAT_N3", 77), ["FORMAT_N3"]),
        (("write", "CLUSTER_SPAN", 4), ["CLUSTER_SPAN"]),
        (("write", "CTRL", 1), ["CTRL", "STATUS"]),
        (("write", "VERSION", 0x1234), ["VERSION"]),
        (("write", 0x100, 1), ["CTRL"]),
        (("write", 0x006, 1), ["CTRL"]),
        (("read", "VERSION"), []),
        (("read", "THRESHOLD"), []),
        (("read", "FORMAT_D0"), []),
        (("read", 0x100), []),
        (("read", 0x006), []),
    ]
    for early in (False, True):
        for access, reads in accesses:
            scene.reset(int(scene.rng.integers(2, 6)), access, early)
            for name in reads:
                scene.read(name)
    # an access whose setup phase is the first cycle after reset is a normal one
    scene.reset(4)
    scene.write("THRESHOLD", 3000)
    scene.read("THRESHOLD")
    configure(scene, setup)
    lead_in(scene, setup)
    add_burst(scene, setup, scale=2e-3)
    finish(scene)
    expect_syncs(scene, 1)


@test
def t_status_detect(scene):
    # STATUS bit 0 read every second cycle across the end of the replica energy measurement,
    # twice for each length, the second time one cycle later, so that reads meet both sides
    load_replica(scene, fs.Chirp(128))
    for length in (64, 65, 128):
        scene.write("REPLICA_LEN", length)
        for shift in (0, 1):
            scene.write("CTRL", 1)
            if shift:
                scene.tb(f"pause {shift}")
            for _ in range((length + 20) // 2):
                scene.read("STATUS")
            scene.write("CTRL", 0)
            scene.read("STATUS")

    # cleared before the end, set again, then writes that leave ENABLE as it is
    scene.write("REPLICA_LEN", 100)
    scene.write("CTRL", 1)
    for _ in range(4):
        scene.read("STATUS")
    scene.write("CTRL", 0)
    scene.read("STATUS")
    scene.write("CTRL", 1)
    for _ in range(10):
        scene.read("STATUS")
    scene.write("CTRL", 1)
    scene.write("CTRL", 0, 0x2)
    for _ in range(55):
        scene.read("STATUS")

    # with input beats flowing
    scene.write("CTRL", 0)
    scene.quiet(8, 50)
    scene.write("CTRL", 1)
    for _ in range(60):
        scene.read("STATUS")
    scene.quiet(8, 50)
    scene.read("STATUS")
    finish(scene, quiet=100)


@test
def t_target_cycles(scene):
    # The default format. Input beats come every 960 cycles from shortly before each pairing to
    # well after its burst has been output, and every 400 cycles elsewhere to keep the test short.
    setup = make_setup(1024)
    seeds = [int(scene.rng.integers(1 << 30)) for _ in range(2)]
    bursts = [burst_samples(setup, setup.format, scale=scale, snr_db=10.0, seed=seed)
              for scale, seed in zip((-4e-3, 4e-3), seeds)]
    stream = np.concatenate(bursts)

    def build(scene, gaps):
        configure(scene, setup)
        lead_in(scene, setup, gap=400)
        scene.tb(f"target rate {RATE_LIMIT}")
        scene.tb(f"target latency {LATENCY_LIMIT}")
        scene.tb(f"target gap {GAP_LIMIT}")
        scene.samples(stream, gaps)
        scene.measure = True
        finish(scene)

    probe_scene = Scene(scene.name, scene.seed)
    build(probe_scene, 400)
    _, entries, _, _ = render(probe_scene)
    if len(entries) != 2:
        raise SceneError("the target bursts do not sync in the probe")
    first = probe_scene.beats - stream.size
    gaps = np.full(stream.size, 400)
    for entry in entries:
        begin = entry.complete - first - 400
        gaps[max(begin, 0):begin + 800] = RATE_LIMIT
    build(scene, gaps)
    expect_syncs(scene, 2)


def all_addresses():
    return list(range(0, 0x100, 4)) + [0x100, 0x200, 0x7FC, 0xFFC, 0x001, 0x002, 0x003, 0x04A, 0x085]


def read_all(scene):
    for address in all_addresses():
        scene.read(address)


@test
def t_regs_reset(scene):
    read_all(scene)
    finish(scene, quiet=100)


@test
def t_regs_access(scene):
    # every address with all ones, zero and a pattern, read back after each
    for value in (0xFFFFFFFF, 0x00000000, 0xA5C3_0F69, 0x0000_0040, 0x5A3C_F096):
        for address in all_addresses():
            scene.write(address, value)
        read_all(scene)
    finish(scene, quiet=100)


@test
def t_regs_random(scene):
    # random addresses, values and strobes; reads checked against the model as they go
    addresses = all_addresses()
    for _ in range(600):
        address = int(scene.rng.choice(addresses))
        if scene.rng.random() < 0.5:
            value = int(scene.rng.integers(1 << 32))
            if scene.rng.random() < 0.5:
                value &= int(scene.rng.choice([0x7, 0x3F, 0x7FF, 0x1FFF, 0xFFFF]))
            if address == fm.REGISTERS["CTRL"]:
                value &= ~1
            scene.write(address, value, int(scene.rng.integers(16)))
        else:
            scene.read(address)
    read_all(scene)
    finish(scene, quiet=100)


@test
def t_regs_strobes(scene):
    # each byte lane of every writable register alone, then in pairs, read back after each
    writable = [a for a in all_addresses()[:64] if fm.NAMES.get(a) not in fm.READ_ONLY
                and fm.NAMES.get(a) not in ("REPLICA_DATA", None)]
    for strobe in (0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x5, 0xA, 0x0, 0xF):
        for address in writable:
            value = int(scene.rng.integers(1 << 32))
            if address == fm.REGISTERS["CTRL"]:
                value &= ~1
            scene.write(address, value, strobe)
            scene.read(address)
    # replica entries with both field bytes strobed, and with none
    scene.write("REPLICA_ADDR", 0)
    for strobe in (0x3, 0x0, 0xF, 0x7, 0xB):
        scene.write("REPLICA_DATA", int(scene.rng.integers(1 << 32)), strobe)
        scene.read("REPLICA_ADDR")
        scene.read("REPLICA_COUNT")
    finish(scene, quiet=100)


@test
def t_regs_counters(scene):
    # OVERRUN saturates, survives other clears, clears, and counts again; the cause stays until written
    scene.write("IRQ_ENABLE", 0x10, 0x1)
    scene.quiet(40, 200)
    scene.overrun(70000)
    scene.tb("pause 2000")
    scene.read("OVERRUN")
    scene.read("IRQ_STATUS")
    scene.write("COUNTER_CLEAR", 0x0F)
    scene.read("OVERRUN")
    scene.write("COUNTER_CLEAR", 0x10, 0x0)
    scene.read("OVERRUN")
    scene.write("COUNTER_CLEAR", 0x10, 0xE)
    scene.read("OVERRUN")
    scene.write("COUNTER_CLEAR", 0x10, 0x1)
    scene.read("OVERRUN")
    for name in ("SYNCS", "UNPAIRED", "BUSY", "CUT", "COUNTER_CLEAR"):
        scene.read(name)
    scene.write("IRQ_STATUS", 0x10, 0x2)
    scene.read("IRQ_STATUS")
    scene.write("IRQ_STATUS", 0x0F)
    scene.read("IRQ_STATUS")
    scene.write("IRQ_ENABLE", 0x00)
    scene.read("IRQ_STATUS")
    scene.write("IRQ_ENABLE", 0x1F)
    scene.read("IRQ_STATUS")
    scene.write("IRQ_STATUS", 0x10)
    scene.read("IRQ_STATUS")
    scene.quiet(8, 200)
    scene.overrun(12)
    scene.quiet(8, 200)
    finish(scene, quiet=100)


# A counter clear or a cause clear meeting its event in one cycle. The event's cycle is found
# from irq in a first run from reset, and every later run repeats that run exactly, with the
# write placed at an offset from it.

COUNTER_OF_CAUSE = dict(zip(fm.CAUSES, fm.COUNTERS))
EVENTS_OF_CAUSE = {"SYNC": ("sync",), "UNPAIRED": ("unpaired",), "BUSY": ("busy",),
                   "CUT": ("cut", "drop", "disable_drop"), "OVERRUN": ("overrun",)}

# irq rises in the cycle after the event cycle, and a clear whose access phase is in the event
# cycle meets the event
IRQ_TO_SAME_CYCLE = -1
CLEAR_OFFSETS = (-1, 0, 1)


def first_event_beat(scene, cause):
    """Beat of the first model event of the cause, counted from the start of the last segment."""
    render(scene)
    kinds = EVENTS_OF_CAUSE[cause]
    for kind, beat, _ in scene.last_model.log:
        if kind in kinds:
            return beat
    raise SceneError(f"the run raises no {cause} event")


def same_cycle_test(scene, cause, build, event_beat=None, margin=8):
    """build(scene, irq_enable, hook) plays one run from reset and calls hook before its input.
    The model sees each clear margin beats before or after the event, because it places some
    events only to within a baseband sample."""
    counter = COUNTER_OF_CAUSE[cause]
    bit = 1 << fm.CAUSES.index(cause)
    if event_beat is None:
        probe_scene = Scene(scene.name, scene.seed)
        build(probe_scene, bit, lambda s: None)
        event_beat = first_event_beat(probe_scene, cause)

    build(scene, bit, lambda s: s.watch(cause))
    scene.read(counter)
    scene.read("IRQ_STATUS")
    for register in ("COUNTER_CLEAR", "IRQ_STATUS"):
        for offset in CLEAR_OFFSETS:
            # The counter keeps the event only when cleared before it, and the cause is lost
            # only when cleared after it.
            before = offset < 0 if register == "COUNTER_CLEAR" else offset <= 0
            beat = event_beat - margin if before else event_beat + 1 + margin
            scene.reset()
            build(scene, bit, lambda s: s.at(cause, IRQ_TO_SAME_CYCLE + offset, register, bit, beat))
            scene.read(counter)
            scene.read("IRQ_STATUS")
    finish(scene, quiet=100)


def quiet_samples(scene, count, rms=256.0):
    return np.round(scene.rng.standard_normal(count) * rms).astype(np.int64)


@test
def t_clear_syncs(scene):
    setup = make_setup(64, short_classes(64, 1))
    lead = quiet_samples(scene, (setup.chirp.length + 96) * fs.DECIMATION)
    burst = burst_samples(setup, setup.format, seed=int(scene.rng.integers(1 << 30)))

    def build(scene, irq_enable, hook):
        configure(scene, setup, irq_enable)
        hook(scene)
        scene.samples(lead)
        scene.samples(burst)

    same_cycle_test(scene, "SYNC", build)


@test
def t_clear_unpaired(scene):
    # a chirp pair whose spacing fits no class, so both clusters age out
    setup = make_setup(64, short_classes(64, 1))
    lead = quiet_samples(scene, (setup.chirp.length + 96) * fs.DECIMATION)
    pair = burst_samples(setup, fs.Format(180, 16, 60), seed=int(scene.rng.integers(1 << 30)),
                         tail=400 * fs.DECIMATION)

    def build(scene, irq_enable, hook):
        configure(scene, setup, irq_enable)
        hook(scene)
        scene.samples(lead)
        scene.samples(pair)

    same_cycle_test(scene, "UNPAIRED", build)


@test
def t_clear_busy(scene):
    # m_bb held from the start, so the first burst keeps two records queued and the fourth pairing
    # finds the queue full
    setup = make_setup(64, short_classes(64, 1))
    lead = quiet_samples(scene, (setup.chirp.length + 96) * fs.DECIMATION)
    bursts = [burst_samples(setup, setup.format, seed=int(scene.rng.integers(1 << 30)),
                            tail=(SHORT_SPAN + 32) * fs.DECIMATION) for _ in range(4)]
    drain = quiet_samples(scene, 64 * fs.DECIMATION)

    def build(scene, irq_enable, hook):
        configure(scene, setup, irq_enable)
        hook(scene)
        scene.tb("stall 1000000000")
        scene.model_stall(True)
        scene.samples(lead)
        for burst in bursts:
            scene.samples(burst)
        scene.model_stall(False)
        scene.tb("release")
        scene.samples(drain)

    same_cycle_test(scene, "BUSY", build)


@test
def t_clear_cut(scene):
    # m_bb held from the start until the burst's data has left the ring
    setup = make_setup(64, short_classes(64, 1))
    lead = quiet_samples(scene, (setup.chirp.length + 96) * fs.DECIMATION)
    burst = burst_samples(setup, setup.format, seed=int(scene.rng.integers(1 << 30)))
    wait = quiet_samples(scene, 8400 * fs.DECIMATION)
    drain = quiet_samples(scene, 64 * fs.DECIMATION)

    def build(scene, irq_enable, hook):
        configure(scene, setup, irq_enable)
        hook(scene)
        scene.tb("stall 1000000000")
        scene.model_stall(True)
        scene.samples(lead)
        scene.samples(burst)
        scene.samples(wait, 40)
        scene.model_stall(False)
        scene.tb("release")
        scene.samples(drain)

    # The model cuts a stalled burst at the first beat after its oldest sample has left the
    # ring, and the block only after the stall, so the model sees each clear around that beat.
    probe_scene = Scene(scene.name, scene.seed)
    build(probe_scene, 0, lambda s: None)
    render(probe_scene)
    model = probe_scene.last_model
    record = next(payload for kind, _, payload in model.log if kind == "sync")
    oldest = model._index_of(int(fm.window_counts(record)[0][0, 0]))
    gone = int(model.store.beats[oldest + fm.RING_LIMIT])

    # held before its first beat, so no beat of the burst was accepted
    scene.stall_cuts = {0: (0, True)}
    same_cycle_test(scene, "CUT", build, event_beat=gone)


@test
def t_clear_overrun(scene):
    # six beats in consecutive cycles into an empty FIFO with the ddc free, so only the sixth is
    # dropped; detection stays off
    lead = quiet_samples(scene, 40)
    run = quiet_samples(scene, 6, 64.0)

    def build(scene, irq_enable, hook):
        scene.write("IRQ_ENABLE", irq_enable)
        hook(scene)
        scene.samples(lead)
        scene.overrun(run)

    same_cycle_test(scene, "OVERRUN", build, event_beat=45, margin=0)


@test
def t_random_bursts(scene):
    rng = scene.rng
    length = int(rng.choice([64, 128, 256]))
    formats = short_classes(length, 4)
    setup = make_setup(length, formats, span=int(rng.choice([16, 64, 200])))
    configure(scene, setup)
    lead_in(scene, setup)
    scene.tb(f"ready {int(rng.integers(40, 101))}")
    for _ in range(3):
        paths = [fs.Path()]
        for _ in range(int(rng.integers(0, 3))):
            paths.append(fs.Path(float(rng.uniform(3, 40)), float(rng.uniform(0.2, 0.8))))
        add_burst(scene, setup, formats[int(rng.integers(4))], scale=float(rng.uniform(-4e-3, 4e-3)),
                  snr_db=float(rng.uniform(8, 25)), paths=paths,
                  layout="ahead" if rng.random() < 0.25 else "between")
        scene.quiet(int(rng.integers(0, 400)))
    finish(scene)


@test
def t_multipath_many(scene):
    # a weak first path below REF_RATIO of the strongest, then more arrivals than the candidate
    # store holds, falling in strength
    setup = make_setup(128, [fs.Format(1024, 32, 400)], threshold=1600)
    configure(scene, setup)
    lead_in(scene, setup)
    paths = [fs.Path(0.0, 0.2)] + [fs.Path(8.0 + 10.0 * i, 0.9 ** i) for i in range(11)]
    add_burst(scene, setup, scale=1e-3, snr_db=30.0, paths=paths)
    finish(scene)
    expect_syncs(scene, 1)
    scene.reference_delay = 8.0


def saturating_setup(scene, spacing):
    # The carrier phase is held at 3/8 of a turn under a full-scale constant input, so the ddc
    # saturates negative on both rails and a full replica of (-128, -128) takes C^I past its
    # positive limit. Only saturated windows reach the threshold.
    length = 1024
    scene.write("CARRIER", 0x60000000)
    scene.samples([32767], 400)
    scene.write("CARRIER", 0)
    scene.write("REPLICA_ADDR", 0)
    for _ in range(length):
        scene.write("REPLICA_DATA", 0x8080)
    scene.write("REPLICA_LEN", length)
    scene.write("THRESHOLD", 0xFFFF)
    scene.write("CLUSTER_SPAN", 16)
    scene.write("FORMAT_D0", spacing)
    scene.write("IRQ_ENABLE", ALL_CAUSES)
    scene.write("CTRL", 1)
    return length


@test
def t_corr_saturation(scene):
    # one saturated plateau, whose arrival ages out unpaired
    length = saturating_setup(scene, 64)
    scene.samples(np.full((length + 160) * fs.DECIMATION, 32767), 400)
    scene.read("STATUS")
    finish(scene, quiet=100)
    expect_syncs(scene, 0)
    scene.expected_counts = {"UNPAIRED": 1}


@test
def t_saturated_pair(scene):
    # Two saturated plateaus one class spacing apart pair into a burst. The magnitude at each
    # arrival equals the one after it, so the fraction of its time is clamped at one half.
    plateau = 1024 + 32
    gap = 1024 + 64
    scene.write("FORMAT_L0", 32)
    scene.write("FORMAT_N0", 64)
    saturating_setup(scene, plateau + gap)
    for _ in range(2):
        scene.samples(np.full(plateau * fs.DECIMATION, 32767), 400)
        scene.samples(np.zeros(gap * fs.DECIMATION, dtype=np.int64), 400)
    finish(scene)
    expect_syncs(scene, 1)


@test
def t_corr_wait(scene):
    # Detection on with the longest replica, and short runs of 12 beats 40 cycles apart in quiet
    # input. The third baseband sample of a run is offered while the second waits in the
    # correlator's pending register behind the first, so the ring holds it back for most of a
    # correlation. The next beat comes 2,400 cycles later, so no beat is dropped, and a burst
    # follows. The wait checker measures the wait against its bound.
    setup = make_setup(1024)
    configure(scene, setup)
    lead_in(scene, setup, gap=400)
    for _ in range(3):
        scene.samples(np.round(scene.rng.standard_normal(12) * 256), 40)
        gaps = np.full(64, 400)
        gaps[0] = 2400
        scene.quiet(64, gaps)
    add_burst(scene, setup, snr_db=10.0, gap=400)
    finish(scene)
    expect_syncs(scene, 1)


@test
def t_saturated_flat_pair(scene):
    # Two saturated plateaus pair as in saturated_pair, but the first replica entry is (-1, -1),
    # so the last step onto each plateau adds a fraction of an LSB of the correlation. The
    # arrival and both neighbours are then equal once normalized, a flat peak that reads a
    # fraction of zero, and the pair gives a step of exactly one.
    plateau = 1024 + 32
    gap = 1024 + 64
    scene.write("FORMAT_L0", 32)
    scene.write("FORMAT_N0", 64)
    saturating_setup(scene, plateau + gap)
    scene.write("CTRL", 0)
    scene.write("REPLICA_ADDR", 0)
    scene.write("REPLICA_DATA", 0xFFFF)
    scene.write("THRESHOLD", 0xFF00)
    scene.write("CTRL", 1)
    for _ in range(2):
        scene.samples(np.full(plateau * fs.DECIMATION, 32767), 400)
        scene.samples(np.zeros(gap * fs.DECIMATION, dtype=np.int64), 400)
    finish(scene)
    expect_syncs(scene, 1)
    scene.expected_header = {"fraction": 0, "step": 1 << 30, "scale": 0}


# SAMPLE_COUNT loads timed against a baseband sample. Detection stays off, so nothing holds the
# ring, and the beats lie far enough apart that each finds the FIFO empty and the ddc free. The
# ddc then takes a beat in the cycle after it arrives.

LOAD_GAP = 300


def spaced_beats(scene, count):
    scene.samples(np.round(scene.rng.standard_normal(count) * 256.0), LOAD_GAP)


def aligned_beat(scene, phase):
    """One beat at least LOAD_GAP cycles after the last, in a cycle that is phase modulo 4."""
    scene.tb(f"pause {LOAD_GAP}")
    scene.tb(f"align {SLOT_FRAME} {phase}")
    scene.samples(np.round(scene.rng.standard_normal(1) * 256.0), 1)


def read_count(scene):
    # after the last sample has been written and before the next beat
    scene.tb("pause 150")
    scene.read("FILL")
    scene.read("SAMPLE_COUNT")


@test
def t_count_load_complete(scene):
    # Four beats from reset with ENABLE clear, then a load whose access phase is 72 cycles after
    # the fourth beat. It acts in the cycle in which that beat's sample (count 0) completes, so
    # the sample keeps count 0 and is written to the ring without being counted in FILL.
    spaced_beats(scene, 4)
    scene.count_load(72, 0x12345670)
    read_count(scene)
    spaced_beats(scene, 4)
    read_count(scene)
    finish(scene, quiet=100)


@test
def t_count_load_waiting(scene):
    # Sample 1 has an odd count and its last beat in a cycle that is 0 modulo 4, so it is offered
    # in a cycle that is 2 modulo 4 and waits 3 cycles for the write slot. The load acts in the
    # second cycle of that wait.
    spaced_beats(scene, 7)
    aligned_beat(scene, 0)
    scene.count_load(74, 0x89ABCDE1)
    read_count(scene)
    spaced_beats(scene, 4)
    read_count(scene)
    spaced_beats(scene, 4)
    read_count(scene)
    finish(scene, quiet=100)


@test
def t_count_load_sweep(scene):
    # The load's cycle from 3 before a sample's completion to 3 after its acceptance, for an even
    # count, written at once, and an odd one, which waits 3 cycles for the write slot. Each point
    # starts a numbering of that parity well away from any sample, takes one sample in it and
    # loads a count of the same parity around that sample, so the sample's write slot is the
    # same whichever count it carries. FILL and SAMPLE_COUNT are read after that sample and after
    # the next one.
    taken = 1
    for parity in (0, 1):
        complete, accept = fm.sample_cycles(taken, parity)
        for load in range(complete - 3, accept + 4):
            scene.write("SAMPLE_COUNT", int(scene.rng.integers(1 << 31)) * 2 + parity)
            spaced_beats(scene, 3)
            aligned_beat(scene, 0)
            scene.count_load(load - fm.LOAD_DELAY, int(scene.rng.integers(1 << 31)) * 2 + parity)
            read_count(scene)
            spaced_beats(scene, 4)
            read_count(scene)
    finish(scene, quiet=100)


@test
def t_count_load_fill(scene):
    # The loads of count_load_sweep, each with FILL read back to back behind the write, in the
    # cycle after the load acts. A sample of the current numbering is in the ring first, so FILL
    # reads 1 before the load.
    taken = 1
    for parity in (0, 1):
        complete, accept = fm.sample_cycles(taken, parity)
        for load in range(complete - 3, accept + 4):
            scene.write("SAMPLE_COUNT", int(scene.rng.integers(1 << 31)) * 2 + (parity ^ 1))
            spaced_beats(scene, 4)
            read_count(scene)
            spaced_beats(scene, 3)
            aligned_beat(scene, 0)
            scene.count_load(load - fm.LOAD_DELAY, int(scene.rng.integers(1 << 31)) * 2 + parity,
                             parity)
            read_count(scene)
            spaced_beats(scene, 4)
            read_count(scene)
    finish(scene, quiet=100)


# A class with FORMAT_D set and FORMAT_N at its reset value of 0 is not in use.

USED_FORMAT = fs.Format(200, 16, 8)


@test
def t_format_unused_class(scene):
    # FORMAT_D2 of 150 with FORMAT_N2 left at 0. The chirps of the first burst lie 150 samples
    # apart, fit no class in use and age out; the second burst pairs in class 0 and is output
    # whole.
    setup = make_setup(64, [USED_FORMAT])
    scene.write("FORMAT_D2", 150)
    configure(scene, setup)
    lead_in(scene, setup)
    add_burst(scene, setup, fs.Format(150, 16, 8), tail=400 * fs.DECIMATION)
    add_burst(scene, setup, USED_FORMAT)
    finish(scene, most=400_000)
    expect_syncs(scene, 1)
    scene.expected_counts = {"UNPAIRED": 2}


@test
def t_format_unused_span(scene):
    # FORMAT_D3 of 6,144 with FORMAT_N3 left at 0 takes no part in the ageing span, which stays
    # D0 + tau0 = 202 both from the start of detection and after each completion. The clusters of
    # a chirp pair 400 samples apart, which fits no class, have left the history 300 samples
    # after the second chirp. A burst of class 0 follows.
    setup = make_setup(64, [USED_FORMAT])
    scene.write("FORMAT_D3", 6144)
    configure(scene, setup)
    lead_in(scene, setup)
    add_burst(scene, setup, fs.Format(400, 16, 8), tail=300 * fs.DECIMATION)
    scene.tb("pause 2000")
    scene.read("STATUS")
    scene.read("UNPAIRED")
    add_burst(scene, setup, USED_FORMAT)
    finish(scene, most=400_000)
    expect_syncs(scene, 1)
    scene.expected_counts = {"UNPAIRED": 2}


def build_scene(name, seed):
    if name not in TESTS:
        raise SceneError(f"no test named {name}")
    scene = Scene(name, seed)
    TESTS[name](scene)
    return scene


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name", nargs="?")
    parser.add_argument("seed", nargs="?", type=int, default=1)
    parser.add_argument("--folder", default=".")
    parser.add_argument("--list", action="store_true", help="print the test names")
    args = parser.parse_args()
    if args.list:
        print("\n".join(sorted(TESTS)))
        return 0
    if args.name is None:
        parser.error("a test name is needed")
    try:
        scene = build_scene(args.name, args.seed)
        summary = generate(scene, Path(args.folder))
    except SceneError as error:
        print(f"fe_gen: {args.name}: {error}", file=sys.stderr)
        return 1
    print(f"about {scene.cycles / 1e6:.1f} M cycles of input")
    if getattr(scene, "note", None):
        print(scene.note)
    for outcome, bursts, counters, irq, outcomes in summary:
        label = "" if outcome is None else f"{outcome}: "
        print(f"{label}{bursts} bursts {outcomes}, counters {counters}, causes 0x{irq:02x}")
    expected = getattr(scene, "expected_syncs", None)
    if expected is not None:
        syncs = summary[0][2][0]
        if syncs != expected:
            print(f"fe_gen: {args.name}: the model syncs {syncs} bursts where the test needs {expected}",
                  file=sys.stderr)
            return 1
    for name, want in getattr(scene, "expected_counts", {}).items():
        count = summary[0][2][fm.COUNTERS.index(name)]
        if count != want:
            print(f"fe_gen: {args.name}: the model counts {count} {name} where the test needs {want}",
                  file=sys.stderr)
            return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
