import heapq
import re
import sys
from pathlib import Path

import numpy as np
import pytest

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "scripts"))

import ber  # noqa: E402
import float_model as fm  # noqa: E402
from ref_decoder import ReferenceDecoder  # noqa: E402

CASES = ROOT / "dv" / "tests" / "cases"
GENERATORS = (0o133, 0o171, 0o165)
CRC_POLY = 0x864CFB


@pytest.fixture(scope="module")
def ref():
    return ReferenceDecoder()


def read_case(path):
    tokens = path.read_text().split()
    case = {}
    i = 0
    while i < len(tokens):
        key = tokens[i]
        if key in ("mask", "pass", "rank", "paths"):
            case[key] = int(tokens[i + 1])
            i += 2
        elif key in ("crc_ok", "div_step"):
            count = case["paths"]
            case[key] = [int(v) for v in tokens[i + 1 : i + 1 + count]]
            i += 1 + count
        elif key in ("payload", "sent"):
            case[key] = np.array([int(v, 16) for v in tokens[i + 1 : i + 33]], dtype=np.uint32)
            i += 33
        elif key == "llr":
            case[key] = np.array([int(v) for v in tokens[i + 1 : i + 1 + fm.NUM_POSITIONS]], dtype=np.int8)
            i += 1 + fm.NUM_POSITIONS
        else:
            raise ValueError(f"{path.name}: unknown key {key}")
    assert i == len(tokens)
    return case


# independent implementation of the decoder arithmetic


def tables():
    text = (ROOT / "rtl" / "pkg" / "enm_code_pkg.sv").read_text()
    body = re.search(r"PunctInc = \{([^}]*)\}", text).group(1)
    values = [int(v) for v in re.findall(r"3'd(\d)", body)]
    return np.array(values[::-1])


def crc_register(bits):
    reg = 0xFFFFFF
    for bit in bits:
        top = (reg >> 23) & 1
        reg = (reg << 1) & 0xFFFFFF
        if top ^ int(bit):
            reg ^= CRC_POLY
    return reg


def branch_bits():
    bits = np.zeros((64, 2, 3), dtype=np.int64)
    for n in range(64):
        for b in range(2):
            p = ((n << 1) & 63) | b
            taps = [n >> 5] + [(p >> (5 - i)) & 1 for i in range(6)]
            for j, g in enumerate(GENERATORS):
                bits[n, b, j] = sum(taps[i] for i in range(7) if (g >> (6 - i)) & 1) % 2
    return bits


