#!/usr/bin/env python3
"""Frame error rates of the fixed-point and floating-point decoders."""

import argparse
import multiprocessing
import os
import sys
import time
from pathlib import Path

# one thread a worker, because the pool already fills every core
for _name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parent))

import float_model as fm  # noqa: E402
from ref_decoder import ReferenceDecoder  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
RESULTS_DIR = ROOT / "build" / "ber"

# demodulator output and header scale
SAMPLE_GAIN = 32
SCALE_NUMERATOR = 64
FER_TARGET = 0.01
DECODED_TARGET = 0.99
GAP_LIMIT_DB = 0.25
FIXED_ALLOWANCE_DB = 0.25
BATCH = 250

# Eb/N0 grids in dB, from about 30% to 0.1% FER for each cumulative rate
RATE_GRIDS = {
    0: np.arange(3.25, 4.76, 0.25),
    1: np.arange(2.75, 4.26, 0.25),
    2: np.arange(2.0, 3.51, 0.25),
    3: np.arange(1.75, 3.26, 0.25),
    4: np.arange(1.75, 3.26, 0.25),
}
HARQ_GRID = np.arange(-1.5, 1.01, 0.25)

_decoder = None


def decoder():
    global _decoder
    if _decoder is None:
        _decoder = ReferenceDecoder()
    return _decoder


def header_scale(sigma):
    """Noise scale of the burst header for noise deviation sigma."""
    return int(min(255, round(SCALE_NUMERATOR / sigma**2)))


def quantize(received):
    """8-bit demodulator output for received samples of unit amplitude."""
    return np.clip(np.rint(SAMPLE_GAIN * received), -128, 127).astype(np.int64)


def scale_block(samples, erase, scale):
    """The block's scaling of 8-bit LLRs to 6 bits."""
    magnitude = np.minimum(31, (np.abs(samples) * scale + 128) >> 8)
    return np.where(erase, 0, np.sign(samples) * magnitude).astype(np.int8)


def combine_block(soft, order, llr):
    total = soft[:, order].astype(np.int64) + llr
    soft[:, order] = np.clip(total, -31, 31).astype(np.int8)


def decode_fixed(soft, mask):
    ok = np.zeros(soft.shape[0], dtype=bool)
    rank = np.zeros(soft.shape[0], dtype=np.int64)
    bits = np.zeros((soft.shape[0], fm.PAYLOAD_BITS), dtype=np.uint8)
    for f in range(soft.shape[0]):
        result = decoder().decode(soft[f], mask)
        ok[f] = result["pass"]
        rank[f] = result["rank"]
        words = result["payload"]
        bits[f] = ((words[:, None] >> np.arange(32, dtype=np.uint32)) & 1).reshape(-1)
    return ok, rank, bits


def rate_batch(args):
    """One batch at one Eb/N0 with increments 0 to top received.

    Both decoders take the same channel samples, which keeps the noise of the
    measured gap small.
    """
    top, ebn0, frames, seed = args
    rng = np.random.default_rng(seed)
    payload = rng.integers(0, 2, size=(frames, fm.PAYLOAD_BITS), dtype=np.uint8)
    code = fm.encode(fm.frame_bits(payload))
    sigma = fm.noise_sigma(ebn0, fm.rate(range(top + 1)))
    scale = header_scale(sigma)
    llr = np.zeros((frames, fm.NUM_POSITIONS))
    soft = np.zeros((frames, fm.NUM_POSITIONS), dtype=np.int8)
    for k in range(top + 1):
        order = fm.TX_ORDER[k]
        received, gain, erase = fm.channel(rng, code[:, order], sigma)
        llr[:, order] = fm.float_llr(received, gain, erase, sigma)
        combine_block(soft, order, scale_block(quantize(received), erase, scale))
    float_ok, _, float_bits = fm.list_decode(llr)
    fixed_ok, _, fixed_bits = decode_fixed(soft, (1 << (top + 1)) - 1)
    float_err = ~float_ok | (float_bits != payload).any(axis=1)
    fixed_err = ~fixed_ok | (fixed_bits != payload).any(axis=1)
    undetected = int((float_ok & (float_bits != payload).any(axis=1)).sum())
    undetected += int((fixed_ok & (fixed_bits != payload).any(axis=1)).sum())
    return int(float_err.sum()), int(fixed_err.sum()), undetected


