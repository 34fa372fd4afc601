#!/usr/bin/env python3
"""Metric streams for the sync unit testbench, with the records and events that
the bit-exact model expects, one file per test."""

import argparse
import importlib.util
import random
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[4]
MODEL_PATH = ROOT / "dv" / "fe" / "model" / "fe_model.py"

CORR_W = 18
MASK32 = (1 << 32) - 1


def load_model():
    if not MODEL_PATH.exists():
        sys.exit(f"bit-exact model missing: {MODEL_PATH}")
    spec = importlib.util.spec_from_file_location("fe_model", MODEL_PATH)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


fe = load_model()


class Stream:
    """Builds a correlator output stream, runs the model on it and writes the commands."""

    def __init__(self, name, count=0, seed=1):
        self.name = name
        self.count = count & MASK32
        self.rng = np.random.default_rng(seed)
        self.settings = fe.Settings()
        self.settings.format_d = [0] * fe.CLASSES
        self.settings.format_l = [0] * fe.CLASSES
        self.settings.format_n = [1] * fe.CLASSES
        self.sync = fe.Sync(self.settings, occupancy=self.occupancy, listener=self.listen)
        self.lines = []
        self.sink_open = True
        self.queued = []
        self.enabled = False
        self.pending = None
        self.totals = {"record": 0, "busy": 0, "unpaired": 0, "cut": 0}
        self.level = 5000**2
        self.held = []
        self.reopens = []
        self.pairings = []
        self.halted_pairings = []
        self.take_armed = False

    # model hooks

    def occupancy(self, _count):
        # an armed take pops the head in the cycle of the push, so the push finds room
        if self.take_armed and self.queued:
            self.queued.pop(0)
            self.take_armed = False
        return len(self.queued)

    def listen(self, event):
        if self.pending is None:
            return
        if event.kind in self.pending:
            self.pending[event.kind] += 1
        if event.kind == "record":
            self.pending_records.append(event.payload)
        if event.kind in ("record", "busy"):
            record = event.payload
            self.pairings.append((len(self.held), self.held.index(record.first_time), record))

    # register writes, taken while the unit is idle

    def config(self, span=None, ratio=None, tol=None, k=None, carrier=None):
        s = self.settings
        s.cluster_span = span if span is not None else s.cluster_span
        s.ref_ratio = ratio if ratio is not None else s.ref_ratio
        s.doppler_tol = tol if tol is not None else s.doppler_tol
        s.replica_k = k if k is not None else s.replica_k
        s.carrier = carrier if carrier is not None else s.carrier
        self.lines.append(
            f"cfg {s.cluster_span:x} {s.ref_ratio:x} {s.doppler_tol:x} {s.replica_k & 0xFFFF:x} "
            f"{s.carrier:x}")

    def format(self, cls, spacing, offset, length):
        self.settings.format_d[cls] = spacing
        self.settings.format_l[cls] = offset
        self.settings.format_n[cls] = length
        self.lines.append(f"fmt {cls:x} {spacing:x} {offset:x} {length:x}")

    def enable(self):
        self.sync.start()
        self.enabled = True
        self.lines.append("enable")

    def disable(self):
        cut = len(self.queued)
        for line in self.queued:
            self.lines.remove(line)
        self.queued = []
        self.totals["cut"] += cut
        self.sync.stop()
        self.enabled = False
        self.lines.append(f"disable {cut:x}")

    def reset(self):
        """Reset at some cycle after the last sample; records still queued are lost."""
        for line in self.queued:
            self.lines.remove(line)
        self.queued = []
        self.sync = fe.Sync(self.settings, occupancy=self.occupancy, listener=self.listen)
        self.enabled = False
        self.lines.append("reset")

    def halt_in_completion(self, delay, corr):
        """Feeds corr up to the sample that completes a cluster that pairs, and clears ENABLE
        delay cycles after that sample is taken, so the pairing is abandoned."""
        for ci, cq, metric, energy, above in self.convert(corr):
            if not self.completes(metric):
                self.feed(ci, cq, metric, energy, above)
                continue
            held = list(self.sync.history)
            cluster = self.sync.cluster
            sequence = self.sync.sequence
            self.sync.listener = None
            events = self.sync.feed(self.count, ci, cq, metric, energy, above)
            self.sync.listener = self.listen
            pairs = [e.payload for e in events if e.kind in ("record", "busy")]
            assert len(pairs) == 1, f"{self.name}: sample {self.count:x} does not pair"
            self.halted_pairings.append((len(held), pairs[0].first_time == held[-1].time,
                                         len(cluster.first), cluster.strongest in cluster.first))
            self.sync.sequence = sequence
            self.lines.append(f"halt {delay:x}")
            self.lines.append(f"smp {self.count:x} {ci & 0x3FFFF:x} {cq & 0x3FFFF:x} {metric:x} "
                              f"{energy:x} {int(above)} 0 0 0 0")
            cut = len(self.queued)
            for line in self.queued:
                self.lines.remove(line)
            self.queued = []
            self.totals["cut"] += cut
            self.sync.stop()
            self.enabled = False
            self.lines.append(f"halted {cut:x}")
            self.count = (self.count + 1) & MASK32
            return
        raise AssertionError(f"{self.name}: no completion to halt in")

    def sink(self, open_):
        self.sink_open = open_
        self.lines.append(f"sink {int(open_)}")

    def take_at_push(self):
        """The testbench takes the head of the queue in the cycle of the next push."""
        self.take_armed = True
        self.lines.append("take_at_push")

    def drain(self):
        self.queued = []
        self.sink(True)
        self.lines.append("drain")

    # samples

    def convert(self, corr):
        """Correlator results of complex correlation values, one per processed sample."""
        corr = np.asarray(corr)
        ci = np.clip(np.round(corr.real), -(1 << 17), (1 << 17) - 1).astype(np.int64)
        cq = np.clip(np.round(corr.imag), -(1 << 17), (1 << 17) - 1).astype(np.int64)
        for i, q in zip(ci.tolist(), cq.tolist()):
            metric = i * i + q * q
            energy = int(self.rng.integers(1 << 30, 1 << 34))
            yield i, q, metric, energy, metric >= self.level

    def samples(self, corr):
        for values in self.convert(corr):
            self.feed(*values)

    def completes(self, metric):
        """True when a sample of this metric completes the open cluster."""
        cluster = self.sync.cluster
        last = self.sync.prev
        return (cluster is not None and self.count == (cluster.end + 1) & MASK32
                and not (last is not None and metric > last.metric))

    def feed(self, ci, cq, metric, energy, above):
        self.pending = {"unpaired": 0, "record": 0, "busy": 0}
        self.pending_records = []
        self.held = [entry.time for entry in self.sync.history]
        last = self.sync.prev
        closes = self.completes(metric)
        self.sync.feed(self.count, ci, cq, metric, energy, above)
        opened = self.sync.cluster
        if closes and opened is not None and opened.start == self.count:
            self.reopens.append((self.count, metric == last.metric))
        hist = len(self.sync.history)
        p = self.pending
        self.lines.append(
            f"smp {self.count:x} {ci & 0x3FFFF:x} {cq & 0x3FFFF:x} {metric:x} {energy:x} "
            f"{int(above)} {p['unpaired']:x} {p['record']:x} {p['busy']:x} {hist:x}")
        for record in self.pending_records:
            line = self.record_line(record)
            self.lines.append(line)
            if not self.sink_open:
                self.queued.append(line)
        for kind in ("unpaired", "record", "busy"):
            self.totals[kind] += p[kind]
        self.pending = None
        self.count = (self.count + 1) & MASK32

    @staticmethod
    def record_line(r):
        return (f"rec {r.format_class:x} {r.sequence:x} {r.first_refined:x} {r.step & MASK32:x} "
                f"{r.scale & MASK32:x} {r.start:x} {r.rot:x} {r.length:x} {r.metric_first:x} "
                f"{r.metric_second:x} {r.energy_first:x}")

    def noise(self, length, sigma=40.0):
        return (self.rng.normal(0, sigma, length) + 1j * self.rng.normal(0, sigma, length))

    def quiet(self, length, sigma=40.0):
        self.samples(self.noise(length, sigma))

    def write(self, folder):
        self.lines.append("end")
        path = Path(folder) / f"{self.name}.vec"
        path.write_text("\n".join(self.lines) + "\n")
        return path


