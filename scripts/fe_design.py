#!/usr/bin/env python3
"""Design the constant tables of the Doppler front end and write enm_fe_tables_pkg.sv."""

import argparse
import os
import sys
from pathlib import Path

# one thread, because the least-squares problems are small
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
PKG_PATH = ROOT / "rtl" / "fe" / "pkg" / "enm_fe_tables_pkg.sv"

CORDIC_ITERS = 16
CORDIC_GAIN = float(np.prod([np.sqrt(1.0 + 2.0 ** (-2 * i)) for i in range(CORDIC_ITERS)]))

# decimating low-pass at the input rate, frequencies in kHz
INPUT_RATE = 96.0
FILTER_TAPS = 48
FILTER_PASS = 8.0
FILTER_STOP = 16.0
FILTER_STOP_WEIGHT = 30.0
FILTER_DC_GAIN = 1 << 16

# farrow interpolator at the baseband rate, band edge as a fraction of the rate
BASEBAND_BAND = 8.0 / 24.0
FARROW_TAPS = 10
FARROW_ORDER = 4
FARROW_FRAC_BITS = 14
CHAIN_TARGET_DB = -45.0
FARROW_LIMIT_DB = -55.0

# half-sample interpolator of the correlation around a peak
HALF_TAPS = 3
HALF_FRAC_BITS = 15
HALF_BIAS_LIMIT = 0.02
# bias correction indexed by the magnitude of the fraction (2^-16 samples) in bins of 2^9,
# each entry taken at the lower edge of its bin so that a zero fraction stays zero
FRACTION_MAX = 3 << 14
CORRECTION_SHIFT = 9
CORRECTION_BIAS_LIMIT = 0.002


def cordic_atan():
    return [int(round(np.arctan(2.0**-i) * 2**32 / (2 * np.pi))) for i in range(CORDIC_ITERS)]