def harq_batch(args):
    """Up to five transmissions with burst erasures, float and fixed point."""
    ebn0, frames, seed, fixed = args
    rng = np.random.default_rng(seed)
    payload = rng.integers(0, 2, size=(frames, fm.PAYLOAD_BITS), dtype=np.uint8)
    code = fm.encode(fm.frame_bits(payload))
    sigma = fm.noise_sigma(ebn0, fm.rate([0]))
    scale = header_scale(sigma)
    llr = np.zeros((frames, fm.NUM_POSITIONS))
    soft = np.zeros((frames, fm.NUM_POSITIONS), dtype=np.int8)
    float_done = np.zeros(frames, dtype=bool)
    fixed_done = np.zeros(frames, dtype=bool)
    wrong = 0
    mask = 0
    for k, order, received, gain, flags in fm.transmissions(rng, code, sigma):
        mask |= 1 << k
        llr[:, order] = fm.float_llr(received, gain, flags, sigma)
        pending = np.flatnonzero(~float_done)
        if len(pending):
            ok, _, bits = fm.list_decode(llr[pending])
            wrong += int((ok & (bits != payload[pending]).any(axis=1)).sum())
            float_done[pending[ok]] = True
        if fixed:
            combine_block(soft, order, scale_block(quantize(received), flags, scale))
            pending = np.flatnonzero(~fixed_done)
            if len(pending):
                ok, _, bits = decode_fixed(soft[pending], mask)
                wrong += int((ok & (bits != payload[pending]).any(axis=1)).sum())
                fixed_done[pending[ok]] = True
    return int(float_done.sum()), int(fixed_done.sum()), wrong