def burst(length, paths, sigma=40.0, rng=None, lobe=1.0, smooth=False):
    """Correlation of a chirp over length samples: paths are (position, amplitude, phase)."""
    rng = rng if rng is not None else np.random.default_rng(0)
    n = np.arange(length, dtype=np.float64)
    out = rng.normal(0, sigma, length) + 1j * rng.normal(0, sigma, length)
    for position, amplitude, phase in paths:
        x = (n - position) / lobe
        shape = np.exp(-x * x) if smooth else np.sinc(x)
        out += amplitude * shape * np.exp(1j * phase)
    return out


def chirp_pair(stream, gap_before, spacing, scale, paths, tail, lobe=1.0, smooth=False):
    """Two copies of one multipath chirp, the second spacing / (1 + scale) after the first."""
    first = gap_before + 0.37
    second = first + spacing / (1.0 + scale)
    end = int(second + tail)
    shifted = [(first + p, a, ph) for p, a, ph in paths]
    shifted += [(second + p * 1.0, a, ph + 0.7) for p, a, ph in paths]
    stream.samples(burst(end, shifted, rng=stream.rng, lobe=lobe, smooth=smooth))


# cases

def case_single_pair(folder):
    s = Stream("sync_single_pair", count=1000, seed=11)
    s.config(span=32)
    s.format(0, 400, 30, 100)
    s.enable()
    chirp_pair(s, 40, 400, 2e-3, [(0, 60000, 0.3)], 60)
    chirp_pair(s, 80, 400, -3.5e-3, [(0, 45000, 2.0)], 60)
    s.quiet(40)
    return s.write(folder)


