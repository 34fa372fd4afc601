#!/usr/bin/env python3
"""Search the puncturing table and interleaver constants of the code."""

import argparse
import ctypes
import math
import multiprocessing
import os
import subprocess
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parent.parent
SOURCE = ROOT / "scripts" / "code_search.c"

PERIOD_STEPS = 8
PERIOD_POSITIONS = 24
FULL_PERIODS = 131
LAST_POSITIONS = 18
INCREMENT_SIZES = (10, 2, 4, 4, 4)
SPECTRUM_TERMS = 3
SPREAD_WINDOW = 16
SPREAD_TIEBREAK_WINDOW = 32
COLLISION_STEPS = 6
DFREE_CAP = 40
KEPT_CAPACITY = 1 << 20

PKG_PATH = ROOT / "rtl" / "pkg" / "enm_code_pkg.sv"
HEADER_PATH = ROOT / "dv" / "model" / "enm_code_tables.h"
TABLES_PATH = ROOT / "doc" / "code_tables.rst"
DESIGN_PATH = ROOT / "doc" / "code_design.rst"
DESIGN_BEGIN = ".. begin distance table (written by scripts/code_design.py)"
DESIGN_END = ".. end distance table"

_library = None
_build_dir = None


def build_library(build_dir):
    build_dir.mkdir(parents=True, exist_ok=True)
    target = build_dir / "code_search.so"
    if not target.exists() or target.stat().st_mtime < SOURCE.stat().st_mtime:
        subprocess.run(
            ["gcc", "-O2", "-shared", "-fPIC", "-o", str(target), str(SOURCE)],
            check=True,
        )
    return target


def library():
    global _library
    if _library is None:
        lib = ctypes.CDLL(str(_build_dir / "code_search.so"))
        lib.enm_catastrophic.argtypes = [ctypes.c_uint32]
        lib.enm_dfree.argtypes = [ctypes.c_uint32, ctypes.c_int]
        lib.enm_spectrum.argtypes = [
            ctypes.c_uint32,
            ctypes.c_int,
            ctypes.POINTER(ctypes.c_double),
            ctypes.POINTER(ctypes.c_double),
        ]
        lib.enm_search.argtypes = [
            ctypes.c_uint32,
            ctypes.c_uint32,
            ctypes.c_int,
            ctypes.c_int,
            ctypes.c_int,
            ctypes.c_int,
            ctypes.c_int,
            ctypes.POINTER(ctypes.c_uint32),
            ctypes.c_int,
            ctypes.POINTER(ctypes.c_int),
        ]
        _library = lib
    return _library


def init_worker(build_dir):
    global _build_dir
    _build_dir = build_dir


def search_part(args):
    base, free, size, canonical, part, parts = args
    kept = (ctypes.c_uint32 * KEPT_CAPACITY)()
    dfree = ctypes.c_int(0)
    count = library().enm_search(
        base, free, size, canonical, part, parts, DFREE_CAP, kept, KEPT_CAPACITY, ctypes.byref(dfree)
    )
    if count < 0:
        raise RuntimeError("search capacity exceeded")
    return dfree.value, [kept[i] for i in range(count)]


def spectrum(args):
    mask, wmax = args
    count = (ctypes.c_double * 32)()
    info = (ctypes.c_double * 32)()
    if library().enm_spectrum(mask, wmax, count, info) != 0:
        raise RuntimeError(f"catastrophic mask {mask:06x} in spectrum")
    return [int(count[w]) for w in range(wmax + 1)], [int(info[w]) for w in range(wmax + 1)]


def best_choice(pool, parts, base, size, canonical):
    free = ((1 << PERIOD_POSITIONS) - 1) & ~base
    jobs = [(base, free, size, canonical, part, parts) for part in range(parts)]
    results = pool.map(search_part, jobs)
    dfree = max(r[0] for r in results)
    masks = sorted(m for r in results if r[0] == dfree for m in r[1])
    if not masks:
        raise RuntimeError("no non-catastrophic choice")

    # rank by the spectrum, one further weight at a time
    ranked = [(tuple(), tuple(), m) for m in masks]
    for extra in range(SPECTRUM_TERMS):
        wmax = dfree + extra
        spectra = pool.map(spectrum, [(m, wmax) for _, _, m in ranked])
        ranked = [
            (tuple(c[dfree:]), tuple(i[dfree:]), m) for (c, i), (_, _, m) in zip(spectra, ranked)
        ]
        best = min(r[0] for r in ranked)
        ranked = [r for r in ranked if r[0] == best]
    ranked.sort(key=lambda r: (r[1], r[2]))
    return dfree, ranked[0][2], len(masks)