def design_filter():
    # weighted least squares on the half of a symmetric even-length filter
    freq = np.linspace(0.0, INPUT_RATE / 2, 4000)
    omega = 2 * np.pi * freq / INPUT_RATE
    half = np.arange(FILTER_TAPS // 2)
    basis = 2 * np.cos(np.outer(omega, half - (FILTER_TAPS - 1) / 2))
    desired = (freq <= FILTER_PASS).astype(float)
    weight = np.where(freq <= FILTER_PASS, 1.0, np.where(freq >= FILTER_STOP, FILTER_STOP_WEIGHT, 0.0))
    root = np.sqrt(weight)
    taps, *_ = np.linalg.lstsq(basis * root[:, None], desired * root, rcond=None)
    taps = np.concatenate([taps, taps[::-1]])

    # round, then put the dc error on the centre pair
    coef = np.round(taps / taps.sum() * FILTER_DC_GAIN).astype(np.int64)
    error = FILTER_DC_GAIN - int(coef.sum())
    centre = FILTER_TAPS // 2
    coef[centre - 1] += error // 2
    coef[centre] += error // 2
    return [int(c) for c in coef]


def farrow_basis(taps, order, frac, omega):
    phase = np.exp(1j * np.outer(omega, np.arange(taps)))
    return np.concatenate([frac**m * phase for m in range(order + 1)], axis=1)


def farrow_target(taps, frac, omega):
    return np.exp(1j * omega * (taps / 2 - 1 + frac))


def design_farrow(taps, order):
    # least squares over fraction and band together, on a flat band
    omega = (np.arange(96) + 0.5) / 96 * 2 * np.pi * BASEBAND_BAND
    rows = []
    target = []
    for frac in (np.arange(65) + 0.5) / 65:
        rows.append(farrow_basis(taps, order, frac, omega))
        target.append(farrow_target(taps, frac, omega))
    rows = np.concatenate(rows)
    target = np.concatenate(target)
    solution, *_ = np.linalg.lstsq(
        np.concatenate([rows.real, rows.imag]), np.concatenate([target.real, target.imag]), rcond=None
    )
    scaled = solution.reshape(order + 1, taps) / CORDIC_GAIN * 2**FARROW_FRAC_BITS
    coef = np.round(scaled).astype(np.int64)
    if np.abs(coef).max() >= 1 << 15:
        raise ValueError(f"farrow coefficient beyond 16 bits at {taps} taps, order {order}")
    return coef.tolist()


def design_half():
    # Least squares over the flat band for the value half a sample after the centre tap, with
    # the taps held to a sum of exactly one. A flat peak then interpolates to its own value and
    # reads a fraction of zero, where a gain above one at dc lifts both half-sample values over
    # the centre.
    omega = (np.arange(96) + 0.5) / 96 * 2 * np.pi * BASEBAND_BAND
    offsets = np.arange(HALF_TAPS) - HALF_TAPS // 2
    basis = np.exp(1j * np.outer(omega, offsets))
    target = np.exp(0.5j * omega)
    rows = np.concatenate([basis.real, basis.imag])
    values = np.concatenate([target.real, target.imag])
    system = np.zeros((HALF_TAPS + 1, HALF_TAPS + 1))
    system[:HALF_TAPS, :HALF_TAPS] = 2 * rows.T @ rows
    system[:HALF_TAPS, HALF_TAPS] = 1.0
    system[HALF_TAPS, :HALF_TAPS] = 1.0
    taps = np.linalg.solve(system, np.concatenate([2 * rows.T @ values, [1.0]]))[:HALF_TAPS]

    # round, then put the dc error on the centre tap
    coef = np.round(taps * 2**HALF_FRAC_BITS).astype(np.int64)
    coef[HALF_TAPS // 2] += (1 << HALF_FRAC_BITS) - int(coef.sum())
    return [int(v) for v in coef]


def design_correction(half_coef):
    # inverse of the half-sample grid's response to an ideal flat-band peak
    coef = np.array(half_coef) / 2**HALF_FRAC_BITS
    true = np.linspace(0.0, FRACTION_MAX / 2**16, 6001)
    estimate = np.array([refine_half(np.sinc(2 * BASEBAND_BAND * (np.arange(-1, 2) - x)), coef) for x in true])

    # the grid clamps at three quarters of a sample, just before the end of the sweep
    end = int(np.argmax(estimate >= FRACTION_MAX / 2**16)) + 1
    true, estimate = true[:end], estimate[:end]
    if np.any(np.diff(estimate) <= 0):
        raise ValueError("half-sample grid not monotonic on the ideal peak")
    edges = np.arange((FRACTION_MAX >> CORRECTION_SHIFT) + 1) * 2**CORRECTION_SHIFT / 2**16
    return [int(v) for v in np.round((np.interp(edges, estimate, true) - edges) * 2**16)]


def tables():
    half_coef = design_half()
    return {
        "cordic_atan": cordic_atan(),
        "filter_coef": design_filter(),
        "farrow_taps": FARROW_TAPS,
        "farrow_order": FARROW_ORDER,
        "farrow_coef": design_farrow(FARROW_TAPS, FARROW_ORDER),
        "half_coef": half_coef,
        "correction_shift": CORRECTION_SHIFT,
        "correction": design_correction(half_coef),
    }


def filter_figures(coef):
    freq = np.linspace(0.0, INPUT_RATE / 2, 9601)
    omega = 2 * np.pi * freq / INPUT_RATE
    gain = np.abs(np.exp(-1j * np.outer(omega, np.arange(len(coef)))) @ np.array(coef, float))
    gain /= sum(coef)
    passband = gain[freq <= FILTER_PASS]
    stopband = gain[freq >= FILTER_STOP]
    return {
        "ripple_db": 20 * np.log10(passband.max() / passband.min()),
        "pass_error_db": 10 * np.log10(np.mean((passband - 1) ** 2)),
        "rejection_db": -20 * np.log10(stopband.max()),
    }


def farrow_worst_db(coef):
    # error power over a flat band, worst over the 16-bit fraction
    order = len(coef) - 1
    taps = len(coef[0])
    omega = np.linspace(-1.0, 1.0, 401) * 2 * np.pi * BASEBAND_BAND
    gain = np.array(coef, float) * CORDIC_GAIN / 2**FARROW_FRAC_BITS
    worst = -np.inf
    for frac in np.arange(0, 1 << 16, 256) / 2**16:
        response = farrow_basis(taps, order, frac, omega) @ gain.reshape(-1)
        error = np.mean(np.abs(response - farrow_target(taps, frac, omega)) ** 2)
        worst = max(worst, 10 * np.log10(error))
    return worst


def farrow_integer_db(coef, seed=1, points=4000):
    # integer datapath on a sum of in-band tones, against the exact tone sum
    rng = np.random.default_rng(seed)
    order = len(coef) - 1
    taps = len(coef[0])
    omega = rng.uniform(-1.0, 1.0, 256) * 2 * np.pi * BASEBAND_BAND
    phase = rng.uniform(0.0, 2 * np.pi, 256)
    amplitude = 8000.0 / np.sqrt(len(omega) / 2)

    def signal(time):
        return amplitude * np.exp(1j * (np.outer(time, omega) + phase)).sum(axis=1)

    window = np.arange(taps) - taps // 2 + 1
    error = 0.0
    power = 0.0
    for frac in rng.integers(0, 1 << 16, points):
        start = float(rng.integers(0, 1 << 20))
        base = signal(start + window)
        ideal = signal(np.array([start + frac / 2**16]))[0]
        rails = []
        for rail in (base.real, base.imag):
            samples = np.clip(np.round(rail), -(1 << 15), (1 << 15) - 1).astype(np.int64)
            terms = [(int(np.dot(row, samples)) + (1 << 9)) >> 10 for row in coef]
            value = terms[order]
            for m in range(order - 1, -1, -1):
                value = terms[m] + ((value * int(frac) + (1 << 15)) >> 16)
            rails.append(min(max((value + 8) >> 4, -(1 << 15)), (1 << 15) - 1))
        error += abs(complex(*rails) * CORDIC_GAIN - ideal) ** 2
        power += abs(ideal) ** 2
    return 10 * np.log10(error / power)


def parabola(left, middle, right, limit):
    q = 2 * (2 * middle - left - right)
    return 0.0 if q <= 0 else float(np.clip((right - left) / q, -limit, limit))


def refine_half(values, coef):
    # peak fraction from c(t-1), c(t), c(t+1) on the half-sample grid, as in the sync unit
    late = np.dot(coef, values)
    early = np.dot(coef[::-1], values)
    grid = np.abs([values[0], early, values[1], late, values[2]])
    centre = 0 if grid[2] >= grid[1] and grid[2] >= grid[3] else (1 if grid[3] > grid[1] else -1)
    k = centre + 2
    return 0.5 * centre + 0.5 * parabola(grid[k - 1], grid[k], grid[k + 1], 0.5)


def peak_bias(coef):
    # worst bias on an ideal peak of the flat band, old three-point parabola and half-sample grid
    worst_parabola = 0.0
    worst_half = 0.0
    for fraction in np.linspace(-0.5, 0.5, 1001):
        values = np.sinc(2 * BASEBAND_BAND * (np.arange(-1, 2) - fraction))
        worst_parabola = max(worst_parabola, abs(parabola(*np.abs(values), 0.5) - fraction))
        worst_half = max(worst_half, abs(refine_half(values, coef) - fraction))
    return worst_parabola, worst_half


def corrected_bias(coef, correction):
    worst = 0.0
    for fraction in np.linspace(-0.5, 0.5, 1001):
        vertex = refine_half(np.sinc(2 * BASEBAND_BAND * (np.arange(-1, 2) - fraction)), coef)
        step = correction[int(abs(vertex) * 2 ** (16 - CORRECTION_SHIFT))] / 2**16
        worst = max(worst, abs(vertex + (step if vertex >= 0 else -step) - fraction))
    return worst


def sv_values(values, width, indent):
    text = []
    for value in values:
        literal = f"-{width}'sd{-value}" if value < 0 else f"{width}'sd{value}"
        text.append(f"{indent}{literal}")
    return ",\n".join(text)


def sv_row(values):
    # one line where it fits, as the formatter leaves it
    line = "      '{" + sv_values(values, 16, "").replace("\n", " ") + "},"
    if len(line) <= 100:
        return line[:-1]
    return "      '{\n" + sv_values(values, 16, "          ") + "\n      }"


def render_package(table):
    atan = ",\n".join(f"      32'h{value:08X}" for value in table["cordic_atan"])
    filter_coef = sv_values(table["filter_coef"], 16, "      ")
    farrow_rows = ",\n".join(sv_row(row) for row in table["farrow_coef"])
    half_coef = sv_values(table["half_coef"], 16, "").replace("\n", " ")
    correction = sv_values(table["correction"], 16, "      ")
    return f"""// generated by scripts/fe_design.py, do not edit
package enm_fe_tables_pkg;

  localparam logic [31:0] CordicAtan[16] = '{{
{atan}
  }};

  // decimating low-pass, dc gain 2^16
  localparam int unsigned FilterTaps = {FILTER_TAPS};
  localparam logic signed [15:0] FilterCoef[FilterTaps] = '{{
{filter_coef}
  }};

  // farrow coefficients [power of the fraction][tap], 14 fraction bits, scaled by 1/G
  localparam int unsigned FarrowTaps = {table["farrow_taps"]};
  localparam int unsigned FarrowOrder = {table["farrow_order"]};
  localparam logic signed [15:0] FarrowCoef[FarrowOrder+1][FarrowTaps] = '{{
{farrow_rows}
  }};

  // correlation half a sample after c(t) from c(t-1), c(t), c(t+1), 15 fraction bits;
  // reversed for half a sample before
  localparam int unsigned HalfTaps = {HALF_TAPS};
  localparam logic signed [15:0] HalfCoef[HalfTaps] = '{{{half_coef}}};

  // added to a peak fraction of magnitude u (2^-16 samples) with its sign, indexed by u >> {CORRECTION_SHIFT}
  localparam int unsigned CorrectionShift = {CORRECTION_SHIFT};
  localparam int unsigned CorrectionSize = {len(table["correction"])};
  localparam logic signed [15:0] FractionCorrection[CorrectionSize] = '{{
{correction}
  }};

endpackage
"""


def report(table):
    figures = filter_figures(table["filter_coef"])
    print(f"filter: {FILTER_TAPS} taps, pass 0 to {FILTER_PASS:g} kHz, stop from {FILTER_STOP:g} kHz at {INPUT_RATE:g} kHz")
    print(f"  passband ripple {figures['ripple_db']:.4f} dB peak to peak")
    print(f"  passband error {figures['pass_error_db']:.1f} dB (mean square, against flat)")
    print(f"  stopband rejection {figures['rejection_db']:.1f} dB")
    print(f"farrow: flat band of +-8 kHz at 24 kHz, chain target {CHAIN_TARGET_DB:g} dB, limit {FARROW_LIMIT_DB:g} dB")
    print("  taps order  worst error over the fraction, quantized coefficients")
    for taps in (8, 10, 12):
        for order in (3, 4, 5):
            mark = "  chosen" if (taps, order) == (FARROW_TAPS, FARROW_ORDER) else ""
            worst = farrow_worst_db(design_farrow(taps, order))
            print(f"  {taps:4d} {order:5d}  {worst:6.1f} dB{mark}")
    worst = farrow_worst_db(table["farrow_coef"])
    integer = farrow_integer_db(table["farrow_coef"])
    print(f"  chosen: worst {worst:.1f} dB, integer datapath {integer:.1f} dB, margin {CHAIN_TARGET_DB - worst:.1f} dB")
    coef = np.array(table["half_coef"]) / 2**HALF_FRAC_BITS
    worst_parabola, worst_half = peak_bias(coef)
    print(f"half-sample interpolator: {HALF_TAPS} taps {table['half_coef']} (2^-{HALF_FRAC_BITS}), "
          f"least squares over +-8 kHz at 24 kHz")
    print(f"  worst bias on an ideal flat-band peak: {worst_half:.4f} samples on the half-sample grid, "
          f"{worst_parabola:.4f} for a parabola on three magnitudes, limit {HALF_BIAS_LIMIT:g}")
    corrected = corrected_bias(coef, table["correction"])
    print(f"fraction correction: {len(table['correction'])} entries, bins of 2^{CORRECTION_SHIFT} x 2^-16 samples, "
          f"worst bias after it {corrected:.4f} samples, limit {CORRECTION_BIAS_LIMIT:g}")
    print(f"cordic gain G = {CORDIC_GAIN:.6f}")
    print(f"{PKG_PATH.relative_to(ROOT)} is generated from these tables by this script")
    return worst <= FARROW_LIMIT_DB and worst_half <= HALF_BIAS_LIMIT and corrected <= CORRECTION_BIAS_LIMIT


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true", help="exit 1 unless the committed package matches")
    parser.add_argument("--report", action="store_true", help="print the filter and interpolator figures")
    args = parser.parse_args()

    table = tables()
    text = render_package(table)
    if args.check:
        if not PKG_PATH.exists() or PKG_PATH.read_text() != text:
            print(f"error: {PKG_PATH.relative_to(ROOT)} differs from the generated text", file=sys.stderr)
            return 1
        return 0
    if args.report:
        if not report(table):
            print(f"error: farrow error above {FARROW_LIMIT_DB:g} dB or peak bias above {HALF_BIAS_LIMIT:g}",
                  file=sys.stderr)
            return 1
        return 0
    PKG_PATH.write_text(text)
    print(f"generated {PKG_PATH.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
