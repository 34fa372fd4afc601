#!/usr/bin/env python3
"""Floating-point NumPy model of the code, the channel and HARQ."""

import argparse
import re
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parent.parent
TABLES = ROOT / "dv" / "model" / "enm_code_tables.h"

PAYLOAD_BITS = 1024
CRC_BITS = 24
INFO_BITS = PAYLOAD_BITS + CRC_BITS
NUM_STEPS = INFO_BITS + 6
NUM_POSITIONS = 3 * NUM_STEPS
NUM_STATES = 64
NUM_INCS = 5
LIST_SIZE = 4
LIST_ENTRIES = LIST_SIZE - 1
FIRST_OFFERED_STEP = 6
GENERATORS = (0o133, 0o171, 0o165)
CRC_POLY = 0x864CFB
CRC_INIT = 0xFFFFFF
ERASED_FRACTION = 0.10
BURST_LENGTH = 16
FAR = 1.0e6


def read_tables(path=TABLES):
    text = path.read_text()
    tables = {}
    for name, body in re.findall(r"enm_code_(\w+)\[\d+\] = \{([^}]*)\}", text):
        tables[name] = [int(v) for v in body.split(",")]
    return tables


TABLE = read_tables()
PUNCT_INC = np.array(TABLE["punct_inc"])
POSITION_INC = PUNCT_INC[np.arange(NUM_POSITIONS) % 24]


def increment_order(inc):
    """Mother positions of increment `inc` in transmitted order."""
    positions = np.flatnonzero(POSITION_INC == inc)
    length = len(positions)
    assert length == TABLE["inc_len"][inc]
    index = (TABLE["ilv_start"][inc] + TABLE["ilv_step"][inc] * np.arange(length)) % length
    return positions[index]


TX_ORDER = [increment_order(k) for k in range(NUM_INCS)]


def rate(increments):
    return PAYLOAD_BITS / sum(len(TX_ORDER[k]) for k in increments)


# crc as an affine map over GF(2)


def _crc_step(reg, bit):
    feedback = ((reg >> 23) ^ bit) & 1
    reg = (reg << 1) & 0xFFFFFF
    return reg ^ CRC_POLY if feedback else reg


def _crc_columns(length):
    """Register after `length` zero bits, and the change made by each bit."""
    reg = CRC_INIT
    for _ in range(length):
        reg = _crc_step(reg, 0)
    columns = np.zeros((length, CRC_BITS), dtype=np.float32)
    effect = CRC_POLY
    for i in reversed(range(length)):
        columns[i] = [(effect >> (23 - b)) & 1 for b in range(CRC_BITS)]
        effect = _crc_step(effect, 0)
    offset = np.array([(reg >> (23 - b)) & 1 for b in range(CRC_BITS)], dtype=np.int64)
    return columns, offset


CRC_APPEND = _crc_columns(PAYLOAD_BITS)
CRC_CHECK = _crc_columns(INFO_BITS)


def crc_register(bits, table):
    columns, offset = table
    return (np.rint(bits.astype(np.float32) @ columns).astype(np.int64) + offset) % 2


def crc_pass(bits):
    return ~crc_register(bits[:, :INFO_BITS], CRC_CHECK).any(axis=1)


# transmit side


def frame_bits(payload_bits):
    frames = payload_bits.shape[0]
    u = np.zeros((frames, NUM_STEPS), dtype=np.uint8)
    u[:, :PAYLOAD_BITS] = payload_bits
    u[:, PAYLOAD_BITS:INFO_BITS] = crc_register(payload_bits, CRC_APPEND)
    return u


def encode(u):
    frames = u.shape[0]
    padded = np.concatenate([np.zeros((frames, 6), dtype=np.uint8), u], axis=1)
    code = np.zeros((frames, NUM_STEPS, 3), dtype=np.uint8)
    for j, g in enumerate(GENERATORS):
        for delay in range(7):
            if (g >> (6 - delay)) & 1:
                code[:, :, j] ^= padded[:, 6 - delay : 6 - delay + NUM_STEPS]
    return code.reshape(frames, NUM_POSITIONS)


def payload_words(payload_bits):
    weights = (1 << np.arange(32, dtype=np.uint64)).astype(np.uint64)
    bits = payload_bits.reshape(-1, 32, 32).astype(np.uint64)
    return (bits * weights).sum(axis=2).astype(np.uint32)


# channel


def noise_sigma(ebn0_db, code_rate):
    return np.sqrt(1.0 / (2.0 * code_rate * 10.0 ** (ebn0_db / 10.0)))