def case_echo_tolerance(folder):
    # direct path and an echo 12 samples later at -2 dB, negative Doppler
    s = Stream("sync_echo_tolerance", count=50000, seed=12)
    s.config(span=32)
    s.format(0, 1000, 100, 500)
    s.enable()
    echo = 60000 * 10 ** (-2 / 20)
    chirp_pair(s, 50, 1000, -2e-3, [(0, 60000, 0.1), (12, echo, 1.9)], 80)
    s.quiet(30)
    return s.write(folder)


def case_ten_arrivals(folder):
    # ten resolved arrivals 30 samples apart, the strongest is the tenth
    s = Stream("sync_ten_arrivals", count=7, seed=13)
    s.config(span=480, ratio=6554)
    s.format(0, 1500, 200, 800)
    s.enable()
    paths = [(30 * p, 20000 + 1500 * p, 0.4 * p) for p in range(9)] + [(270, 70000, 1.1)]
    chirp_pair(s, 40, 1500, 1e-3, paths, 520)
    s.quiet(20)
    # the same with a ratio that only the strongest meets
    s.config(ratio=60000)
    chirp_pair(s, 40, 1500, -1e-3, paths, 520)
    s.quiet(20)
    return s.write(folder)


def case_rising_end(folder):
    # a window of 8 samples ends on the rising edge of a strong echo
    s = Stream("sync_rising_end", count=123456, seed=14)
    s.config(span=8, ratio=6554)
    s.format(0, 600, 40, 200)
    s.enable()
    s.level = 10000**2
    chirp_pair(s, 40, 600, 4e-3, [(0, 20000, 0.0), (8, 80000, 1.3)], 40, lobe=2.5, smooth=True)
    s.quiet(30)
    return s.write(folder)


def case_history_full(folder):
    # ten clusters that pair with nothing, then one that pairs with the fourth
    s = Stream("sync_history_full", count=0, seed=15)
    s.config(span=16)
    s.format(0, 6144, 64, 100)
    s.enable()
    peaks = [40 + 100 * p for p in range(10)]
    peaks.append(peaks[3] + 6144)
    length = peaks[-1] + 60
    s.samples(burst(length, [(p + 0.2, 50000, 0.5 * i) for i, p in enumerate(peaks)], rng=s.rng))

    # nine more, then one that pairs with the oldest of a full history, which must leave only
    # after the scan; class 1 stretches the ageing span over the whole run
    s.format(1, 6400, 64, 100)
    peaks = [40 + 100 * p for p in range(9)]
    peaks.append(peaks[1] + 6144)
    length = peaks[-1] + 60
    s.samples(burst(length, [(p + 0.3, 50000, 0.7 * i) for i, p in enumerate(peaks)], rng=s.rng))
    assert s.pairings[-1][:2] == (8, 0), s.pairings
    return s.write(folder)