def search_table(parts):
    with multiprocessing.Pool(parts, initializer=init_worker, initargs=(_build_dir,)) as pool:
        increments = []
        candidates = []
        cumulative = 0
        for k, size in enumerate(INCREMENT_SIZES):
            _, mask, tried = best_choice(pool, parts, cumulative, size, 1 if k == 0 else 0)
            increments.append(mask & ~cumulative)
            candidates.append(tried)
            cumulative = mask
    return increments, candidates


def rate_properties(increments):
    rows = []
    cumulative = 0
    for k, mask in enumerate(increments):
        cumulative |= mask
        kept = bin(cumulative).count("1")
        catastrophic = bool(library().enm_catastrophic(cumulative))
        dfree = library().enm_dfree(cumulative, DFREE_CAP)
        count, info = spectrum((cumulative, dfree + SPECTRUM_TERMS - 1))
        rows.append(
            {
                "inc": k,
                "rate": Fraction(PERIOD_STEPS, kept),
                "catastrophic": catastrophic,
                "dfree": dfree,
                "count": count[dfree:],
                "info": info[dfree:],
            }
        )
    return rows


def pattern_increment(increments):
    table = []
    for q in range(PERIOD_POSITIONS):
        owners = [k for k, m in enumerate(increments) if (m >> q) & 1]
        assert len(owners) == 1
        table.append(owners[0])
    return table


def mother_positions(pattern, k):
    positions = []
    for period in range(FULL_PERIODS + 1):
        for q in range(PERIOD_POSITIONS):
            if period == FULL_PERIODS and q >= LAST_POSITIONS:
                break
            if pattern[q] == k:
                positions.append(period * PERIOD_POSITIONS + q)
    return np.array(positions)


def spread(length, step, window):
    index = np.arange(length)
    image = (step * index) % length
    worst = length
    for d in range(1, window + 1):
        gap = np.abs(image[d:] - image[:-d])
        worst = min(worst, int(gap.min()))
    return worst


def choose_step(length):
    best = None
    for step in range(1, length):
        if math.gcd(step, length) != 1:
            continue
        inverse = pow(step, -1, length)
        key = (
            spread(length, step, SPREAD_WINDOW),
            spread(length, inverse, SPREAD_WINDOW),
            spread(length, step, SPREAD_TIEBREAK_WINDOW),
            -step,
        )
        if best is None or key > best[0]:
            best = (key, step)
    return best[1], best[0][0]


def choose_start(length, step, steps_of_mother, earlier):
    """Offset with the fewest trellis-step collisions with earlier increments."""
    if not earlier:
        return 0, 0
    offsets = np.arange(length)[:, None]
    best = None
    for other_length, other_image in earlier:
        common = min(length, other_length)
        image = (offsets + step * np.arange(common)[None, :]) % length
        steps = steps_of_mother[image]
        hits = (np.abs(steps - other_image[None, :common]) <= COLLISION_STEPS).sum(axis=1)
        best = hits if best is None else best + hits
    start = int(np.argmin(best))
    return start, int(best[start])


def design_interleavers(pattern):
    rows = []
    earlier = []
    for k in range(len(INCREMENT_SIZES)):
        positions = mother_positions(pattern, k)
        length = len(positions)
        per_period = pattern.count(k)
        assert length == FULL_PERIODS * per_period + pattern[:LAST_POSITIONS].count(k)
        step, worst = choose_step(length)
        steps_of_mother = positions // 3
        start, collisions = choose_start(length, step, steps_of_mother, earlier)
        image = steps_of_mother[(start + step * np.arange(length)) % length]
        earlier.append((length, image))
        rows.append(
            {
                "inc": k,
                "per_period": per_period,
                "length": length,
                "step": step,
                "start": start,
                "spread": worst,
                "collisions": collisions,
            }
        )
    assert sum(r["length"] for r in rows) == 3162
    return rows