def batches(frames):
    sizes = [BATCH] * (frames // BATCH)
    if frames % BATCH:
        sizes.append(frames % BATCH)
    return sizes


def crossing(x, y, level, falling, frames):
    """Linear interpolation of log10(y) at `level`, or None when not bracketed.

    A point without a single frame in error counts as half a frame, to avoid
    taking the logarithm of zero.
    """
    ly = np.log10(np.maximum(np.asarray(y, dtype=float), 0.5 / frames))
    target = np.log10(level)
    for i in range(len(x) - 1):
        a, b = ly[i], ly[i + 1]
        if (falling and a >= target >= b and a != b) or (not falling and a <= target <= b and a != b):
            return x[i] + (target - a) * (x[i + 1] - x[i]) / (b - a)
    return None


def run(args):
    lines = []

    def say(text):
        print(text, flush=True)
        lines.append(text)

    seed_base = args.seed * 1_000_003
    say(f"frames per point: {args.frames}, seed {args.seed}")
    say(f"fixed point: 8-bit samples at {SAMPLE_GAIN} per unit amplitude, header scale min(255, round({SCALE_NUMERATOR} / sigma^2))")
    say("")
    say("AWGN, BPSK, no erasures: Eb/N0 in dB at 1% FER")
    say(f"{'rate':>6} {'float':>8} {'fixed':>8} {'gap':>7} {'limit':>6} {'result':>7}")
    summary = []
    with multiprocessing.Pool(args.jobs) as pool:
        for top in args.rates:
            grid = RATE_GRIDS[top][:: args.stride]
            float_fer, fixed_fer = [], []
            for point, ebn0 in enumerate(grid):
                jobs = [(top, ebn0, n, seed_base + 7919 * top + 104729 * point + b) for b, n in enumerate(batches(args.frames))]
                counts = np.array(pool.map(rate_batch, jobs)).sum(axis=0)
                float_fer.append(counts[0] / args.frames)
                fixed_fer.append(counts[1] / args.frames)
                if args.verbose:
                    print(f"  rate index {top} Eb/N0 {ebn0:.2f}: float {float_fer[-1]:.4f} fixed {fixed_fer[-1]:.4f} undetected {counts[2]}", flush=True)
                if max(float_fer[-1], fixed_fer[-1]) < FER_TARGET / 10:
                    break
            float_db = crossing(grid, float_fer, FER_TARGET, True, args.frames)
            fixed_db = crossing(grid, fixed_fer, FER_TARGET, True, args.frames)
            name = RATE_NAMES[top]
            if float_db is None or fixed_db is None:
                say(f"{name:>6} {'n/a':>8} {'n/a':>8} {'n/a':>7} {GAP_LIMIT_DB:6.2f} {'FAIL':>7}  (1% not bracketed)")
                summary.append(False)
                continue
            gap = fixed_db - float_db
            verdict = "pass" if gap <= GAP_LIMIT_DB else "FAIL"
            summary.append(verdict == "pass")
            say(f"{name:>6} {float_db:8.2f} {fixed_db:8.2f} {gap:7.2f} {GAP_LIMIT_DB:6.2f} {verdict:>7}")

        if args.harq:
            say("")
            say("HARQ, 10% of each transmission erased in bursts of 16, Eb/N0 at the rate of increment 0")
            grid = HARQ_GRID[:: args.stride]
            done = []
            for point, ebn0 in enumerate(grid):
                jobs = [(ebn0, n, seed_base + 15485863 + 104729 * point + b, False) for b, n in enumerate(batches(args.frames))]
                counts = np.array(pool.map(harq_batch, jobs)).sum(axis=0)
                done.append(counts[0] / args.frames)
                if args.verbose:
                    print(f"  HARQ Eb/N0 {ebn0:.2f}: float decoded {done[-1]:.4f}", flush=True)
                if done[-1] >= 0.999:
                    break
            missing = [1.0 - d for d in done]
            point99 = crossing(grid[: len(missing)], missing, 1.0 - DECODED_TARGET, True, args.frames)
            if point99 is None:
                say("floating-point 99% point not bracketed: FAIL")
                summary.append(False)
            else:
                required = point99 + FIXED_ALLOWANCE_DB
                jobs = [(required, n, seed_base + 32452843 + b, True) for b, n in enumerate(batches(args.frames))]
                counts = np.array(pool.map(harq_batch, jobs)).sum(axis=0)
                fraction_float = counts[0] / args.frames
                fraction_fixed = counts[1] / args.frames
                verdict = "pass" if fraction_fixed >= DECODED_TARGET and counts[2] == 0 else "FAIL"
                summary.append(verdict == "pass")
                say(f"floating-point 99% point {point99:.2f} dB, required Eb/N0 {required:.2f} dB (plus {FIXED_ALLOWANCE_DB} dB)")
                say(f"{'model':>8} {'decoded within 5':>18} {'target':>8} {'result':>7}")
                say(f"{'float':>8} {fraction_float:18.4f} {DECODED_TARGET:8.2f} {'':>7}")
                say(f"{'fixed':>8} {fraction_fixed:18.4f} {DECODED_TARGET:8.2f} {verdict:>7}")
                say(f"wrong payloads delivered: {counts[2]}")

    return lines, all(summary)


RATE_NAMES = {0: "4/5", 1: "2/3", 2: "1/2", 3: "2/5", 4: "1/3"}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--quick", action="store_true", help="a few hundred frames a point")
    parser.add_argument("--frames", type=int, default=None)
    parser.add_argument("--rates", type=int, nargs="*", default=list(range(5)))
    parser.add_argument("--no-harq", dest="harq", action="store_false")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--verbose", action="store_true")
    parser.add_argument("--out", type=Path, default=RESULTS_DIR, help="folder of results.txt")
    args = parser.parse_args()
    if args.frames is None:
        args.frames = 300 if args.quick else 10000
    args.stride = 2 if args.quick else 1

    start = time.time()
    decoder()
    lines, passed = run(args)
    lines.append("")
    lines.append(f"run time {time.time() - start:.0f} s, {'all targets met' if passed else 'targets missed'}")
    print(lines[-1])
    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / "results.txt").write_text("\n".join(lines) + "\n")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