def case_ageing(folder):
    # entries age out one per sample, also after the span shrinks at a completion
    s = Stream("sync_ageing", count=2**31 - 500, seed=16)
    s.config(span=16)
    s.format(0, 200, 10, 50)
    s.enable()
    s.samples(burst(120, [(20.3, 50000, 0.1), (70.6, 40000, 1.1)], rng=s.rng))
    s.quiet(300)
    s.format(0, 2000, 10, 50)
    s.samples(burst(200, [(20.3, 50000, 0.1), (50.2, 50000, 0.6), (90.8, 40000, 1.1)], rng=s.rng))
    s.format(0, 64, 10, 50)
    s.format(1, 100, 10, 50)
    s.samples(burst(120, [(30.5, 50000, 0.1)], rng=s.rng))
    s.quiet(200)
    return s.write(folder)


def case_two_fit(folder):
    # two entries fit: the earliest pairs, the later one leaves with it, the lowest class wins
    s = Stream("sync_two_fit", count=900, seed=17)
    s.config(span=8, tol=18874)
    s.format(2, 1000, 50, 300)
    s.format(5, 1010, 70, 400)
    s.format(7, 3000, 0, 10)
    s.enable()
    peaks = [20.2, 100.4, 110.1, 1105.3]
    s.samples(burst(1160, [(p, 50000, 0.3 * i) for i, p in enumerate(peaks)], rng=s.rng))
    return s.write(folder)


def case_busy_drop(folder):
    s = Stream("sync_busy_drop", count=77, seed=18)
    s.config(span=16)
    s.format(0, 300, 20, 100)
    s.enable()
    s.sink(False)
    for n in range(4):
        chirp_pair(s, 30, 300, (n - 1.5) * 1e-3, [(0, 50000, 0.2 * n)], 30)
    s.drain()
    chirp_pair(s, 30, 300, 1e-3, [(0, 50000, 0.9)], 30)
    s.quiet(20)
    return s.write(folder)


def case_full_take(folder):
    # the third pairing meets a full queue in the cycle the head is taken and is queued, and the
    # fourth, with no take, is dropped as BUSY
    s = Stream("sync_full_take", count=91, seed=26)
    s.config(span=16)
    s.format(0, 300, 20, 100)
    s.enable()
    s.sink(False)
    for n in range(2):
        chirp_pair(s, 30, 300, (n - 0.5) * 1e-3, [(0, 50000, 0.3 * n)], 30)
    s.take_at_push()
    chirp_pair(s, 30, 300, 1e-3, [(0, 50000, 0.9)], 30)
    chirp_pair(s, 30, 300, -1e-3, [(0, 50000, 1.2)], 30)
    assert not s.take_armed and s.totals["record"] == 3 and s.totals["busy"] == 1, s.totals
    s.drain()
    s.quiet(20)
    return s.write(folder)


def case_disable_queued(folder):
    s = Stream("sync_disable_queued", count=5000, seed=19)
    s.config(span=16)
    s.format(0, 300, 20, 100)
    s.enable()
    s.sink(False)
    chirp_pair(s, 30, 300, 1e-3, [(0, 50000, 0.2)], 30)
    chirp_pair(s, 30, 300, -1e-3, [(0, 50000, 0.7)], 30)
    s.samples(burst(80, [(30.4, 50000, 0.3)], rng=s.rng))
    s.disable()
    s.sink(True)
    s.count = 90000
    s.enable()
    chirp_pair(s, 30, 300, 2e-3, [(0, 50000, 1.2)], 30)
    s.quiet(20)
    return s.write(folder)


