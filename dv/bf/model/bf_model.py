"""Bit-exact reference model of the array beamformer: taps, beams and the cycle-level flow."""

import functools
import re
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
FARROW_PKG = ROOT / "rtl" / "bf" / "pkg" / "enm_bf_farrow_pkg.sv"

CHANNELS = 16
BEAMS = 8
TAPS = 16
BULK = 7
LINE_DEPTH = 256
FILL_MAX = 256
DELAY_MAX = 49152
SAMPLE_MIN = -(1 << 15)
SAMPLE_MAX = (1 << 15) - 1
OUT_SHIFT = 15


# farrow table

@functools.lru_cache(maxsize=1)
def farrow_table():
    """(order, fraction bits, Coef as int64 (16, order + 1)) from the generated package."""
    try:
        text = FARROW_PKG.read_text()
    except OSError as error:
        raise RuntimeError(f"cannot read the Farrow table: {error}") from error

    def param(name):
        found = re.search(rf"localparam\s+int\s+unsigned\s+{name}\s*=\s*(\d+)\s*;", text)
        if not found:
            raise RuntimeError(f"{FARROW_PKG.name}: no localparam {name}")
        return int(found.group(1))

    order = param("FarrowOrder")
    frac = param("CoefFrac")
    width = param("CoefW")
    body = re.search(r"localparam\s+int\s+Coef\s*\[\s*(\d+)\s*\]\s*\[[^\]]*\]\s*=\s*'\{(.*?)\}\s*;",
                     text, re.S)
    if not body:
        raise RuntimeError(f"{FARROW_PKG.name}: no Coef table")
    rows = re.findall(r"'\{([^{}]*)\}", body.group(2))
    coef = []
    for row in rows:
        items = [item.strip() for item in row.split(",")]
        if not all(re.fullmatch(r"-?\d+", item) for item in items):
            raise RuntimeError(f"{FARROW_PKG.name}: unparsed Coef row '{row}'")
        coef.append([int(item) for item in items])
    if int(body.group(1)) != TAPS or len(coef) != TAPS or any(len(row) != order + 1 for row in coef):
        raise RuntimeError(f"{FARROW_PKG.name}: Coef is not {TAPS} rows of {order + 1}")
    table = np.array(coef, dtype=np.int64)
    if np.any(table >= (1 << (width - 1))) or np.any(table < -(1 << (width - 1))):
        raise RuntimeError(f"{FARROW_PKG.name}: a coefficient is outside {width} bits")
    table.setflags(write=False)
    return order, frac, table


# taps

def sat16(value):
    return np.clip(value, SAMPLE_MIN, SAMPLE_MAX)


@functools.lru_cache(maxsize=1)
def _horner_all():
    """h_j(f) as integers for every fraction f: int64 (256, 16)."""
    order, _, coef = farrow_table()
    f = np.arange(256, dtype=np.int64)[:, None]
    acc = np.broadcast_to(coef[:, order], (256, TAPS)).astype(np.int64)
    for p in range(order - 1, -1, -1):
        acc = coef[:, p][None, :] + ((acc * f + 128) >> 8)
    acc.setflags(write=False)
    return acc


def taps(delay, weight, on):
    """Tap set of one pair: int64 (16,), zeros when the channel is muted."""
    delay = int(delay)
    weight = int(weight)
    if not 0 <= delay <= DELAY_MAX:
        raise ValueError(f"delay {delay} outside 0..{DELAY_MAX}")
    if not SAMPLE_MIN <= weight <= SAMPLE_MAX:
        raise ValueError(f"weight {weight} outside Q1.15")
    if not on:
        return np.zeros(TAPS, dtype=np.int64)
    _, frac, _ = farrow_table()
    acc = _horner_all()[delay & 0xFF]
    return sat16((acc * weight + (1 << (frac - 1))) >> frac)


