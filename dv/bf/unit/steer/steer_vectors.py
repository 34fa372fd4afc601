#!/usr/bin/env python3
"""Steering sets for the steer unit testbench, with the tap words and integer delays that the
bit-exact model expects, written to steer.vec in the test's folder."""

import argparse
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(ROOT / "dv" / "bf" / "model"))

import bf_model  # noqa: E402

BEAMS = 8
CHANNELS = 16
PAIRS = BEAMS * CHANNELS
TAPS = 16
LANES = 4
DELAY_MAX = 49152
GEN_CYCLES = 14400
PASS_CYCLES = 512
RESET_ENTRY = (0, 0x0800)

WEIGHT_EDGES = [-32768, 32767, 0, -1, 1, -32767, 16384, -16384]
DELAY_EDGES = [0, 1, 127, 128, 129, 255, 256, 257, 49151, 49152, 48896, 49024, 12800, 383]

# written: chance that an entry is written before the commit
KINDS = {"none": 0.0, "partial": 0.3, "random": 0.85, "extreme": 1.0}

# each test: the sets it commits, in order
TESTS = {
    "steer_reset_values": [dict(kind="none", masks="reset")],
    "steer_random": [dict(kind="random", hold="periodic", reads=True)],
    "steer_extremes": [dict(kind="extreme", reads=True), dict(kind="extreme", masks="reset")],
    "steer_hold": [dict(kind="random", hold="straddle"), dict(kind="partial", hold="straddle", reads=True),
                   dict(kind="partial", hold="straddle")],
    "steer_reads": [dict(kind="random", reads=True), dict(kind="partial", hold="periodic", reads=True)],
    "steer_reset_mid": [dict(kind="random", abort="early", reads=True), dict(kind="random", reads=True),
                        dict(kind="partial", abort="mid", hold="periodic"), dict(kind="partial"),
                        dict(kind="random", abort="late", reads=True), dict(kind="partial")],
    "steer_reset_hold": [dict(kind="random", hold="straddle", abort="hold"), dict(kind="partial", hold="straddle")],
    "steer_two_commits": [dict(kind="random"), dict(kind="partial", hold="periodic", reads=True),
                          dict(kind="partial")],
}

HOLD_CODES = {"none": 0, "straddle": 1, "periodic": 2}


def pick_weight(rng):
    if rng.random() < 0.15:
        return rng.choice(WEIGHT_EDGES)
    return rng.randint(-32768, 32767)


def pick_delay(rng):
    if rng.random() < 0.1:
        return rng.choice(DELAY_EDGES)
    return rng.randint(0, DELAY_MAX)


def make_set(rng, spec, table):
    kind = spec["kind"]
    written = []
    for pair in range(PAIRS):
        if rng.random() < KINDS[kind]:
            if kind == "extreme":
                entry = (DELAY_EDGES[pair % len(DELAY_EDGES)], WEIGHT_EDGES[(pair // 3) % len(WEIGHT_EDGES)])
            else:
                entry = (pick_delay(rng), pick_weight(rng))
            table[pair] = entry
            written.append(1)
        else:
            written.append(0)

    if spec.get("masks") == "reset":
        beam_mask, chan_mask = 0xFF, 0xFFFF
    else:
        beam_mask = rng.randint(1, 0xFF)
        chan_mask = 0xFFFF if rng.random() < 0.25 else rng.randint(0, 0xFFFF)

    # straddle: the first pass starts before the end of generation and runs across it
    hold = HOLD_CODES[spec.get("hold", "none")]
    lead = rng.choice([0, 1, 2, 511, 512, rng.randint(3, 510)])
    back = rng.randint(0, 2)

    abort = 0
    if spec.get("abort") == "early":
        abort = rng.choice([1, 2, rng.randint(3, 8)])
    elif spec.get("abort") == "mid":
        abort = rng.randint(9, GEN_CYCLES - 9)
    elif spec.get("abort") == "late":
        abort = rng.choice([GEN_CYCLES, GEN_CYCLES - 1, rng.randint(GEN_CYCLES - 8, GEN_CYCLES - 2)])
    elif spec.get("abort") == "hold":
        lead = rng.randint(0, PASS_CYCLES - 2)
        abort = GEN_CYCLES + rng.randint(0, PASS_CYCLES - 1 - lead)

    words = []
    delays = []
    for pair in range(PAIRS):
        delay, weight = table[pair]
        channel = pair % CHANNELS
        taps = bf_model.taps(delay, weight, bool((chan_mask >> channel) & 1))
        if len(taps) != TAPS:
            sys.exit(f"model gave {len(taps)} taps for pair {pair}")
        for group in range(TAPS // LANES):
            word = 0
            for lane in range(LANES):
                word |= (int(taps[LANES * group + lane]) & 0xFFFF) << (16 * lane)
            words.append(word)
        delays.append(delay >> 8)

    lines = [f"set {abort} {hold} {lead} {back} {int(spec.get('reads', False))} {beam_mask} {chan_mask}"]
    lines += [f"{flag} {delay} {weight & 0xFFFF}" for flag, (delay, weight) in zip(written, table)]
    lines += [f"{word:016x}" for word in words]
    lines += [f"{value}" for value in delays]
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name")
    parser.add_argument("seed", type=int)
    parser.add_argument("--folder", required=True)
    args = parser.parse_args()

    if args.name not in TESTS:
        sys.exit(f"unknown test {args.name}")
    rng = random.Random(args.seed)
    table = [RESET_ENTRY] * PAIRS
    lines = [f"sets {len(TESTS[args.name])}"]
    for spec in TESTS[args.name]:
        lines += make_set(rng, spec, table)
        # a reset in the middle returns the shadow table to its reset entries
        if spec.get("abort"):
            table = [RESET_ENTRY] * PAIRS

    folder = Path(args.folder)
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "steer.vec").write_text("\n".join(lines) + "\n")
    print(f"{args.name} seed {args.seed}: {len(TESTS[args.name])} sets written to {folder / 'steer.vec'}")


if __name__ == "__main__":
    main()