def case_disable_completion(folder):
    # each pairing is the longest: nine candidates tried, partner the newest of eight entries
    s = Stream("sync_disable_completion", count=20000, seed=22)
    s.config(span=24, ratio=60000)
    s.format(0, 1000, 40, 200)
    s.format(1, 2000, 40, 200)
    low = 3000 + 0j
    cluster = []
    for weak in range(8):
        cluster += [20000 + 1000j * weak, low]
    cluster += [15000 + 3000j, 60000 + 8000j, 25000 + 4000j, low]

    def lone():
        s.samples(cluster)
        s.quiet(60 - len(cluster))

    def pair():
        s.samples(cluster)
        s.quiet(1000 - len(cluster))
        s.samples(cluster)
        s.quiet(60 - len(cluster))

    # ENABLE falls inside the span (20), entry (150, 300), pair (410) and record (500, 570)
    # steps of a completion of about 590 cycles, with none, one or two records queued
    for number, delay in enumerate((20, 150, 300, 410, 500, 570)):
        queued = number % 3
        s.enable()
        s.sink(queued == 0)
        for _ in range(queued):
            pair()
        for _ in range(7):
            lone()
        s.samples(cluster)
        s.quiet(1000 - len(cluster))
        s.halt_in_completion(delay, np.concatenate([cluster, s.noise(40)]))
        s.sink(True)
    for held, newest, first, strongest_first in s.halted_pairings:
        assert held == 8 and newest and first == 8 and not strongest_first

    s.enable()
    pair()
    s.quiet(20)
    assert s.totals["record"] == 7 and s.totals["cut"] == 6, s.totals
    return s.write(folder)


def case_reopen(folder):
    # the sample after a cluster's end is above the threshold and completes it, then opens the
    # next cluster of a reverberation that is stronger than the completed one
    s = Stream("sync_reopen", count=70000, seed=23)
    s.config(span=16, ratio=26214)
    s.format(0, 600, 20, 100)
    s.enable()
    tail = [7500, 7000, 6500, 6200, 6000, 5800, 5600, 5500]
    echo = [15000, 50000, 90000 + 10000j, 50000, 25000, 15000, 10000, 8000, 7000, 6500, 6000,
            5800, 5600, 5400, 5200, 4000]
    # equal metrics at the end and after it, the end sample an arrival
    level = [9000, 20000 + 5000j, 12000, 30000 + 8000j, 18000, 12000, 9000] + tail
    level += [6000 + 1000j, 1000 + 6000j] + echo
    # lower after the end, the end sample falling
    lower = [9000, 30000, 20000, 15000, 12000, 10000, 9000, 8000, 7000, 6500, 60000, 30000,
             12000, 9000, 8000, 7000, 6500, 4000]
    reference = 1

    # as second chirp, then as first chirp, then with a span of 8 as first chirp
    s.quiet(30)
    s.samples([20000 + 5000j])
    s.quiet(600 - reference - 1)
    s.samples(level)
    s.quiet(1500)
    s.samples(level)
    s.quiet(600 - len(level) + reference - 1)
    s.samples([20000 + 5000j])
    s.quiet(1500)
    s.config(span=8)
    s.samples(lower)
    s.quiet(600 - len(lower) + reference - 1)
    s.samples([20000 + 5000j])
    s.quiet(800)

    assert [equal for _, equal in s.reopens] == [True, True, False, False], s.reopens
    own = 30000**2 + 8000**2
    records = [record for _, _, record in s.pairings]
    assert len(records) == 3 and records[0].metric_second == own and records[1].metric_first == own
    assert records[2].metric_first == 30000**2
    return s.write(folder)