def tap_bank(delays, weights, chan_mask):
    """Taps of a whole set: delays and weights (8, 16) integers, chan_mask 16 bits -> (8, 16, 16)."""
    _, frac, _ = farrow_table()
    delays = np.asarray(delays, dtype=np.int64)
    weights = np.asarray(weights, dtype=np.int64)
    acc = _horner_all()[delays & 0xFF]
    bank = sat16((acc * weights[:, :, None] + (1 << (frac - 1))) >> frac)
    on = np.array([(chan_mask >> c) & 1 for c in range(CHANNELS)], dtype=bool)
    bank[:, ~on, :] = 0
    return bank


# beams

def pass_beams(history, taps, delays):
    """Beam samples and clip flags of one pass.

    history (16, 256): history[c][a] is channel c in frame n - a, zero for a >= fill.
    taps (8, 16, 16); delays (8, 16) integer delays m.
    """
    history = np.asarray(history, dtype=np.int64)
    taps = np.asarray(taps, dtype=np.int64)
    delays = np.asarray(delays, dtype=np.int64)
    index = delays[:, :, None] + np.arange(TAPS)[None, None, :]
    chan = np.arange(CHANNELS)[None, :, None]
    samples = history[chan, index]
    total = np.sum(taps * samples, axis=(1, 2))
    raw = (total + (1 << (OUT_SHIFT - 1))) >> OUT_SHIFT
    y = sat16(raw)
    return y, raw != y


def beam_stream(x, taps, delays):
    """One beam over a stream of frames, as successive passes with the line full.

    x (16, N) integers, frame n in column n and zero before frame 0; taps (16, 16); delays (16,)
    integer delays m. Returns y and the clip flags, both (N,).
    """
    x = np.asarray(x, dtype=np.int64)
    taps = np.asarray(taps, dtype=np.int64)
    frames = x.shape[1]
    total = np.zeros(frames, dtype=np.int64)
    for c in range(CHANNELS):
        m = int(delays[c])
        if not np.any(taps[c]):
            continue
        kernel = np.zeros(m + TAPS, dtype=np.int64)
        kernel[m:] = taps[c]
        total += np.convolve(x[c], kernel)[:frames]
    raw = (total + (1 << (OUT_SHIFT - 1))) >> OUT_SHIFT
    y = sat16(raw)
    return y, raw != y


# cycle-level flow

FIFO_OFFSET = 74
BEAM_SPACING = 64
PASS_RUN = 512
PASS_BUSY_LAST = 522
LATCH_OFFSET = 526
GEN_CYCLES = 14400
OUT_GROUPS = 4
FRAME_BUFFERS = 2
STEER_READ_CYCLES = 3
COUNTER_MAX = 0xFFFF
VERSION = 0x00000100

EV_OVERRUN = 0
EV_FRAME_ERR = 1
EV_DROP = 2
EV_CLIP = 3
EV_COMMIT_DONE = 4
EV_METER_READY = 5

REG_VERSION = 0x000
REG_CTRL = 0x004
REG_COMMIT = 0x008
REG_STATUS = 0x00C
REG_BEAM_MASK = 0x010
REG_CHAN_MASK = 0x014
REG_METER_WINDOW = 0x018
REG_METER_SEQ = 0x01C
REG_IRQ_STATUS = 0x020
REG_IRQ_ENABLE = 0x024
REG_COUNTER_CLEAR = 0x028
REG_COUNTER_BASE = 0x030
REG_METER_CHAN_BASE = 0x100
REG_METER_BEAM_BASE = 0x140
REG_STEER_BASE = 0x400
REG_STEER_LAST = REG_STEER_BASE + 4 * (BEAMS * CHANNELS - 1)

METER_K_RESET = 10
METER_K_MIN = 4
METER_K_MAX = 16
ENTRY_RESET = 0x0800 << 16


def steer_address(beam, channel):
    return REG_STEER_BASE + 4 * (CHANNELS * beam + channel)