def sv_array(values, width):
    return "{" + ", ".join(f"{width}'d{v}" for v in reversed(values)) + "}"


def render_package(pattern, interleavers):
    lines = [
        "// generated by scripts/code_design.py, do not edit by hand",
        "package enm_code_pkg;",
        "",
        "  // increment of each pattern position q = 3 * (step mod 8) + output",
        "  localparam logic [23:0][2:0] PunctInc = {",
    ]
    lines.append(",\n".join(f"    3'd{pattern[q]}" for q in reversed(range(PERIOD_POSITIONS))))
    lines.append("  };")
    lines.append("")
    per_period = [r["per_period"] for r in interleavers]
    lengths = [r["length"] for r in interleavers]
    steps = [r["step"] for r in interleavers]
    starts = [r["start"] for r in interleavers]
    lines.append(f"  localparam logic [4:0][4:0] IncPerPeriod = {sv_array(per_period, 5)};")
    lines.append(f"  localparam logic [4:0][11:0] IncLen = {sv_array(lengths, 12)};")
    lines.append(f"  localparam logic [4:0][11:0] IlvStep = {sv_array(steps, 12)};")
    lines.append(f"  localparam logic [4:0][11:0] IlvStart = {sv_array(starts, 12)};")
    lines.append("")
    lines.append("endpackage")
    return "\n".join(lines) + "\n"


def c_array(name, ctype, values):
    return f"static const {ctype} {name}[{len(values)}] = {{{', '.join(str(v) for v in values)}}};"


def render_header(pattern, interleavers):
    lines = [
        "/* generated by scripts/code_design.py, do not edit by hand */",
        "#ifndef ENM_CODE_TABLES_H",
        "#define ENM_CODE_TABLES_H",
        "",
        "#include <stdint.h>",
        "",
        f"#define ENM_PERIOD_POSITIONS {PERIOD_POSITIONS}",
        f"#define ENM_NUM_INCS {len(INCREMENT_SIZES)}",
        "",
        "/* increment of each pattern position q = 3 * (step mod 8) + output */",
        c_array("enm_code_punct_inc", "uint8_t", pattern),
        "",
        c_array("enm_code_inc_per_period", "uint16_t", [r["per_period"] for r in interleavers]),
        c_array("enm_code_inc_len", "uint16_t", [r["length"] for r in interleavers]),
        c_array("enm_code_ilv_step", "uint16_t", [r["step"] for r in interleavers]),
        c_array("enm_code_ilv_start", "uint16_t", [r["start"] for r in interleavers]),
        "",
        "#endif",
    ]
    return "\n".join(lines) + "\n"


def list_table(title, header, rows, widths=None):
    lines = [f".. list-table:: {title}", "   :header-rows: 1"]
    if widths:
        lines.append(f"   :widths: {' '.join(str(w) for w in widths)}")
    lines.append("")
    for row in [header] + rows:
        for i, cell in enumerate(row):
            lead = "   * - " if i == 0 else "     - "
            lines.append((lead + str(cell)).rstrip())
    return lines


def rate_text(rate):
    return f"{rate.numerator}/{rate.denominator}"


def render_tables(pattern, interleavers, rates):
    lines = [".. generated by scripts/code_design.py, do not edit by hand", ""]

    header = ["Output"] + [str(t) for t in range(PERIOD_STEPS)]
    rows = [[str(j)] + [str(pattern[3 * t + j]) for t in range(PERIOD_STEPS)] for j in range(3)]
    lines += list_table("Increment of each pattern position, by step t mod 8", header, rows)
    lines.append("")

    header = ["Increment", "Positions per period", "Cumulative rate", "N", "a", "b"]
    rows = []
    for r, rate in zip(interleavers, rates):
        rows.append(
            [r["inc"], r["per_period"], rate_text(rate["rate"]), f"{r['length']:,}", r["step"], r["start"]]
        )
    lines += list_table("Increments and interleavers", header, rows)
    lines.append("")

    lines += list_table(*distance_rows(rates, with_info=False))
    return "\n".join(lines) + "\n"