def case_unused_length(folder):
    # class 2 has D set and N at its reset value, so arrivals at its spacing never pair until N
    # is written
    s = Stream("sync_unused_length", count=4000, seed=27)
    s.config(span=16)
    s.format(0, 200, 10, 8)
    s.format(2, 150, 0, 0)
    s.enable()
    peaks = [40.3, 190.6, 240.2]
    s.samples(burst(300, [(p, 50000, 0.4 * i) for i, p in enumerate(peaks)], rng=s.rng))
    s.quiet(100)
    s.samples(burst(250, [(30.4, 50000, 0.9), (180.7, 50000, 1.5)], rng=s.rng))
    s.quiet(300)

    s.format(2, 150, 0, 16)
    s.samples(burst(250, [(30.5, 50000, 2.1), (180.2, 50000, 0.3)], rng=s.rng))
    s.quiet(40)

    records = [(r.format_class, r.length) for _, _, r in s.pairings]
    assert records == [(0, 8), (2, 16)], records
    assert s.pairings[0][:2] == (2, 0), s.pairings
    assert s.totals["unpaired"] == 2, s.totals
    return s.write(folder)


def case_unused_span(folder):
    # class 3 would stretch the ageing span to 2010 samples, but with N at 0 it is out of use
    # and the span stays that of class 0; class 4 has N but no D
    s = Stream("sync_unused_span", count=60000, seed=28)
    s.config(span=16)
    s.format(0, 200, 10, 8)
    s.format(3, 2000, 0, 0)
    s.format(4, 0, 5, 100)
    s.enable()
    pair = [(30.3, 50000, 0.2), (2030.6, 50000, 1.0)]
    s.samples(burst(2100, pair, rng=s.rng))
    s.quiet(300)
    assert s.totals["unpaired"] == 2 and not s.pairings, (s.totals, s.pairings)

    s.format(3, 2000, 0, 50)
    s.samples(burst(2100, pair, rng=s.rng))
    s.quiet(40)

    records = [(r.format_class, r.length) for _, _, r in s.pairings]
    assert records == [(3, 50)] and s.totals["unpaired"] == 2, (records, s.totals)
    return s.write(folder)


def case_count_wrap(folder):
    s = Stream("sync_count_wrap", count=(1 << 32) - 380, seed=20)
    s.config(span=24, k=0xFC00)
    s.format(0, 400, 300, 100)
    s.format(1, 350, 20, 60)
    s.enable()
    chirp_pair(s, 20, 400, -4e-3, [(0, 50000, 0.2), (5, 30000, 1.0)], 40)
    s.samples(burst(120, [(30.4, 50000, 0.3)], rng=s.rng))
    s.quiet(500)
    return s.write(folder)


def case_plateau(folder):
    # equal metrics: the earliest of two equal strongest arrivals, a flat top at the end of a
    # window, peaks with equal neighbours and an arrival on the first sample
    s = Stream("sync_plateau", count=3000, seed=21)
    s.config(span=48)
    s.format(0, 200, 10, 20)
    s.enable()
    low = [40 + 30j, -20 + 10j]
    weak = [8000 + 100j * k for k in range(8)]
    part = low * 3
    for value in weak:
        part += [value, low[0]]
    part += [30000 + 40000j, low[0], 40000 + 30000j, low[1]]
    s.samples(part)
    s.quiet(221 - len(part))
    s.samples([low[0], 60000 + 1000j, low[1]])
    s.quiet(400)

    s.config(span=8)
    s.samples([low[0]] + [10000 + 5000j * k for k in range(8)] + [35000 + 10000j, low[1]])
    s.quiet(196)
    s.samples([low[0], 52000 + 1000j, low[1]])
    s.quiet(400)
    s.samples([low[0], 54576 + 14528j, 54578 + 14528j, 48697 + 28608j, low[1]])
    s.quiet(195)
    s.samples([low[0], 50000 + 20000j, low[1]])
    s.quiet(300)
    s.samples([low[0], 30778 + 36733j, 30779 + 36733j, 31628 + 36004j, low[1]])
    s.quiet(195)
    s.samples([low[0], 50000 + 20000j, low[1]])
    s.quiet(300)

    s.disable()
    s.enable()
    s.samples([50000 + 0j, low[0]])
    s.quiet(197)
    s.samples([low[1], 50000 + 9000j, low[0]])
    s.quiet(40)

    # refinement corners, each paired 200 samples later with a plain peak: a vertex clamped
    # to a quarter sample, q below zero off the centre, both half-sample values clamped to
    # 18 bits, equal half-sample magnitudes, a flat peak and the largest normalizing shift
    for corner in REFINEMENT_CORNERS:
        s.samples([low[0]] + [complex(*v) for v in corner] + [low[1]])
        s.quiet(195)
        s.samples([low[0], 40000 + 30000j, 30000 + 25000j, low[1]])
        s.quiet(300)
    s.level = 1
    for _ in range(2):
        s.samples([0, 1 + 1j, 1j, 0])
        s.quiet(196, sigma=0.0)
    s.quiet(300, sigma=0.0)
    return s.write(folder)