def steer_value(delay, weight):
    return ((int(weight) & 0xFFFF) << 16) | (int(delay) & 0xFFFF)


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def strobe_mask(strobe):
    mask = 0
    for byte in range(4):
        if (strobe >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return mask


def is_steer_read(write, addr):
    return not write and REG_STEER_BASE <= addr <= REG_STEER_LAST and addr & 3 == 0


@dataclass
class Stimulus:
    end: int
    beats: list = field(default_factory=list)
    apb: list = field(default_factory=list)
    stalls: list = field(default_factory=list)
    resets: list = field(default_factory=list)


@dataclass
class Outcome:
    beats: list
    apb: list
    irq: list
    log: dict


@dataclass
class SteerSet:
    taps: np.ndarray
    delays: np.ndarray
    beam_mask: int


def generate_set(entries, beam_mask, chan_mask):
    """Committed set from the 128 shadow entries and the two masks."""
    values = np.array(entries, dtype=np.int64).reshape(BEAMS, CHANNELS)
    delays = values & 0xFFFF
    weights = ((values >> 16) & 0xFFFF) ^ 0x8000
    weights -= 0x8000
    return SteerSet(taps=tap_bank(delays, weights, chan_mask), delays=delays >> 8, beam_mask=beam_mask)


def apb_schedule(accesses, in_reset, end):
    """Completion cycle and null flag of every access, from the APB sequencing and the resets."""
    schedule = []
    previous = -1
    for cycle, write, addr, _, _ in accesses:
        setup = max(int(cycle), previous + 1)
        length = STEER_READ_CYCLES if is_steer_read(write, addr) else 1
        complete = setup + length
        null = False
        for t in range(setup, setup + length + 1):
            if t < end and in_reset[t]:
                while t < end and in_reset[t]:
                    t += 1
                complete = t
                null = True
                break
        schedule.append((complete, null))
        previous = complete
    return schedule


class Pass:
    __slots__ = ("start", "frame", "y", "clip", "mask", "placed", "user", "latch", "beam_cycles")

    def __init__(self, start, frame, y, clip, mask, placed, user):
        self.start = start
        self.frame = frame
        self.y = y
        self.clip = clip
        self.mask = mask
        self.placed = placed
        self.user = user
        self.latch = None
        self.beam_cycles = [start + FIFO_OFFSET + BEAM_SPACING * b for b in range(BEAMS)]


class Flow:
    """Registers and state of the block, advanced one cycle at a time."""

    def __init__(self):
        self.frames_complete = 0
        self.reset()

    def reset(self):
        # registers
        self.enable = False
        self.entries = [ENTRY_RESET] * (BEAMS * CHANNELS)
        self.beam_mask = 0xFF
        self.chan_mask = 0xFFFF
        self.meter_k = METER_K_RESET
        self.meter_seq = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.counters = [0, 0, 0, 0]
        self.meter_chan = [0] * CHANNELS
        self.meter_beam = [0] * BEAMS

        # steering
        self.pending = False
        self.done_cycle = 0
        self.generated = None
        self.active = None
        self.valid = False

        # receiver
        self.skip = False
        self.count = 0
        self.partial = [0] * CHANNELS
        self.complete = []
        self.writing = None
        self.write_start = 0
        self.waiting = None

        # line
        self.line = np.zeros((LINE_DEPTH, CHANNELS), dtype=np.int64)
        self.head = 0
        self.fill = 0

        # engine, output and meter
        self.last_pass = None
        self.passes = []
        self.places = 0
        self.fifo = []
        self.fifo_head = 0
        self.mark = False
        self.meter_restart = False
        self.window_count = 0
        self.window_k = 0
        self.window_chan = [0] * CHANNELS
        self.window_beam = [0] * BEAMS

        # events decided in one cycle with their event cycle in the next
        self.delayed = []

    def running(self, t):
        return self.last_pass is not None and t <= self.last_pass + PASS_RUN - 1

    def busy(self, t):
        return self.last_pass is not None and t <= self.last_pass + PASS_BUSY_LAST

    def status(self, t):
        draining = (not self.enable) and self.busy(t)
        return int(self.pending) | (int(self.valid) << 1) | (int(draining) << 2)

    def read(self, addr, t):
        if addr & 3:
            return 0, True
        if addr == REG_VERSION:
            return VERSION, False
        if addr == REG_CTRL:
            return int(self.enable), False
        if addr in (REG_COMMIT, REG_COUNTER_CLEAR):
            return 0, False
        if addr == REG_STATUS:
            return self.status(t), False
        if addr == REG_BEAM_MASK:
            return self.beam_mask, False
        if addr == REG_CHAN_MASK:
            return self.chan_mask, False
        if addr == REG_METER_WINDOW:
            return self.meter_k, False
        if addr == REG_METER_SEQ:
            return self.meter_seq, False
        if addr == REG_IRQ_STATUS:
            return self.irq_status, False
        if addr == REG_IRQ_ENABLE:
            return self.irq_enable, False
        if REG_COUNTER_BASE <= addr < REG_COUNTER_BASE + 16:
            return self.counters[(addr - REG_COUNTER_BASE) >> 2], False
        if REG_METER_CHAN_BASE <= addr < REG_METER_CHAN_BASE + 4 * CHANNELS:
            return self.meter_chan[(addr - REG_METER_CHAN_BASE) >> 2], False
        if REG_METER_BEAM_BASE <= addr < REG_METER_BEAM_BASE + 4 * BEAMS:
            return self.meter_beam[(addr - REG_METER_BEAM_BASE) >> 2], False
        if REG_STEER_BASE <= addr <= REG_STEER_LAST:
            return self.entries[(addr - REG_STEER_BASE) >> 2], False
        return 0, True

    def write(self, addr, data, strobe):
        """Decide a write in its access phase: (pslverr, effect applied for the next cycle or None)."""
        data &= 0xFFFFFFFF
        mask = strobe_mask(strobe)
        if addr & 3:
            return True, None

        def merged(old):
            return (old & ~mask) | (data & mask)

        if addr == REG_CTRL:
            enable = bool(merged(int(self.enable)) & 1)
            if enable and not self.enable:
                if not self.valid:
                    return True, None
                return False, ("enable_set",)
            if self.enable and not enable:
                return False, ("enable_clear",)
            return False, None
        if addr == REG_COMMIT:
            if not data & mask & 1:
                return False, None
            if self.pending:
                return True, None
            return False, ("commit",)
        if REG_STEER_BASE <= addr <= REG_STEER_LAST:
            if strobe & 0xF == 0:
                return False, None
            if self.pending:
                return True, None
            if strobe & 0xF != 0xF or data & 0xFFFF > DELAY_MAX:
                return True, None
            return False, ("steer", (addr - REG_STEER_BASE) >> 2, data)
        if addr == REG_BEAM_MASK:
            if self.pending and strobe & 0xF:
                return True, None
            value = merged(self.beam_mask) & 0xFF
            if value == 0:
                return True, None
            return False, ("beam_mask", value)
        if addr == REG_CHAN_MASK:
            if self.pending and strobe & 0xF:
                return True, None
            return False, ("chan_mask", merged(self.chan_mask) & 0xFFFF)
        if addr == REG_METER_WINDOW:
            value = merged(self.meter_k) & 0x1F
            if not METER_K_MIN <= value <= METER_K_MAX:
                return True, None
            return False, ("meter_window", value)
        if addr == REG_IRQ_STATUS:
            return False, ("irq_clear", data & mask & 0x3F)
        if addr == REG_IRQ_ENABLE:
            return False, ("irq_enable", merged(self.irq_enable) & 0x3F)
        if addr == REG_COUNTER_CLEAR:
            return False, ("counter_clear", data & mask & 0xF)
        return True, None

    def history(self):
        """Channel samples newest first, zero beyond the fill: (16, 256)."""
        order = (self.head - 1 - np.arange(LINE_DEPTH)) % LINE_DEPTH
        values = self.line[order].T.copy()
        values[:, self.fill:] = 0
        return values


def simulate(stim):
    end = int(stim.end)
    in_reset = np.zeros(end + 1, dtype=bool)
    for first, last in stim.resets:
        in_reset[max(first, 0):min(last, end) + 1] = True
    ready = np.ones(end + 1, dtype=bool)
    for first, last in stim.stalls:
        ready[max(first, 0):min(last, end) + 1] = False
    in_reset = in_reset.tolist()
    ready = ready.tolist()

    beats = {}
    for cycle, data, last in stim.beats:
        if int(cycle) in beats:
            raise ValueError(f"two beats in cycle {cycle}")
        beats[int(cycle)] = (signed16(int(data)), bool(last))

    schedule = apb_schedule(stim.apb, in_reset, end)
    completions = {}
    for index, (complete, null) in enumerate(schedule):
        completions[complete] = (index, null)
    responses = [None] * len(stim.apb)

    log = {key: [] for key in ("takes", "drops", "swaps", "latches", "overruns", "frame_errors",
                               "clips", "writes", "passes", "aborted")}
    out_beats = []
    irq_changes = []
    s = Flow()
    irq_value = None

    for t in range(end):
        value = bool(s.irq_status & s.irq_enable)
        if value != irq_value:
            irq_changes.append((t, int(value)))
            irq_value = value

        if in_reset[t]:
            frames_complete = s.frames_complete
            s.reset()
            s.frames_complete = frames_complete
            continue

        events = 0
        mark_set = False
        mark_clear = False
        effect = None

        # register access
        access = completions.get(t)
        if access is not None:
            index, null = access
            _, write, addr, wdata, strobe = stim.apb[index]
            addr = int(addr) & 0xFFF
            if null:
                responses[index] = (t, 0, 0)
            elif write:
                error, effect = s.write(addr, int(wdata), int(strobe))
                responses[index] = (t, 0, int(error))
            else:
                data, error = s.read(addr, t)
                responses[index] = (t, 0 if error else data, int(error))

        # events decided by the beats of the last cycle
        if s.delayed:
            for cause in s.delayed:
                events |= 1 << cause
                mark_set = True
                (log["overruns"] if cause == EV_OVERRUN else log["frame_errors"]).append(t)
            s.delayed = []

        # receiver
        beat = beats.get(t)
        if beat is not None and s.enable:
            data, last = beat
            if s.skip:
                if last:
                    s.skip = False
            elif s.count == 0:
                held = len(s.complete) + (1 if s.writing is not None else 0)
                if held >= FRAME_BUFFERS:
                    s.delayed.append(EV_OVERRUN)
                    s.skip = not last
                elif last:
                    s.delayed.append(EV_FRAME_ERR)
                else:
                    s.partial = [0] * CHANNELS
                    s.partial[0] = data
                    s.count = 1
            else:
                s.partial[s.count] = data
                s.count += 1
                if s.count == CHANNELS:
                    s.count = 0
                    if last:
                        s.complete.append((t + 1, s.partial, s.frames_complete))
                        s.frames_complete += 1
                    else:
                        s.delayed.append(EV_FRAME_ERR)
                        s.skip = True
                elif last:
                    s.count = 0
                    s.delayed.append(EV_FRAME_ERR)

        # swap and pass start
        swap = s.pending and t >= s.done_cycle and not s.running(t)
        if swap:
            s.active = s.generated
            s.generated = None
            s.pending = False
            s.valid = True
            s.meter_restart = True
            events |= 1 << EV_COMMIT_DONE
            mark_set = True
            log["swaps"].append(t)
        elif s.waiting is not None and s.enable and not s.running(t):
            frame, number = s.waiting
            s.waiting = None
            s.last_pass = t
            y, clip = pass_beams(s.history(), s.active.taps, s.active.delays)
            placed = s.places < OUT_GROUPS
            record = Pass(t, number, y.tolist(), clip.tolist(), s.active.beam_mask, placed,
                          s.mark if placed else False)
            if placed:
                s.places += 1
                mark_clear = True
            else:
                events |= 1 << EV_DROP
                mark_set = True
                log["drops"].append(t)
            log["takes"].append((t, number))
            log["passes"].append({"start": t, "frame": number, "fill": s.fill, "y": record.y,
                                  "clip": record.clip, "mask": record.mask, "placed": placed,
                                  "user": int(record.user)})
            s.passes.append(record)

            # meter window
            if s.meter_restart or s.window_count == 0:
                s.meter_restart = False
                s.window_count = 0
                s.window_k = s.meter_k
                s.window_chan = [0] * CHANNELS
                s.window_beam = [0] * BEAMS
            for c in range(CHANNELS):
                s.window_chan[c] += frame[c] * frame[c]
            for b in range(BEAMS):
                s.window_beam[b] += record.y[b] * record.y[b]
            s.window_count += 1
            if s.window_count == 1 << s.window_k:
                record.latch = ([v >> s.window_k for v in s.window_chan],
                                [v >> s.window_k for v in s.window_beam])
                s.window_count = 0

        # write into the line
        if (s.writing is None and s.waiting is None and s.enable and not s.running(t)
                and s.complete and s.complete[0][0] <= t):
            s.writing = s.complete.pop(0)
            s.write_start = t
            log["writes"].append(t)
        elif s.writing is not None and t == s.write_start + CHANNELS - 1:
            _, frame, number = s.writing
            s.line[s.head] = frame
            s.head = (s.head + 1) % LINE_DEPTH
            s.fill = min(s.fill + 1, FILL_MAX)
            s.waiting = (frame, number)
            s.writing = None

        # engine results, fifo entries and meter latch
        if s.passes:
            for record in s.passes:
                cycles = record.beam_cycles
                if cycles[0] <= t <= cycles[-1] and (t - cycles[0]) % BEAM_SPACING == 0:
                    b = (t - cycles[0]) // BEAM_SPACING
                    if (record.mask >> b) & 1:
                        if record.clip[b]:
                            events |= 1 << EV_CLIP
                            log["clips"].append((t, b))
                        if record.placed:
                            last = (record.mask >> (b + 1)) == 0
                            s.fifo.append((t, record.y[b], b, int(record.user), int(last)))
                if record.latch is not None and t == record.start + LATCH_OFFSET:
                    s.meter_chan, s.meter_beam = record.latch
                    s.meter_seq = (s.meter_seq + 1) & 0xFFFF
                    events |= 1 << EV_METER_READY
                    log["latches"].append(t)
            if t >= s.passes[0].start + LATCH_OFFSET:
                s.passes.pop(0)

        # output stream
        if s.fifo_head < len(s.fifo):
            entered, data, dest, user, last = s.fifo[s.fifo_head]
            if entered < t and ready[t]:
                out_beats.append((t, data, dest, user, last))
                s.fifo_head += 1
                if last:
                    s.places -= 1
                if s.fifo_head > 64:
                    del s.fifo[:s.fifo_head]
                    s.fifo_head = 0

        # counters, causes and mark
        counter_clear = 0
        irq_clear = 0
        if effect is not None:
            if effect[0] == "counter_clear":
                counter_clear = effect[1]
            elif effect[0] == "irq_clear":
                irq_clear = effect[1]
        for index in range(4):
            if (counter_clear >> index) & 1:
                s.counters[index] = 0
            elif (events >> index) & 1:
                s.counters[index] = min(s.counters[index] + 1, COUNTER_MAX)
        s.irq_status = (s.irq_status & ~irq_clear) | events
        if mark_clear:
            s.mark = False
        if mark_set:
            s.mark = True

        # register writes take effect
        if effect is not None:
            kind = effect[0]
            if kind == "enable_set":
                s.enable = True
                s.fill = 0
                s.skip = True
                s.count = 0
                s.mark = True
                s.meter_restart = True
            elif kind == "enable_clear":
                s.enable = False
                s.skip = False
                s.count = 0
                s.complete = []
                if s.writing is not None:
                    log["aborted"].append(t + 1)
                s.writing = None
                s.waiting = None
            elif kind == "commit":
                s.pending = True
                s.done_cycle = t + GEN_CYCLES
                s.generated = generate_set(s.entries, s.beam_mask, s.chan_mask)
            elif kind == "steer":
                s.entries[effect[1]] = effect[2] & 0xFFFFFFFF
            elif kind == "beam_mask":
                s.beam_mask = effect[1]
            elif kind == "chan_mask":
                s.chan_mask = effect[1]
            elif kind == "meter_window":
                s.meter_k = effect[1]
            elif kind == "irq_enable":
                s.irq_enable = effect[1]

    # accesses that complete after the last cycle are left out
    return Outcome(beats=out_beats, apb=[r for r in responses if r is not None], irq=irq_changes, log=log)
