#!/usr/bin/env python3
"""Passes for the engine testbench: line frames, tap banks and the beams that the bit-exact
model expects of each pass, one vector file per test."""

import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(ROOT / "dv" / "bf" / "model"))

import bf_model as bf  # noqa: E402

CHANNELS = bf.CHANNELS
BEAMS = bf.BEAMS
TAPS = bf.TAPS
LANES = 4
DEPTH = bf.LINE_DEPTH
FILL_MAX = bf.FILL_MAX
DELAY_MAX = bf.DELAY_MAX // 256
SMIN = bf.SAMPLE_MIN
SMAX = bf.SAMPLE_MAX

# pass flags, as the testbench reads them
FLAG_DROP_ENABLE = 1
FLAG_SWAP_AT_READY = 2
FLAG_ENABLE_LATE = 4

PASS_CYCLES = 512


def hex16(value):
    return f"{int(value) & 0xFFFF:04x}"


class Vectors:
    """The line, both tap banks and the pass sequence, written as the testbench plays them."""

    def __init__(self, name, rng, first_index=None):
        self.name = name
        self.rng = rng
        self.index = int(rng.integers(0, DEPTH)) if first_index is None else first_index
        self.fill = 0
        self.ring = np.zeros((CHANNELS, DEPTH), dtype=np.int64)
        self.banks = [None, None]
        self.active = 0
        self.lines = [f"start {self.index:02x}"]
        self.passes = 0
        self.running = False
        self.written_in_pass = False
        self.clips = 0
        self.clip_events = 0

    # line

    def idle(self):
        """Wait for the running pass to end."""
        self.lines.append("idle")
        self.running = False

    def frame(self, samples):
        """Write a frame. While a pass runs only the oldest sample, which it never reads, may
        be overwritten, so a second frame waits for the pass to end."""
        if self.written_in_pass:
            self.idle()
        self.written_in_pass = self.running
        samples = np.asarray(samples, dtype=np.int64)
        assert samples.shape == (CHANNELS,)
        assert np.all(samples >= SMIN) and np.all(samples <= SMAX)
        self.index = (self.index + 1) % DEPTH
        self.ring[:, self.index] = samples
        self.fill = min(self.fill + 1, FILL_MAX)
        self.lines.append("frame " + " ".join(hex16(s) for s in samples))

    def restart(self):
        self.fill = 0
        self.lines.append("restart")

    def wait(self, cycles):
        self.lines.append(f"wait {int(cycles)}")
        if cycles >= PASS_CYCLES:
            self.running = False
            self.written_in_pass = False

    def history(self):
        """history[c][a] is channel c in frame n - a, zero from the fill on."""
        ages = (self.index - np.arange(DEPTH)) % DEPTH
        history = self.ring[:, ages].copy()
        history[:, self.fill:] = 0
        return history

    # steering set

    def bank(self, taps, delays, mask):
        """Load the bank the engine does not read."""
        taps = np.asarray(taps, dtype=np.int64)
        delays = np.asarray(delays, dtype=np.int64)
        assert taps.shape == (BEAMS, CHANNELS, TAPS)
        assert delays.shape == (BEAMS, CHANNELS)
        assert np.all(taps >= SMIN) and np.all(taps <= SMAX)
        assert np.all(delays >= 0) and np.all(delays <= DELAY_MAX)
        assert 0 < mask < 256
        self.banks[1 - self.active] = (taps, delays, int(mask))
        self.lines.append(f"bank {mask:02x}")
        words = []
        for b in range(BEAMS):
            for c in range(CHANNELS):
                for g in range(TAPS // LANES):
                    word = 0
                    for k in range(LANES):
                        word |= (int(taps[b, c, LANES * g + k]) & 0xFFFF) << (16 * k)
                    words.append(f"{word:016x}")
        for start in range(0, len(words), 8):
            self.lines.append(" ".join(words[start:start + 8]))
        values = [f"{int(m):02x}" for m in delays.reshape(-1)]
        for start in range(0, len(values), 16):
            self.lines.append(" ".join(values[start:start + 16]))

    def swap(self):
        assert self.banks[1 - self.active] is not None
        self.active = 1 - self.active
        self.lines.append("swap")

    # passes

    def run_pass(self, delay=0, flags=0):
        if flags & FLAG_SWAP_AT_READY:
            assert self.banks[1 - self.active] is not None
            self.active = 1 - self.active
        assert self.banks[self.active] is not None
        taps, delays, mask = self.banks[self.active]
        y, clip = bf.pass_beams(self.history(), taps, delays)
        y = np.asarray(y)
        clip = np.asarray(clip, dtype=bool)
        self.passes += 1
        self.running = True
        self.written_in_pass = False
        self.clips += int(np.sum(clip))
        self.clip_events += sum(1 for b in range(BEAMS) if clip[b] and (mask >> b) & 1)
        self.lines.append(f"pass {int(delay)} {flags:x} {mask:02x} "
                          + " ".join(hex16(v) for v in y) + " "
                          + " ".join("1" if c else "0" for c in clip))
        return y, clip

    def write(self, folder):
        self.lines.append("end")
        path = Path(folder) / f"{self.name}.vec"
        path.write_text("\n".join(self.lines) + "\n")
        print(f"{self.name}: {self.passes} passes, {self.clips} clipped samples, "
              f"{self.clip_events} clip events, {len(self.lines)} lines")
        return path


# stimulus pieces

def random_samples(rng, style="full"):
    if style == "full":
        return rng.integers(SMIN, SMAX + 1, CHANNELS)
    if style == "quiet":
        return np.clip(np.rint(rng.normal(0, 3000, CHANNELS)), SMIN, SMAX).astype(np.int64)
    if style == "min":
        return np.full(CHANNELS, SMIN, dtype=np.int64)
    if style == "max":
        return np.full(CHANNELS, SMAX, dtype=np.int64)
    raise ValueError(style)


def random_delays(rng, low=0, high=DELAY_MAX):
    delays = rng.integers(low, high + 1, (BEAMS, CHANNELS))
    corners = rng.random((BEAMS, CHANNELS)) < 0.1
    delays[corners] = rng.choice([low, high], size=int(np.sum(corners)))
    return delays


def random_mask(rng):
    pick = rng.random()
    if pick < 0.3:
        return 0xFF
    if pick < 0.45:
        return 1 << int(rng.integers(0, BEAMS))
    return int(rng.integers(1, 256))


def farrow_row(rng, scale):
    """Taps of one beam as steering generates them, and the integer delays."""
    fine = rng.integers(0, bf.DELAY_MAX + 1, CHANNELS)
    weights = rng.integers(-scale, scale + 1, CHANNELS)
    chan_mask = 0xFFFF if rng.random() < 0.8 else int(rng.integers(0, 1 << CHANNELS))
    taps = bf.tap_bank(fine[None, :], weights[None, :], chan_mask)[0]
    return taps, fine >> 8


def random_bank(rng, styles=("farrow", "farrow", "small", "sparse", "full", "extreme"),
                delay_high=DELAY_MAX):
    taps = np.zeros((BEAMS, CHANNELS, TAPS), dtype=np.int64)
    delays = random_delays(rng, 0, delay_high)
    for b in range(BEAMS):
        style = styles[int(rng.integers(0, len(styles)))]
        if style == "farrow":
            row, m = farrow_row(rng, int(rng.choice([2048, 8192, SMAX])))
            taps[b] = row
            if delay_high == DELAY_MAX:
                delays[b] = m
        elif style == "small":
            taps[b] = rng.integers(-1024, 1025, (CHANNELS, TAPS))
        elif style == "sparse":
            keep = rng.random((CHANNELS, TAPS)) < 0.1
            taps[b] = np.where(keep, rng.integers(SMIN, SMAX + 1, (CHANNELS, TAPS)), 0)
        elif style == "full":
            taps[b] = rng.integers(SMIN, SMAX + 1, (CHANNELS, TAPS))
        elif style == "extreme":
            taps[b] = int(rng.choice([SMIN, SMAX]))
        elif style == "signs":
            taps[b] = rng.choice([SMIN, SMAX], size=(CHANNELS, TAPS))
        else:
            raise ValueError(style)
    return taps, delays


def edge_bank(rng):
    """Beams whose sums sit on the rounding and saturation edges.

    Channel 14 holds -32768 and channel 15 holds one in every frame, so a beam with taps on
    these two channels only has the sum -32768 t + (sum of its channel 15 taps).
    """
    plan = [
        (SMIN, [-16385]),             # 2^30 - 2^14 - 1: 32767
        (SMIN, [-16384]),             # 2^30 - 2^14: clipped
        (SMAX, [SMIN, -16384]),       # -2^30 - 2^14: -32768
        (SMAX, [SMIN, -16385]),       # -2^30 - 2^14 - 1: clipped
        (0, [-16385]),                # -1
        (0, [-16384]),                # 0
        (0, [16383]),                 # 0
        (0, [16384]),                 # 1
    ]
    taps = np.zeros((BEAMS, CHANNELS, TAPS), dtype=np.int64)
    delays = random_delays(rng)
    for b, (t14, unit) in enumerate(plan):
        taps[b, 14, int(rng.integers(0, TAPS))] = t14
        places = rng.choice(TAPS, size=len(unit), replace=False)
        for place, value in zip(places, unit):
            taps[b, 15, place] = value
    return taps, delays


def extreme_bank(rng):
    """Every product at its largest, in both signs, to reach the ends of the accumulator."""
    taps = np.zeros((BEAMS, CHANNELS, TAPS), dtype=np.int64)
    values = [SMIN, SMAX, SMIN, SMAX, 0, 1, -1, SMIN]
    for b in range(BEAMS):
        taps[b] = values[b]
    taps[7] = rng.choice([SMIN, SMAX], size=(CHANNELS, TAPS))
    return taps, random_delays(rng)


# passes in a row, with the knobs of each test

def pass_sequence(v, rng, count, back_to_back=0.3, restart=0.0, small_fill=False,
                  frames_after=0.3, swap=0.0, swap_ready=0.0, drop_enable=0.0,
                  enable_late=0.0, styles=None, samples="full", delay_high=DELAY_MAX):
    def new_bank():
        if styles is None:
            taps, delays = random_bank(rng, delay_high=delay_high)
        else:
            taps, delays = random_bank(rng, styles=styles, delay_high=delay_high)
        v.bank(taps, delays, random_mask(rng))

    for _ in range(count):
        flags = 0
        if rng.random() < restart:
            v.restart()
            frames = int(rng.integers(1, 24)) if small_fill else int(rng.integers(1, 300))
        else:
            frames = 1
        # frames written after the running pass ends, or while it still runs
        if rng.random() < frames_after:
            v.wait(PASS_CYCLES + int(rng.integers(0, 40)))
        for _ in range(frames):
            v.frame(random_samples(rng, samples))
        if rng.random() < swap:
            new_bank()
            v.swap()
        elif rng.random() < swap_ready:
            new_bank()
            flags |= FLAG_SWAP_AT_READY
        if rng.random() < drop_enable:
            flags |= FLAG_DROP_ENABLE
        if rng.random() < enable_late:
            flags |= FLAG_ENABLE_LATE
        delay = 0 if rng.random() < back_to_back else int(rng.integers(0, 900))
        v.run_pass(delay, flags)


def start(v, rng, frames=FILL_MAX, samples="full", styles=None, delay_high=DELAY_MAX):
    if styles is None:
        taps, delays = random_bank(rng, delay_high=delay_high)
    else:
        taps, delays = random_bank(rng, styles=styles, delay_high=delay_high)
    v.bank(taps, delays, random_mask(rng))
    v.swap()
    for _ in range(frames):
        v.frame(random_samples(rng, samples))


# tests

def case_basic(v, rng):
    start(v, rng, samples="quiet", styles=("farrow",))
    pass_sequence(v, rng, 12, back_to_back=0.5, samples="quiet", styles=("farrow",), swap=0.2)


def case_fill(v, rng):
    # delays near the fill, so that it falls inside a tap group
    start(v, rng, frames=1, delay_high=24)
    pass_sequence(v, rng, 30, restart=0.6, small_fill=True, delay_high=24, swap=0.2)
    pass_sequence(v, rng, 10, restart=0.5, small_fill=False, swap=0.2)


def case_clip(v, rng):
    taps, delays = extreme_bank(rng)
    v.bank(taps, delays, 0x5A)
    v.swap()
    for style in ("min", "max", "full"):
        for _ in range(FILL_MAX):
            v.frame(random_samples(rng, style))
        v.run_pass(0, 0)
        v.frame(random_samples(rng, style))
        v.run_pass(0, 0)
    pass_sequence(v, rng, 10, styles=("extreme", "signs", "full"), swap=0.3)


def case_edges(v, rng):
    taps, delays = edge_bank(rng)
    v.bank(taps, delays, 0xFF)
    v.swap()

    def edge_frame():
        samples = random_samples(rng)
        samples[14] = SMIN
        samples[15] = 1
        v.frame(samples)

    for _ in range(FILL_MAX):
        edge_frame()
    for n in range(8):
        if n % 2:
            v.bank(*edge_bank(rng), random_mask(rng))
            v.swap()
        edge_frame()
        v.run_pass(0 if n % 3 else 300, 0)


def case_back_to_back(v, rng):
    start(v, rng)
    pass_sequence(v, rng, 20, back_to_back=1.0, frames_after=0.0)
    pass_sequence(v, rng, 10, back_to_back=0.5, frames_after=0.0, restart=0.3, swap_ready=0.3)


def case_swap(v, rng):
    start(v, rng)
    pass_sequence(v, rng, 24, back_to_back=0.4, swap=0.3, swap_ready=0.5, restart=0.1)


def case_enable(v, rng):
    start(v, rng)
    pass_sequence(v, rng, 24, back_to_back=0.5, drop_enable=0.6, enable_late=0.4,
                  swap_ready=0.2, restart=0.1)


def case_random(v, rng):
    start(v, rng, frames=int(rng.integers(1, FILL_MAX + 40)))
    pass_sequence(v, rng, 60, back_to_back=0.4, restart=0.15, small_fill=bool(rng.random() < 0.5),
                  swap=0.15, swap_ready=0.15, drop_enable=0.2, enable_late=0.2,
                  frames_after=0.3)


CASES = {
    "engine_basic": case_basic,
    "engine_fill": case_fill,
    "engine_clip": case_clip,
    "engine_edges": case_edges,
    "engine_back_to_back": case_back_to_back,
    "engine_swap": case_swap,
    "engine_enable": case_enable,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name")
    parser.add_argument("seed", type=int)
    parser.add_argument("--folder", default=".")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    v = Vectors(args.name, rng)
    if args.name in CASES:
        CASES[args.name](v, rng)
    elif args.name.startswith("engine_random"):
        case_random(v, rng)
    else:
        sys.exit(f"unknown test {args.name}")
    if v.passes == 0:
        sys.exit(f"{args.name}: no pass generated")
    Path(args.folder).mkdir(parents=True, exist_ok=True)
    v.write(args.folder)


if __name__ == "__main__":
    main()