def distance_rows(rates, with_info):
    header = ["Rate", "Increments", "Free distance"]
    header += [f"A(d + {i})" if i else "A(d)" for i in range(SPECTRUM_TERMS)]
    if with_info:
        header += [f"B(d + {i})" if i else "B(d)" for i in range(SPECTRUM_TERMS)]
    rows = []
    for rate in rates:
        row = [rate_text(rate["rate"]), f"0 to {rate['inc']}" if rate["inc"] else "0", rate["dfree"]]
        row += rate["count"]
        if with_info:
            row += rate["info"]
        rows.append(row)
    return "Free distance and weight spectrum per cumulative rate", header, rows


def render_design_table(rates, interleavers):
    lines = [DESIGN_BEGIN, ""]
    lines += list_table(*distance_rows(rates, with_info=True))
    lines.append("")
    header = ["Increment", f"Spread over {SPREAD_WINDOW}", "Collisions"]
    rows = [[r["inc"], r["spread"], r["collisions"]] for r in interleavers]
    lines += list_table("Interleaver spread and collisions", header, rows)
    lines += ["", DESIGN_END]
    return "\n".join(lines)


def splice_design(text, table):
    begin = text.find(DESIGN_BEGIN)
    end = text.find(DESIGN_END)
    if begin < 0 or end < begin:
        return None
    return text[:begin] + table + text[end + len(DESIGN_END) :]


def report(pattern, increments, candidates, rates, interleavers):
    for k, (mask, tried) in enumerate(zip(increments, candidates)):
        positions = [q for q in range(PERIOD_POSITIONS) if (mask >> q) & 1]
        print(f"increment {k}: positions {positions} ({tried} choices at the best free distance)")
    previous = 0
    for rate in rates:
        verdict = "catastrophic" if rate["catastrophic"] else "non-catastrophic"
        trend = "ok" if rate["dfree"] >= previous else "FALLS"
        previous = rate["dfree"]
        print(
            f"rate {rate_text(rate['rate'])}: dfree {rate['dfree']} ({trend}), {verdict}, "
            f"A {rate['count']}, B {rate['info']}"
        )
    for r in interleavers:
        print(
            f"interleaver {r['inc']}: N {r['length']} a {r['step']} b {r['start']} "
            f"spread {r['spread']} collisions {r['collisions']}"
        )


def main():
    global _build_dir
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true", help="exit 1 unless the written files match the search")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "codes")
    parser.add_argument("--jobs", type=int, default=min(8, os.cpu_count() or 1))
    args = parser.parse_args()

    build_library(args.build.resolve())
    _build_dir = args.build.resolve()
    increments, candidates = search_table(args.jobs)
    pattern = pattern_increment(increments)
    rates = rate_properties(increments)
    interleavers = design_interleavers(pattern)
    report(pattern, increments, candidates, rates, interleavers)

    failures = []
    previous = 0
    for rate in rates:
        if rate["catastrophic"]:
            failures.append(f"rate {rate_text(rate['rate'])} is catastrophic")
        if rate["dfree"] < previous:
            failures.append(f"free distance falls at rate {rate_text(rate['rate'])}")
        previous = rate["dfree"]
    if sorted(pattern) != sorted(k for k, n in enumerate(INCREMENT_SIZES) for _ in range(n)):
        failures.append("increments do not cover the period")

    outputs = {
        PKG_PATH: render_package(pattern, interleavers),
        HEADER_PATH: render_header(pattern, interleavers),
        TABLES_PATH: render_tables(pattern, interleavers, rates),
    }
    design_text = DESIGN_PATH.read_text() if DESIGN_PATH.exists() else ""
    design_new = splice_design(design_text, render_design_table(rates, interleavers))
    if design_new is None:
        failures.append(f"{DESIGN_PATH.relative_to(ROOT)} has no distance table markers")
    else:
        outputs[DESIGN_PATH] = design_new

    for path, text in outputs.items():
        if args.check:
            if not path.exists() or path.read_text() != text:
                failures.append(f"{path.relative_to(ROOT)} differs from the generated text")
        elif not failures:
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text(text)

    for failure in failures:
        print(f"error: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