REFINEMENT_CORNERS = [
    ((29215, 10392), (36935, 10537), (36935, -10537)),
    ((29215, 10324), (36935, 10537), (36935, -10537)),
    ((131000, 0), (131071, 0), (131071, 0)),
    ((41000, 25021), (50000, 0), (41000, -25021)),
    ((131070, 0), (131071, 0), (131071, 0)),
]


def case_random(folder, seed):
    rng = random.Random(seed)
    s = Stream(f"sync_random_{seed}", count=rng.randrange(1 << 32), seed=seed)
    classes = rng.sample(range(fe.CLASSES), rng.randint(1, 4))
    spacings = {}
    for cls in classes:
        spacings[cls] = rng.randint(64, 1200)
        s.format(cls, spacings[cls], rng.randint(0, 2000), rng.randint(1, 4000))
    s.config(span=rng.randint(8, 64), ratio=rng.randint(0, 65535), tol=rng.randint(0, 65535),
             k=rng.randint(0, 65535), carrier=rng.randrange(1 << 32))
    s.level = rng.choice([1 << 20, 5000**2, 12000**2])
    s.enable()

    def pair():
        paths = [(0, rng.uniform(15000, 90000), rng.uniform(0, 6.3))]
        for _p in range(rng.randint(0, 4)):
            paths.append((rng.uniform(2, 60), rng.uniform(5000, 90000), rng.uniform(0, 6.3)))
        cls = rng.choice(classes)
        chirp_pair(s, rng.randint(10, 200), spacings[cls], rng.uniform(-4e-3, 4e-3), paths,
                   rng.randint(20, 150), lobe=rng.uniform(0.8, 2.5), smooth=rng.random() < 0.3)

    for _ in range(rng.randint(15, 25)):
        kind = rng.random()
        if kind < 0.55:
            pair()
        elif kind < 0.7:
            paths = [(rng.uniform(20, 80), rng.uniform(5000, 90000), rng.uniform(0, 6.3))
                     for _p in range(rng.randint(1, 4))]
            s.samples(burst(rng.randint(100, 400), paths, rng=s.rng, lobe=rng.uniform(0.8, 2.5)))
        elif kind < 0.78:
            cls = rng.choice(classes)
            s.format(cls, rng.randint(64, 1200), rng.randint(0, 2000), rng.randint(1, 4000))
            spacings[cls] = s.settings.format_d[cls]
            s.config(span=rng.randint(8, 64), ratio=rng.randint(0, 65535))
        elif kind < 0.86:
            s.quiet(rng.randint(50, 1500))
        elif kind < 0.92:
            s.sink(False)
            for _p in range(rng.randint(1, 4)):
                pair()
            s.drain()
        elif kind < 0.96:
            s.sink(False)
            pair()
            s.disable()
            s.sink(True)
            s.count = rng.randrange(1 << 32)
            s.enable()
        else:
            s.sink(False)
            pair()
            s.reset()
            s.sink(True)
            s.enable()
    s.quiet(60)
    return s.write(folder)


CASES = [
    case_single_pair,
    case_echo_tolerance,
    case_ten_arrivals,
    case_rising_end,
    case_history_full,
    case_ageing,
    case_two_fit,
    case_busy_drop,
    case_full_take,
    case_disable_queued,
    case_disable_completion,
    case_reopen,
    case_count_wrap,
    case_plateau,
    case_unused_length,
    case_unused_span,
]

RANDOM_SEEDS = list(range(1, 13))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    folder = Path(args.out)
    folder.mkdir(parents=True, exist_ok=True)
    for case in CASES:
        case(folder)
    for seed in RANDOM_SEEDS:
        case_random(folder, seed)


if __name__ == "__main__":
    main()
