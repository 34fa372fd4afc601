#!/usr/bin/env python3
"""Save noisy frames that the reference decoder passes at ranks 2 to 4 or fails."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import ber  # noqa: E402
import float_model as fm  # noqa: E402
from ref_decoder import ReferenceDecoder  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
CASES = ROOT / "dv" / "tests" / "cases"
LLRS_PER_LINE = 31
WORDS_PER_LINE = 8


def noisy_frame(rng, ebn0, mask):
    payload = rng.integers(0, 2, size=(1, fm.PAYLOAD_BITS), dtype=np.uint8)
    code = fm.encode(fm.frame_bits(payload))
    increments = [k for k in range(fm.NUM_INCS) if (mask >> k) & 1]
    sigma = fm.noise_sigma(ebn0, fm.rate(increments))
    scale = ber.header_scale(sigma)
    soft = np.zeros((1, fm.NUM_POSITIONS), dtype=np.int8)
    for k in increments:
        order = fm.TX_ORDER[k]
        received, _, erase = fm.channel(rng, code[:, order], sigma)
        ber.combine_block(soft, order, ber.scale_block(ber.quantize(received), erase, scale))
    return fm.payload_words(payload)[0], soft[0]


def render(name, mask, sent, soft, result):
    lines = [f"mask {mask}", f"pass {int(result['pass'])}", f"rank {result['rank']}"]
    lines.append(f"paths {result['paths']}")
    lines.append("crc_ok " + " ".join(str(int(v)) for v in result["crc_ok"]))
    lines.append("div_step " + " ".join(str(v) for v in result["div_step"]))
    payload = result["payload"] if result["pass"] else np.zeros(fm.PAYLOAD_BITS // 32, dtype=np.uint32)
    for label, words in (("payload", payload), ("sent", sent)):
        lines.append(label)
        for i in range(0, len(words), WORDS_PER_LINE):
            lines.append(" ".join(f"{int(w):08x}" for w in words[i : i + WORDS_PER_LINE]))
    lines.append("llr")
    for i in range(0, fm.NUM_POSITIONS, LLRS_PER_LINE):
        lines.append(" ".join(str(int(v)) for v in soft[i : i + LLRS_PER_LINE]))
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=2024)
    parser.add_argument("--limit", type=int, default=200000)
    args = parser.parse_args()

    decoder = ReferenceDecoder()
    rng = np.random.default_rng(args.seed)
    wanted = {"rank2": (1, 3.5), "rank3": (1, 3.5), "rank4": (1, 3.5), "fail": (3, 1.5)}
    found = {}
    for name, (mask, ebn0) in wanted.items():
        for trial in range(args.limit):
            sent, soft = noisy_frame(rng, ebn0, mask)
            result = decoder.decode(soft, mask)
            if result["pass"] and not np.array_equal(result["payload"], sent):
                continue
            if (name == "fail" and not result["pass"]) or name == f"rank{result['rank']}":
                found[name] = render(name, mask, sent, soft, result)
                print(f"{name} after {trial + 1} frames")
                break

    for name in wanted:
        if name not in found:
            print(f"error: no frame found for {name}", file=sys.stderr)
            return 1
        (CASES / f"decoder_{name}.txt").write_text(found[name])
    return 0


if __name__ == "__main__":
    sys.exit(main())