def burst_erasures(rng, frames, length, fraction=ERASED_FRACTION, burst=BURST_LENGTH):
    """Erasure flags for bursts covering `fraction` of each transmission."""
    erased = int(round(fraction * length))
    flags = np.zeros((frames, length), dtype=bool)
    if erased == 0:
        return flags
    bursts = -(-erased // burst)
    sizes = np.full(bursts, burst)
    sizes[-1] = erased - burst * (bursts - 1)
    free = length - erased
    for f in range(frames):
        cuts = np.sort(rng.integers(0, free + 1, size=bursts))
        start = cuts + np.concatenate([[0], np.cumsum(sizes)[:-1]])
        for s, n in zip(start, sizes):
            flags[f, s : s + n] = True
    return flags


def channel(rng, bits, sigma, erase=None, fade=False):
    """BPSK over AWGN. Returns received samples, gains and erasure flags."""
    frames, length = bits.shape
    gain = np.ones((frames, 1))
    if fade:
        gain = np.sqrt(rng.exponential(1.0, size=(frames, 1)))
    received = gain * (1.0 - 2.0 * bits) + sigma * rng.standard_normal((frames, length))
    if erase is None:
        erase = np.zeros((frames, length), dtype=bool)
    return received, gain, erase


def float_llr(received, gain, erase, sigma):
    llr = 2.0 * gain * received / sigma**2
    return np.where(erase, 0.0, llr)


# list viterbi decoder

_PRED = np.array([[((n << 1) & 63) | b for b in range(2)] for n in range(NUM_STATES)])


def _codeword(n, p):
    word = 0
    for j, g in enumerate(GENERATORS):
        reg = ((n >> 5) << 6) | p
        word |= (bin(reg & g).count("1") & 1) << j
    return word


_CODEWORD = np.array([[_codeword(n, _PRED[n, b]) for b in range(2)] for n in range(NUM_STATES)])
_CODEWORD_BITS = np.array([[(w >> j) & 1 for j in range(3)] for w in range(8)], dtype=float)


def forward(llr):
    """Decisions and metric differences, indexed by step, frame and state."""
    frames = llr.shape[0]
    steps = llr.shape[1] // 3
    metric = np.full((frames, NUM_STATES), FAR, dtype=np.float32)
    metric[:, 0] = 0.0
    decision = np.zeros((steps, frames, NUM_STATES), dtype=np.uint8)
    diff = np.zeros((steps, frames, NUM_STATES), dtype=np.float32)
    llr = llr.reshape(frames, steps, 3).transpose(1, 0, 2).astype(np.float32)
    positive = np.maximum(llr, 0.0)
    negative = np.maximum(-llr, 0.0)
    words = _CODEWORD_BITS.astype(np.float32)
    cost = positive @ words.T + negative @ (1 - words).T
    branch0 = cost[:, :, _CODEWORD[:, 0]]
    branch1 = cost[:, :, _CODEWORD[:, 1]]
    for t in range(steps):
        m0 = metric[:, _PRED[:, 0]] + branch0[t]
        m1 = metric[:, _PRED[:, 1]] + branch1[t]
        d = m1 < m0
        metric = np.where(d, m1, m0)
        decision[t] = d
        diff[t] = np.abs(m1 - m0)
    return decision, diff


def _trace(decision, start_step, start_state, bits):
    """Traces every frame from (start_step, start_state) to step 0 into bits."""
    steps, frames = decision.shape[:2]
    rows = np.arange(frames)
    state = np.zeros(frames, dtype=np.int64)
    states = np.zeros((steps, frames), dtype=np.int64)
    for t in range(steps - 1, -1, -1):
        state = np.where(start_step == t, start_state, state)
        states[t] = state
        state = ((state << 1) & 63) | decision[t, rows, state]
    own = np.arange(steps)[None, :] <= start_step[:, None]
    bits[own] = (states.T >> 5)[own]
    return states.T


def list_paths(llr):
    """The four paths of the serial list Viterbi rule, in the order taken.

    Returns the path bits (path, frame, step), the cumulative value of each
    path and whether the path exists. A later path also offers the nodes below
    the step where it meets its parent's route, because taking one of them
    keeps its own competitor branches above and gives a different path.
    """
    frames = llr.shape[0]
    steps = llr.shape[1] // 3
    rows = np.arange(frames)
    decision, diff = forward(llr)
    step_index = np.arange(steps)

    list_value = np.full((frames, LIST_ENTRIES), np.inf)
    list_step = np.zeros((frames, LIST_ENTRIES), dtype=np.int64)
    list_state = np.zeros((frames, LIST_ENTRIES), dtype=np.int64)
    list_path = np.zeros((frames, LIST_ENTRIES), dtype=np.int64)

    paths = np.zeros((LIST_SIZE, frames, steps), dtype=np.uint8)
    values = np.zeros((LIST_SIZE, frames))
    exists = np.zeros((LIST_SIZE, frames), dtype=bool)

    for k in range(LIST_SIZE):
        if k == 0:
            start_step = np.full(frames, steps - 1)
            start_state = np.zeros(frames, dtype=np.int64)
            base = np.zeros(frames)
            valid = np.ones(frames, dtype=bool)
        else:
            valid = np.isfinite(list_value[:, 0])
            step = list_step[:, 0]
            state = list_state[:, 0]
            base = list_value[:, 0]
            paths[k] = paths[list_path[:, 0], rows]
            survivor = ((state << 1) & 63) | decision[step, rows, state]
            start_step = np.where(valid, step - 1, -1)
            start_state = survivor ^ 1
            list_value = np.concatenate([list_value[:, 1:], np.full((frames, 1), np.inf)], axis=1)
            list_step = np.concatenate([list_step[:, 1:], np.zeros((frames, 1), dtype=np.int64)], axis=1)
            list_state = np.concatenate([list_state[:, 1:], np.zeros((frames, 1), dtype=np.int64)], axis=1)
            list_path = np.concatenate([list_path[:, 1:], np.zeros((frames, 1), dtype=np.int64)], axis=1)

        states = _trace(decision, start_step, start_state, paths[k])
        values[k] = base
        exists[k] = valid

        if k < LIST_SIZE - 1:
            # offers in descending step order after the entries already held
            offered = (step_index[None, :] >= FIRST_OFFERED_STEP) & (step_index[None, :] <= start_step[:, None])
            value = base[:, None] + diff[step_index[None, :], rows[:, None], states]
            value = np.where(offered, value, np.inf)[:, ::-1]
            all_value = np.concatenate([list_value, value], axis=1)
            all_step = np.concatenate([list_step, np.broadcast_to(step_index[::-1], (frames, steps))], axis=1)
            all_state = np.concatenate([list_state, states[:, ::-1]], axis=1)
            all_path = np.concatenate([list_path, np.full((frames, steps), k)], axis=1)
            order = np.argsort(all_value, axis=1, kind="stable")[:, :LIST_ENTRIES]
            list_value = np.take_along_axis(all_value, order, axis=1)
            list_step = np.take_along_axis(all_step, order, axis=1)
            list_state = np.take_along_axis(all_state, order, axis=1)
            list_path = np.take_along_axis(all_path, order, axis=1)

    return paths, values, exists


def list_decode(llr):
    """CRC-aided serial list Viterbi with L = 4 in floating point."""
    frames = llr.shape[0]
    rows = np.arange(frames)
    paths, _, exists = list_paths(llr)
    passed = np.stack([exists[k] & crc_pass(paths[k]) for k in range(LIST_SIZE)])
    any_pass = passed.any(axis=0)
    rank = np.where(any_pass, passed.argmax(axis=0) + 1, 0)
    chosen = paths[np.maximum(rank - 1, 0), rows]
    return any_pass, rank, chosen[:, :PAYLOAD_BITS]


# harq


def transmissions(rng, code, sigma, erase=True, fade=False):
    """The five increments in order, each with its own bursts and fade."""
    for inc in range(NUM_INCS):
        order = TX_ORDER[inc]
        flags = burst_erasures(rng, code.shape[0], len(order)) if erase else None
        received, gain, flags = channel(rng, code[:, order], sigma, flags, fade)
        yield inc, order, received, gain, flags


def harq_float(rng, payload_bits, ebn0_db, erase=True, fade=False):
    """Transmissions in increment order until the CRC passes.

    Returns the number of transmissions each frame needed (0 when all five
    failed) and the payloads delivered.
    """
    frames = payload_bits.shape[0]
    code = encode(frame_bits(payload_bits))
    sigma = noise_sigma(ebn0_db, rate([0]))
    soft = np.zeros((frames, NUM_POSITIONS))
    used = np.zeros(frames, dtype=np.int64)
    delivered = np.zeros_like(payload_bits)
    for inc, order, received, gain, flags in transmissions(rng, code, sigma, erase, fade):
        soft[:, order] = float_llr(received, gain, flags, sigma)
        pending = np.flatnonzero(used == 0)
        if len(pending) == 0:
            break
        ok, _, bits = list_decode(soft[pending])
        used[pending[ok]] = inc + 1
        delivered[pending[ok]] = bits[ok]
    return used, delivered


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--frames", type=int, default=200)
    parser.add_argument("--ebn0", type=float, default=3.0)
    parser.add_argument("--incs", type=int, default=1, help="cumulative increments received")
    parser.add_argument("--harq", action="store_true", help="up to five transmissions with burst erasures")
    parser.add_argument("--fade", action="store_true", help="Rayleigh fade per transmission")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    payload = rng.integers(0, 2, size=(args.frames, PAYLOAD_BITS), dtype=np.uint8)
    if args.harq:
        used, delivered = harq_float(rng, payload, args.ebn0, fade=args.fade)
        wrong = ((used > 0) & (delivered != payload).any(axis=1)).sum()
        counts = np.bincount(used, minlength=NUM_INCS + 1)
        print(f"Eb/N0 {args.ebn0} dB at rate 4/5: transmissions needed {counts[1:]}, failed {counts[0]}, wrong {wrong}")
        return

    code = encode(frame_bits(payload))
    sigma = noise_sigma(args.ebn0, rate(range(args.incs)))
    llr = np.zeros((args.frames, NUM_POSITIONS))
    for k in range(args.incs):
        order = TX_ORDER[k]
        received, gain, flags = channel(rng, code[:, order], sigma, fade=args.fade)
        llr[:, order] = float_llr(received, gain, flags, sigma)
    ok, rank, bits = list_decode(llr)
    errors = (~ok | (bits != payload).any(axis=1)).sum()
    print(f"rate {rate(range(args.incs)):.3f} Eb/N0 {args.ebn0} dB: FER {errors / args.frames:.4f}, ranks {np.bincount(rank, minlength=5)}")


if __name__ == "__main__":
    main()