def numpy_decode(llr, mask):
    punct = tables()
    inc = punct[np.arange(fm.NUM_POSITIONS) % 24]
    l = np.where((mask >> inc) & 1, llr.astype(np.int64), 0).reshape(fm.NUM_STEPS, 3)
    code = branch_bits()
    pred = np.array([[((n << 1) & 63) | b for b in range(2)] for n in range(64)])

    metric = np.full(64, 1024)
    metric[0] = 0
    decision = np.zeros((fm.NUM_STEPS, 64), dtype=np.int64)
    diff = np.zeros((fm.NUM_STEPS, 64), dtype=np.int64)
    for t in range(fm.NUM_STEPS):
        hard = (l[t] < 0).astype(np.int64)
        bm = ((code != hard) * np.abs(l[t])).sum(axis=2)
        m = (metric[pred] + bm) % 4096
        d = (m[:, 1] - m[:, 0]) % 4096
        d = np.where(d >= 2048, d - 4096, d)
        decision[t] = d < 0
        diff[t] = np.minimum(63, np.abs(d))
        metric = np.where(d < 0, m[:, 1], m[:, 0])

    # a path owns steps below `end` and takes the rest from its parent
    paths = []
    entries = []
    offered = 0
    verdicts = []
    div_steps = []

    def bit(k, s):
        while s >= paths[k]["end"]:
            k = paths[k]["parent"]
        return paths[k]["bits"][s]

    for k in range(4):
        if k == 0:
            step, state, base, parent, end = fm.NUM_STEPS - 1, 0, 0, None, fm.NUM_STEPS
            div_steps.append(-1)
        else:
            if not entries:
                break
            value, _, parent, t, n = entries.pop(0)
            survivor = ((n << 1) & 63) | decision[t, n]
            step, state, base, end = t - 1, survivor ^ 1, value, t
            div_steps.append(t)
        bits = {}
        for s in range(step, -1, -1):
            bits[s] = state >> 5
            if k < 3 and s >= 6:
                entries.append((base + diff[s, state], offered, k, s, state))
                offered += 1
                entries = sorted(entries, key=lambda e: (e[0], e[1]))[:3]
            state = ((state << 1) & 63) | decision[s, state]
        paths.append({"bits": bits, "end": end, "parent": parent})
        word_bits = [bit(k, s) for s in range(fm.INFO_BITS)]
        verdicts.append(crc_register(word_bits) == 0)
        if verdicts[-1]:
            words = np.zeros(32, dtype=np.uint32)
            for s in range(fm.PAYLOAD_BITS):
                words[s // 32] |= np.uint32(word_bits[s] << (s % 32))
            return {"pass": True, "rank": k + 1, "payload": words, "crc_ok": verdicts, "div_step": div_steps}
    return {"pass": False, "rank": 0, "payload": None, "crc_ok": verdicts, "div_step": div_steps}


def clean_llr(ref, payload, magnitude=20):
    code = ref.encode(ref.frame_bits(payload))
    return np.where(code == 1, -magnitude, magnitude).astype(np.int8)


def random_payload(rng):
    return rng.integers(0, 1 << 32, size=32, dtype=np.uint64).astype(np.uint32)


# code


def test_crc_appended_frame_passes(ref):
    rng = np.random.default_rng(1)
    u = ref.frame_bits(random_payload(rng))
    assert crc_register(u[: fm.INFO_BITS]) == 0
    assert ref.crc24(u[: fm.INFO_BITS]) == 0
    assert (u[fm.INFO_BITS :] == 0).all()


def test_all_zero_frame_fails_crc(ref):
    assert ref.crc24(np.zeros(fm.INFO_BITS, dtype=np.uint8)) != 0


def test_encoder_matches_generators(ref):
    rng = np.random.default_rng(2)
    u = ref.frame_bits(random_payload(rng))
    code = ref.encode(u)
    padded = [0] * 6 + list(u)
    for t in range(fm.NUM_STEPS):
        window = padded[t : t + 7][::-1]
        for j, g in enumerate(GENERATORS):
            expected = sum(window[i] for i in range(7) if (g >> (6 - i)) & 1) % 2
            assert code[3 * t + j] == expected


def test_increments_partition_mother_positions(ref):
    seen = np.zeros(fm.NUM_POSITIONS, dtype=np.int64)
    for k in range(5):
        positions = ref.inc_positions(k)
        assert (np.diff(positions) > 0).all()
        seen[positions] += 1
        index = [ref.ilv_index(k, i) for i in range(len(positions))]
        assert sorted(index) == list(range(len(positions)))
    assert (seen == 1).all()


def test_transmitted_increment_order(ref):
    rng = np.random.default_rng(3)
    payload = random_payload(rng)
    code = ref.encode(ref.frame_bits(payload))
    for k in range(5):
        positions = ref.inc_positions(k)
        bits = ref.tx_increment(payload, k)
        expected = [code[positions[ref.ilv_index(k, i)]] for i in range(len(positions))]
        assert list(bits) == expected


@pytest.mark.parametrize("scale", [0, 1, 64, 128, 200, 255])
def test_llr_scaling(ref, scale):
    for x in range(-128, 128):
        expected = min(31, (abs(x) * scale + 128) // 256)
        expected = -expected if x < 0 else expected
        assert ref.scale_llr(x, scale) == expected
    assert ber.scale_block(np.arange(-128, 128), np.zeros(256, dtype=bool), scale).tolist() == [
        ref.scale_llr(x, scale) for x in range(-128, 128)
    ]


def test_combining_saturates(ref):
    for a in range(-31, 32, 5):
        for b in range(-31, 32, 3):
            assert ref.combine_llr(a, b) == max(-31, min(31, a + b))


def test_float_model_matches_encoder(ref):
    rng = np.random.default_rng(4)
    bits = rng.integers(0, 2, size=(2, fm.PAYLOAD_BITS), dtype=np.uint8)
    code = fm.encode(fm.frame_bits(bits))
    words = fm.payload_words(bits)
    for f in range(2):
        for k in range(5):
            assert (ref.tx_increment(words[f], k) == code[f, fm.TX_ORDER[k]]).all()


# decoder


@pytest.mark.parametrize("mask", [1, 3, 7, 15, 31])
def test_clean_frame_decodes_at_rank_one(ref, mask):
    rng = np.random.default_rng(mask)
    payload = random_payload(rng)
    result = ref.decode(clean_llr(ref, payload), mask)
    assert result["pass"] and result["rank"] == 1
    assert np.array_equal(result["payload"], payload)


def test_all_zero_input_fails(ref):
    result = ref.decode(np.zeros(fm.NUM_POSITIONS, dtype=np.int8), 31)
    assert not result["pass"] and result["rank"] == 0
    assert result["paths"] == 4 and result["crc_ok"] == [False] * 4


def test_increments_not_received_are_ignored(ref):
    rng = np.random.default_rng(5)
    payload = random_payload(rng)
    llr = clean_llr(ref, payload)
    garbage = rng.integers(-31, 32, size=fm.NUM_POSITIONS).astype(np.int8)
    inc = np.array([ref.lib.enm_position_inc(p) for p in range(fm.NUM_POSITIONS)])
    mixed = np.where(inc == 0, llr, garbage).astype(np.int8)
    assert ref.decode(mixed, 1)["words"].tolist() == ref.decode(llr, 1)["words"].tolist()


@pytest.mark.parametrize("name", ["rank2", "rank3", "rank4", "fail"])
def test_saved_case(ref, name):
    case = read_case(CASES / f"decoder_{name}.txt")
    result = ref.decode(case["llr"], case["mask"])
    assert result["pass"] == bool(case["pass"])
    assert result["rank"] == case["rank"]
    assert result["paths"] == case["paths"]
    assert [int(v) for v in result["crc_ok"]] == case["crc_ok"]
    assert result["div_step"] == case["div_step"]
    if case["pass"]:
        assert np.array_equal(result["payload"], case["payload"])
        assert np.array_equal(result["payload"], case["sent"])
    else:
        assert result["paths"] == 4


@pytest.mark.parametrize("name", ["rank2", "rank3", "rank4", "fail"])
def test_saved_case_independent(name):
    case = read_case(CASES / f"decoder_{name}.txt")
    result = numpy_decode(case["llr"], case["mask"])
    assert result["pass"] == bool(case["pass"])
    assert result["rank"] == case["rank"]
    assert [int(v) for v in result["crc_ok"]] == case["crc_ok"]
    assert result["div_step"] == case["div_step"]
    if case["pass"]:
        assert np.array_equal(result["payload"], case["payload"])


@pytest.mark.parametrize("seed", range(6))
def test_noisy_frames_match_independent_decoder(ref, seed):
    rng = np.random.default_rng(100 + seed)
    mask = [1, 1, 3, 7, 15, 31][seed]
    payload = rng.integers(0, 2, size=(1, fm.PAYLOAD_BITS), dtype=np.uint8)
    code = fm.encode(fm.frame_bits(payload))
    increments = [k for k in range(5) if (mask >> k) & 1]
    sigma = fm.noise_sigma([3.5, 3.0, 2.5, 1.5, 1.0, 0.5][seed], fm.rate(increments))
    soft = np.zeros((1, fm.NUM_POSITIONS), dtype=np.int8)
    for k in increments:
        order = fm.TX_ORDER[k]
        received, _, erase = fm.channel(rng, code[:, order], sigma)
        ber.combine_block(soft, order, ber.scale_block(ber.quantize(received), erase, ber.header_scale(sigma)))
    expected = numpy_decode(soft[0], mask)
    result = ref.decode(soft[0], mask)
    assert result["pass"] == expected["pass"]
    assert result["rank"] == expected["rank"]
    assert [bool(v) for v in result["crc_ok"]] == expected["crc_ok"]
    assert result["div_step"] == expected["div_step"]


def test_float_decoder_agrees_on_saved_cases():
    for name in ("rank2", "rank3", "rank4"):
        case = read_case(CASES / f"decoder_{name}.txt")
        ok, rank, bits = fm.list_decode(case["llr"][None, :].astype(float))
        assert ok[0]
        assert np.array_equal(fm.payload_words(bits)[0], case["sent"])


# list decoding against an exhaustive k-best search on short terminated frames


def encode_short(u):
    padded = np.concatenate([np.zeros(6, dtype=np.int64), u])
    code = np.zeros((len(u), 3), dtype=np.int64)
    for t in range(len(u)):
        window = padded[t : t + 7][::-1]
        for j, g in enumerate(GENERATORS):
            code[t, j] = sum(window[i] for i in range(7) if (g >> (6 - i)) & 1) % 2
    return code.reshape(-1)


def path_metrics(llr, mask):
    """Metric of every terminated path, indexed by its free input bits."""
    steps = len(llr) // 3
    inc = tables()[np.arange(3 * steps) % 24]
    l = np.where((mask >> inc) & 1, llr.astype(np.int64), 0).reshape(steps, 3)
    free = steps - 6
    count = 1 << free
    padded = np.zeros((count, steps + 6), dtype=np.int64)
    padded[:, 6 : 6 + free] = (np.arange(count)[:, None] >> np.arange(free)) & 1
    metric = np.zeros(count, dtype=np.int64)
    for t in range(steps):
        window = padded[:, t : t + 7][:, ::-1]
        for j, g in enumerate(GENERATORS):
            taps = [i for i in range(7) if (g >> (6 - i)) & 1]
            bit = window[:, taps].sum(axis=1) % 2
            metric += (bit != int(l[t, j] < 0)) * abs(int(l[t, j]))
    return metric


def path_index(bits):
    free = len(bits) - 6
    assert not bits[free:].any(), "path does not end in state 0"
    return int((bits[:free].astype(np.int64) << np.arange(free)).sum())


def noisy_short_frame(rng, steps, amplitude, noise):
    u = np.zeros(steps, dtype=np.int64)
    u[: steps - 6] = rng.integers(0, 2, size=steps - 6)
    llr = (1 - 2 * encode_short(u)) * amplitude + rng.integers(-noise, noise + 1, size=3 * steps)
    return np.clip(llr, -31, 31).astype(np.int8)


def two_event_frame(rng, steps, lower, upper):
    """Strong frame with two weak single-input error events.

    The four best paths are the sent one, the upper event, the lower event and
    both events, and the last is taken from the path of the upper event at a
    node below the step where that path meets the best one again.
    """
    u = np.zeros(steps, dtype=np.int64)
    u[: steps - 6] = rng.integers(0, 2, size=steps - 6)
    magnitude = np.full(3 * steps, 20)
    for start, weak in ((upper, 1), (lower, 1)):
        impulse = np.zeros(steps, dtype=np.int64)
        impulse[start] = 1
        magnitude[encode_short(impulse) == 1] = weak
    impulse = np.zeros(steps, dtype=np.int64)
    impulse[lower] = 1
    magnitude[np.flatnonzero(encode_short(impulse))[0]] = 2
    return ((1 - 2 * encode_short(u)) * magnitude).astype(np.int8)


def short_frames():
    rng = np.random.default_rng(31)
    frames = []
    for steps, lower, upper in ((16, 0, 7), (18, 1, 8), (20, 2, 10), (22, 4, 12)):
        for _ in range(3):
            llr = two_event_frame(rng, steps, lower, upper)
            frames.append((f"two events in {steps} steps", llr, 31, path_metrics(llr, 31)))
    for i in range(240):
        steps = 12 + i % 9
        mask = [1, 3, 7, 15, 31][i % 5]
        amplitude, noise = [(2, 5), (1, 4), (3, 8)][i % 3]
        llr = noisy_short_frame(rng, steps, amplitude, noise)
        frames.append((f"noisy frame {i} of {steps} steps", llr, mask, path_metrics(llr, mask)))
    return frames


SHORT_FRAMES = short_frames()
LIST_DIFF_MAX = 63


def check_four_best(name, metric, paths, values):
    best = np.sort(metric)[: fm.LIST_SIZE]
    assert best[-1] - best[0] < LIST_DIFF_MAX, f"{name}: the four best exceed the difference limit"
    indices = [path_index(bits) for bits in paths]
    assert len(set(indices)) == len(indices), f"{name}: paths repeat"
    found = metric[indices]
    assert found.tolist() == best.tolist(), f"{name}: metrics {found.tolist()}, four best {best.tolist()}"
    assert [v - values[0] for v in values] == (found - found[0]).tolist(), f"{name}: values {values}"


def shared_nodes(div_step, div_state):
    nodes = list(zip(div_step[1:], div_state[1:]))
    return len(nodes) - len(set(nodes))


def test_fixed_point_list_is_the_four_best_paths(ref):
    for name, llr, mask, metric in SHORT_FRAMES:
        result = ref.list_paths(llr, mask)
        assert len(result["bits"]) == fm.LIST_SIZE, name
        check_four_best(name, metric, result["bits"], result["value"])
        if name.startswith("two events"):
            assert shared_nodes(result["div_step"], result["div_state"]) == 1, name


def test_floating_point_list_is_the_four_best_paths():
    for name, llr, mask, metric in SHORT_FRAMES:
        steps = len(llr) // 3
        inc = tables()[np.arange(3 * steps) % 24]
        received = np.where((mask >> inc) & 1, llr, 0).astype(float)
        paths, values, exists = fm.list_paths(received[None, :])
        assert exists[:, 0].all(), name
        check_four_best(name, metric, paths[:, 0], values[:, 0].tolist())


def test_full_frames_give_distinct_paths(ref):
    rng = np.random.default_rng(41)
    shared = 0
    for i in range(120):
        mask = [1, 3, 7][i % 3]
        increments = [k for k in range(5) if (mask >> k) & 1]
        payload = rng.integers(0, 2, size=(1, fm.PAYLOAD_BITS), dtype=np.uint8)
        code = fm.encode(fm.frame_bits(payload))
        sigma = fm.noise_sigma([3.25, 2.75, 2.0][i % 3], fm.rate(increments))
        soft = np.zeros((1, fm.NUM_POSITIONS), dtype=np.int8)
        for k in increments:
            order = fm.TX_ORDER[k]
            received, _, erase = fm.channel(rng, code[:, order], sigma)
            ber.combine_block(soft, order, ber.scale_block(ber.quantize(received), erase, ber.header_scale(sigma)))
        result = ref.list_paths(soft[0], mask)
        words = {bits.tobytes() for bits in result["bits"]}
        assert len(words) == len(result["bits"]) == fm.LIST_SIZE
        assert result["value"] == sorted(result["value"])
        shared += shared_nodes(result["div_step"], result["div_state"])
    assert shared > 0


# code properties, recomputed apart from the design script


def period_weights(kept):
    weight = np.zeros((8, 64, 2), dtype=np.int64)
    code = branch_bits()
    for t in range(8):
        for n in range(64):
            for b in range(2):
                p = ((n << 1) & 63) | b
                weight[t, p, n >> 5] = sum(code[n, b, j] for j in range(3) if kept[3 * t + j])
    return weight


def free_distance(kept):
    weight = period_weights(kept)
    best = None
    for phase in range(8):
        start = weight[phase, 0, 1]
        queue = [(start, (phase + 1) % 8, 32)]
        done = set()
        while queue:
            w, t, p = heapq.heappop(queue)
            if p == 0:
                best = w if best is None else min(best, w)
                break
            if (t, p) in done:
                continue
            done.add((t, p))
            for u in range(2):
                heapq.heappush(queue, (w + weight[t, p, u], (t + 1) % 8, (u << 5) | (p >> 1)))
    return best


def has_zero_weight_cycle(kept):
    weight = period_weights(kept)
    edges = {}
    for t in range(8):
        for p in range(64):
            edges[(t, p)] = [
                ((t + 1) % 8, (u << 5) | (p >> 1)) for u in range(2) if weight[t, p, u] == 0 and (p, u) != (0, 0)
            ]
    colour = {}

    def visit(node):
        colour[node] = 1
        for nxt in edges[node]:
            if colour.get(nxt) == 1 or (nxt not in colour and visit(nxt)):
                return True
        colour[node] = 2
        return False

    sys.setrecursionlimit(10000)
    return any(node not in colour and visit(node) for node in edges)


def test_cycle_check_finds_catastrophic_code():
    assert has_zero_weight_cycle([False] * 24)
    assert has_zero_weight_cycle([q % 3 == 0 and q < 12 for q in range(24)])


def test_cumulative_codes_match_table():
    punct = tables()
    text = (ROOT / "doc" / "code_tables.rst").read_text()
    section = text[text.index("Free distance and weight spectrum") :]
    rows = re.findall(r"\* - (\d+/\d+)\n\s+- [^\n]+\n\s+- (\d+)", section)
    assert [r[0] for r in rows] == ["4/5", "2/3", "1/2", "2/5", "1/3"]
    previous = 0
    for k, (_, listed) in enumerate(rows):
        kept = [int(punct[q]) <= k for q in range(24)]
        assert sum(kept) == [10, 12, 16, 20, 24][k]
        assert not has_zero_weight_cycle(kept)
        distance = free_distance(kept)
        assert distance == int(listed)
        assert distance >= previous
        previous = distance
