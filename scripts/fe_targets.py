#!/usr/bin/env python3
"""Measure the Doppler front end's model targets with the bit-exact and floating-point models."""

import argparse
import json
import os
import sys
import time
from multiprocessing import Pool
from pathlib import Path

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv" / "fe" / "model"))

import fe_float as ff  # noqa: E402
import fe_model as fm  # noqa: E402
import fe_signal as fs  # noqa: E402

# the default format is the reset state, so only the replica, its K and CTRL are written;
# --set adds writes for a comparison
WRITES = {}
SHOWN = ("CARRIER", "THRESHOLD", "DOPPLER_TOL", "CLUSTER_SPAN", "REF_RATIO", "FORMAT_D0", "FORMAT_L0",
         "FORMAT_N0")
REPLICA_LENGTH = 1024
SCALE_LIMIT = 4e-3
SYNC_WINDOW = 8.0

SYNC_SNR = -12.0
SYNC_GOAL = 0.99
FLOAT_MARGIN_DB = 0.5
TIMING_SNR = -9.0
TIMING_LIMIT = 0.25
TIMING_GOAL = 0.99
FIDELITY_LIMIT_DB = -45.0
CLICK_RATE = 100.0
CLICK_DB = 20.0

SEED_SYNC = 1_000_000
SEED_CURVE = 2_000_000
SEED_TIMING = 3_000_000
SEED_FIDELITY = 4_000_000
SEED_NOISE = 5_000_000
SEED_SPLIT = 6_000_000

SPLIT_SCALES = 9
SPLIT_FRACTIONS = 16


def fixed_model(chirp):
    model = fm.FeModel()
    model.configure(chirp.replica(), REPLICA_K=chirp.coupling, **WRITES)
    if not model.write("CTRL", 1):
        raise RuntimeError("ENABLE refused")
    return model


def draw_scale(seed):
    return float(np.random.default_rng(seed).uniform(-SCALE_LIMIT, SCALE_LIMIT))


def positions_error(start, step, truth):
    index = np.arange(truth.positions.size)
    return float(np.max(np.abs(start + index * step - truth.positions)))


def end_errors(start, step, truth):
    # signed errors of the first and last data sample, the worst sample being one of them
    last = truth.positions.size - 1
    return start - truth.positions[0], start + last * step - truth.positions[-1]


def model_records(stream, chirp, with_float):
    # records of class 0 as (start, step, first refined time, second refined time) in samples
    model = fixed_model(chirp)
    model.run(stream.samples)
    fixed = [(b.record.start / 2**16, b.record.step / 2**30, b.record.first_refined / 2**16,
              b.record.second_refined / 2**16) for b in model.bursts if b.record.format_class == 0]
    out = {"fixed": fixed, "fixed_all": len(model.bursts)}
    if with_float:
        ideal = chirp(np.arange(chirp.length) / fs.BASEBAND_RATE)
        chain = ff.FloatChain(ideal, model.settings.copy())
        records, _ = chain.run(stream.samples)
        out["float"] = [(r.start, r.step, r.first_refined, r.second_refined) for r in records if r.format_class == 0]
        out["float_times"] = [(r.first_time, r.second_time) for r in records if r.format_class == 0]
        out["chain"] = chain
    return out


def best_hit(records, truth):
    hits = []
    for index, (start, step, first, second) in enumerate(records):
        error = positions_error(start, step, truth)
        if error <= SYNC_WINDOW:
            hits.append((error, index))
    if not hits:
        return None
    error, index = min(hits)
    start, step, first, second = records[index]
    head, tail = end_errors(start, step, truth)
    return {"error": error, "head": head, "tail": tail, "first": first, "second": second, "index": index}


def burst_job(task):
    seed, snr_db, with_float, twin = task
    scale = draw_scale(seed)
    stream, chirp, fmt = fs.burst_stream(scale=scale, snr_db=snr_db, seed=seed, replica_length=REPLICA_LENGTH)
    truth = stream.truths[0]
    result = {"seed": seed, "snr": snr_db, "scale": scale}
    found = model_records(stream, chirp, with_float)
    clean = None
    if twin:
        quiet, _, _ = fs.burst_stream(scale=scale, snr_db=None, seed=seed, replica_length=REPLICA_LENGTH)
        clean = model_records(quiet, chirp, with_float)

    for name in ("fixed", "float") if with_float else ("fixed",):
        hit = best_hit(found[name], truth)
        result[f"{name}_synced"] = hit is not None
        result[f"{name}_error"] = hit["error"] if hit else None
        if twin:
            result[f"{name}_hit"] = hit
            result[f"{name}_twin"] = best_hit(clean[name], truth)
    result["fixed_false"] = found["fixed_all"] - int(result["fixed_synced"])

    if twin and result["float_hit"] is not None and result["float_twin"] is not None:
        result["truth"] = (truth.positions[0], truth.positions[-1], truth.positions.size)
        result["peaks"] = [peaks_near(run, result[key]["index"], chirp)
                           for run, key in ((found, "float_hit"), (clean, "float_twin"))]
    return result


def peaks_near(run, index, chirp):
    # correlation around both reference arrivals of a float record, and its band-limited maxima
    baseband = run["chain"].baseband
    replica = chirp(np.arange(chirp.length) / fs.BASEBAND_RATE)
    out = []
    for count in run["float_times"][index]:
        values = np.array([np.vdot(replica, baseband[count + k - chirp.length + 1:count + k + 1])
                           for k in range(-2, 3)])
        out.append((count, values, peak_position(baseband, chirp, count)))
    return out


def peak_position(baseband, chirp, count):
    """Band-limited maximum of |c| near an integer peak, by correlation at fractional lags."""
    index = np.arange(count - chirp.length - 7, count + 9)
    first = count - chirp.length + 1
    samples = baseband[index]

    def magnitude(lag):
        return abs(np.vdot(chirp((index - first - lag) / fs.BASEBAND_RATE), samples))

    # golden section over one sample either side
    ratio = (np.sqrt(5.0) - 1) / 2
    low, high = -1.0, 1.0
    left, right = high - ratio * (high - low), low + ratio * (high - low)
    value_left, value_right = magnitude(left), magnitude(right)
    while high - low > 1e-6:
        if value_left > value_right:
            high, right, value_right = right, left, value_left
            left = high - ratio * (high - low)
            value_left = magnitude(left)
        else:
            low, left, value_left = left, right, value_right
            right = low + ratio * (high - low)
            value_right = magnitude(right)
    return count + (low + high) / 2


def sweep_job(task):
    seed, scale, fraction = task
    lead = (REPLICA_LENGTH + 256) * fs.DECIMATION + fs.DECIMATION * fraction
    stream, chirp, fmt = fs.burst_stream(scale=scale, snr_db=None, seed=seed, replica_length=REPLICA_LENGTH,
                                         lead=lead)
    truth = stream.truths[0]
    found = model_records(stream, chirp, True)
    result = {"scale": scale, "fraction": fraction}
    for name in ("fixed", "float"):
        result[name] = best_hit(found[name], truth)
    hit = result["float"]
    if hit is not None:
        first_time, second_time = found["float_times"][hit["index"]]
        baseband = found["chain"].baseband
        first = peak_position(baseband, chirp, first_time)
        second = peak_position(baseband, chirp, second_time)
        result["peaks"] = (first, second)
        delta = second - first
        step = delta / fmt.spacing
        start = first + fmt.offset * step + chirp.coupling * (fmt.spacing / delta - 1)
        result["exact"] = positions_error(start, step, truth)
    return result


def noise_job(task):
    seconds, seed, click_rate = task
    chirp = fs.Chirp(REPLICA_LENGTH)
    model = fixed_model(chirp)
    rng_seed = seed
    piece = int(fs.INPUT_RATE)
    clusters = 0
    for second in range(int(seconds)):
        stream = fs.noise_stream(1.0, seed=rng_seed + second, click_rate=click_rate)
        model.run(stream.samples)
    clusters = len([e for e in model.sync.events if e.kind in ("unpaired", "record", "busy", "discard")])
    clusters += len(model.sync.history)
    return {
        "seconds": seconds,
        "clicks": click_rate,
        "records": model.counters["SYNCS"] + model.counters["BUSY"],
        "clusters": clusters,
        "samples": piece * int(seconds),
    }


def fidelity_job(seed):
    scale = draw_scale(seed)
    stream, chirp, fmt = fs.burst_stream(scale=scale, snr_db=None, seed=seed, replica_length=REPLICA_LENGTH)
    truth = stream.truths[0]
    ddc = fm.Ddc()
    samples_i, samples_q, counts = ddc.process(stream.samples, fs.CARRIER_WORD)

    def lookup(wanted):
        return samples_i[wanted], samples_q[wanted]

    step = int(round(2**30 / (1 + scale)))
    start = int(round(truth.positions[0] * 2**16))
    rot = (fs.CARRIER_WORD * (step - (1 << 30)) >> 28) & fm.MASK32
    record = fm.Record(0, 0, 0, 0, 0, 0, step, 0, start, rot, fmt.length, fmt.offset, fmt.spacing, 0, 0, 0)
    values_i, values_q = fm.resample(record, lookup)
    out_i, out_q = fm.rotate(values_i, values_q, rot)
    out = out_i + 1j * out_q
    ideal = truth.ideal
    gain = np.vdot(out, ideal) / np.vdot(out, out)
    error = ideal - gain * out
    return {"seed": seed, "scale": scale,
            "error_db": float(10 * np.log10(np.mean(np.abs(error) ** 2) / np.mean(np.abs(ideal) ** 2)))}


def split_sweep(sweep):
    print(f"timing split, noise-free: {len(sweep)} bursts, {SPLIT_SCALES} values of a in +-{SCALE_LIMIT:g} "
          f"x {SPLIT_FRACTIONS} fractional peak positions")
    print("  a          worst sample float  fixed   peak error float  fixed   exact peaks")
    rows = []
    for scale in sorted({r["scale"] for r in sweep}) + [None]:
        chosen = [r for r in sweep if scale is None or r["scale"] == scale]
        missing = [r for r in chosen if r["float"] is None or r["fixed"] is None]
        if missing:
            raise RuntimeError(f"{len(missing)} noise-free bursts not synced")
        worst = {name: max(r[name]["error"] for r in chosen) for name in ("float", "fixed")}
        peak = {name: max(max(abs(r[name]["first"] - r["peaks"][0]), abs(r[name]["second"] - r["peaks"][1]))
                          for r in chosen) for name in ("float", "fixed")}
        exact = max(r["exact"] for r in chosen)
        label = "all" if scale is None else f"{scale:+.4f}"
        print(f"  {label:9s}  {worst['float']:16.3f}  {worst['fixed']:5.3f}  {peak['float']:16.3f}  "
              f"{peak['fixed']:5.3f}  {exact:11.3f}")
        rows.append({"scale": scale, "worst": worst, "peak": peak, "exact": exact})
    return rows


def parabola(left, middle, right):
    q = 2 * (2 * middle - left - right)
    return 0.0 if q <= 0 else float(np.clip((right - left) / q, -0.5, 0.5))


def least_squares_peak(magnitudes):
    curve = np.polyfit(np.arange(-2, 3), magnitudes, 2)
    return 0.0 if curve[0] >= 0 else float(np.clip(-curve[1] / (2 * curve[0]), -0.5, 0.5))


def inverse_on_ideal_peak(estimator):
    # exact inverse of an estimator's response to an ideal flat-band peak
    true = np.linspace(-0.5, 0.5, 2001)
    response = np.array([estimator(np.sinc(2 / 3 * (np.arange(-2, 3) - x))) for x in true])
    return lambda values: float(np.interp(estimator(values), response, true))


def refinement_options():
    def three(values):
        return parabola(*np.abs(values[1:4]))

    def grid(values):
        return ff.grid_vertex(*values[1:4])

    return {
        "parabola on three magnitudes": three,
        "  with exact bias inverse": inverse_on_ideal_peak(three),
        "least squares over five magnitudes": lambda values: least_squares_peak(np.abs(values)),
        "half-sample grid, uncorrected": grid,
        "half-sample grid with table (chosen)": lambda values: ff.peak_fraction(*values[1:4]),
        "fine correlation at fractional lags": None,
    }


def option_errors(option, peaks, truth):
    (first, values_first, exact_first), (second, values_second, exact_second) = peaks
    if option is None:
        time_first, time_second = exact_first, exact_second
    else:
        time_first, time_second = first + option(values_first), second + option(values_second)
    spacing, offset = fs.DEFAULT_FORMAT.spacing, fs.DEFAULT_FORMAT.offset
    delta = time_second - time_first
    step = delta / spacing
    start = time_first + offset * step + fs.Chirp(REPLICA_LENGTH).coupling * (spacing / delta - 1)
    head = start - truth[0]
    tail = start + (truth[2] - 1) * step - truth[1]
    return head, tail


def split_options(results):
    chosen = [r for r in results if "peaks" in r]
    print(f"refinement options, floating-point model on the same {len(chosen)} bursts and their twins")
    print("  option                                  within   noise-free worst   noise sd first")
    rows = {}
    for name, option in refinement_options().items():
        noisy = np.array([option_errors(option, r["peaks"][0], r["truth"]) for r in chosen])
        clean = np.array([option_errors(option, r["peaks"][1], r["truth"]) for r in chosen])
        within = float(np.mean(np.max(np.abs(noisy), axis=1) <= TIMING_LIMIT))
        worst = float(np.max(np.abs(clean)))
        noise = float(np.std(noisy[:, 0] - clean[:, 0]))
        rows[name.strip()] = {"within": within, "clean_worst": worst, "noise_sd_first": noise}
        print(f"  {name:38s}  {100 * within:6.2f}%  {worst:17.3f}  {noise:15.4f}")
    return rows


def split_noisy(results):
    figures = {}
    print(f"timing split at {TIMING_SNR:g} dB: {len(results)} bursts, each against its noise-free twin")
    print("  model  within   bias: worst  sd first   noise: sd first  sd last  sd peak   within on noise alone")
    for name in ("float", "fixed"):
        pairs = [(r[f"{name}_hit"], r[f"{name}_twin"]) for r in results if r[f"{name}_hit"] is not None]
        if any(twin is None for _, twin in pairs):
            raise RuntimeError("noise-free twin not synced")
        hit = {key: np.array([h[key] for h, _ in pairs]) for key in ("error", "head", "tail", "first", "second")}
        twin = {key: np.array([t[key] for _, t in pairs]) for key in ("error", "head", "tail", "first", "second")}
        head = hit["head"] - twin["head"]
        tail = hit["tail"] - twin["tail"]
        peak = np.concatenate([hit["first"] - twin["first"], hit["second"] - twin["second"]])
        alone = np.maximum(np.abs(head), np.abs(tail))
        row = {"bursts": len(pairs), "within": float(np.mean(hit["error"] <= TIMING_LIMIT)),
               "bias_worst": float(twin["error"].max()), "bias_sd_first": float(twin["head"].std()),
               "noise_sd_first": float(head.std()), "noise_sd_last": float(tail.std()),
               "noise_sd_peak": float(peak.std()), "within_noise_alone": float(np.mean(alone <= TIMING_LIMIT))}
        figures[name] = row
        print(f"  {name:5s}  {100 * row['within']:6.2f}%  {row['bias_worst']:11.3f}  {row['bias_sd_first']:8.4f}"
              f"  {row['noise_sd_first']:15.4f}  {row['noise_sd_last']:7.4f}  {row['noise_sd_peak']:7.4f}"
              f"   {100 * row['within_noise_alone']:6.2f}%")
    return figures


def run_pool(function, tasks, jobs):
    if jobs <= 1:
        return [function(t) for t in tasks]
    with Pool(jobs) as pool:
        return pool.map(function, tasks, chunksize=max(1, len(tasks) // (jobs * 8)))


def snr_for_goal(grid, misses, count, goal):
    """SNR where the miss rate falls to 1 - goal, by log-linear interpolation on the grid."""
    limit = 1 - goal
    rates = [max(m, 0.5) / count for m in misses]
    failing = [k for k, m in enumerate(misses) if m / count > limit]
    if not failing:
        return None, "below the grid"
    last = failing[-1]
    if last == len(grid) - 1:
        return None, "above the grid"
    low, high = np.log(rates[last]), np.log(rates[last + 1])
    share = (np.log(limit) - low) / (high - low)
    return float(grid[last] + share * (grid[last + 1] - grid[last])), ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--quick", action="store_true", help="fewer bursts and shorter noise runs")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--build", default="build/fe-targets")
    parser.add_argument("--only", nargs="*", default=None,
                        help="runs: sync float noise timing timing-split fidelity")
    parser.add_argument("--set", nargs="*", default=[], metavar="NAME=VALUE",
                        help="registers to write other than their reset values")
    args = parser.parse_args()
    for item in args.set:
        name, value = item.split("=")
        if name not in fm.REGISTERS or name in fm.READ_ONLY or name.startswith("REPLICA") or name == "CTRL":
            parser.error(f"register {name} cannot be set here")
        WRITES[name] = int(value, 0)

    quick = args.quick
    bursts = 200 if quick else 2000
    curve_bursts = 150 if quick else 1000
    grid = [-16.0, -15.0, -14.0, -13.0, -12.0, -11.0, -10.0]
    noise_seconds = 10 if quick else 60
    fidelity_bursts = 5 if quick else 20
    runs = {"sync", "float", "noise", "timing", "timing-split", "fidelity"}
    wanted = set(args.only) if args.only else runs
    if wanted - runs:
        parser.error(f"unknown run {', '.join(sorted(wanted - runs))}")

    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    began = time.time()
    fm.tables()

    chirp = fs.Chirp(REPLICA_LENGTH)
    shown = fixed_model(chirp)
    written = ["REPLICA_ADDR = 0", f"REPLICA_DATA x {REPLICA_LENGTH}", f"REPLICA_LEN = {REPLICA_LENGTH}",
               f"REPLICA_K = {chirp.coupling}"] + [f"{k} = {v}" for k, v in WRITES.items()] + ["CTRL = 1"]
    print("registers written: " + ", ".join(written))
    print("registers read back: " + ", ".join(f"{name} = {shown.read(name)}" for name in SHOWN))
    print(f"bursts: default format, hyperbolic FM 16 to 32 kHz, a uniform in +-{SCALE_LIMIT:g}"
          + (", quick run" if quick else ""))
    lines = []
    figures = {}
    failed = False

    def verdict(name, passed, text):
        nonlocal failed
        failed |= not passed
        line = f"{'PASS' if passed else 'FAIL'}  {name}: {text}"
        lines.append(line)
        print(line, flush=True)

    if "sync" in wanted:
        results = run_pool(burst_job, [(SEED_SYNC + k, SYNC_SNR, False, False) for k in range(bursts)], args.jobs)
        synced = sum(r["fixed_synced"] for r in results)
        rate = synced / bursts
        false = sum(r["fixed_false"] for r in results)
        figures["sync"] = {"bursts": bursts, "synced": synced, "rate": rate, "false_records": false,
                           "missed_seeds": [r["seed"] for r in results if not r["fixed_synced"]]}
        verdict("sync rate", rate >= SYNC_GOAL,
                f"{synced} of {bursts} bursts synced at {SYNC_SNR:g} dB ({100 * rate:.2f}%, limit "
                f"{100 * SYNC_GOAL:g}%), {false} other records")

    if "float" in wanted:
        tasks = [(SEED_CURVE + k, snr, True, False) for snr in grid for k in range(curve_bursts)]
        results = run_pool(burst_job, tasks, args.jobs)
        fixed_miss = []
        float_miss = []
        for snr in grid:
            at = [r for r in results if r["snr"] == snr]
            fixed_miss.append(sum(not r["fixed_synced"] for r in at))
            float_miss.append(sum(not r["float_synced"] for r in at))
        fixed_snr, fixed_note = snr_for_goal(grid, fixed_miss, curve_bursts, SYNC_GOAL)
        float_snr, float_note = snr_for_goal(grid, float_miss, curve_bursts, SYNC_GOAL)
        figures["float"] = {"grid": grid, "bursts": curve_bursts, "fixed_misses": fixed_miss,
                            "float_misses": float_miss, "fixed_snr": fixed_snr, "float_snr": float_snr}
        print("  snr dB   " + " ".join(f"{s:6.1f}" for s in grid))
        print("  fixed    " + " ".join(f"{m:6d}" for m in fixed_miss) + f"   misses of {curve_bursts}")
        print("  float    " + " ".join(f"{m:6d}" for m in float_miss))
        if fixed_snr is None or float_snr is None:
            verdict("fixed against float", False,
                    f"99% point outside the grid (fixed {fixed_note or 'found'}, float {float_note or 'found'})")
        else:
            loss = fixed_snr - float_snr
            figures["float"]["loss_db"] = loss
            verdict("fixed against float", loss <= FLOAT_MARGIN_DB,
                    f"99% synced at {fixed_snr:.2f} dB fixed, {float_snr:.2f} dB float, "
                    f"loss {loss:.2f} dB (limit {FLOAT_MARGIN_DB:g} dB)")

    if "noise" in wanted:
        results = run_pool(noise_job, [(noise_seconds, SEED_NOISE, 0.0),
                                       (noise_seconds, SEED_NOISE + 1000, CLICK_RATE)], args.jobs)
        for result, name in zip(results, ("noise alone", "impulsive noise")):
            figures[name] = result
            verdict(f"false sync, {name}", result["records"] == 0,
                    f"{result['records']} records in {noise_seconds} s "
                    f"({result['clusters']} clusters; limit 0"
                    + (f", clicks {CLICK_DB:g} dB above the noise at {CLICK_RATE:g} per second)"
                       if result["clicks"] else ")"))

    if "timing-split" in wanted:
        tasks = [(SEED_SPLIT + SPLIT_FRACTIONS * k + j, float(scale), j / SPLIT_FRACTIONS)
                 for k, scale in enumerate(np.linspace(-SCALE_LIMIT, SCALE_LIMIT, SPLIT_SCALES))
                 for j in range(SPLIT_FRACTIONS)]
        sweep = run_pool(sweep_job, tasks, args.jobs)
        figures["timing-split"] = {"sweep": split_sweep(sweep)}

    if "timing" in wanted or "timing-split" in wanted:
        twin = "timing-split" in wanted
        results = run_pool(burst_job, [(SEED_TIMING + k, TIMING_SNR, True, twin) for k in range(bursts)], args.jobs)
        if twin:
            figures["timing-split"]["noisy"] = split_noisy(results)
            figures["timing-split"]["options"] = split_options(results)

    if "timing" in wanted:
        errors = np.array([r["fixed_error"] for r in results if r["fixed_synced"]])
        within = int(np.sum(errors <= TIMING_LIMIT))
        share = within / max(errors.size, 1)
        float_errors = np.array([r["float_error"] for r in results if r["float_synced"]])
        float_share = float(np.mean(float_errors <= TIMING_LIMIT)) if float_errors.size else 0.0
        figures["timing"] = {"bursts": bursts, "synced": int(errors.size), "within": within, "share": share,
                             "late_seeds": [r["seed"] for r in results
                                            if r["fixed_synced"] and r["fixed_error"] > TIMING_LIMIT],
                             "p99": float(np.percentile(errors, 99)) if errors.size else None,
                             "float_share": float_share}
        verdict("timing", errors.size > 0 and share >= TIMING_GOAL,
                f"{within} of {errors.size} synced bursts within {TIMING_LIMIT:g} samples at {TIMING_SNR:g} dB "
                f"({100 * share:.2f}%, limit {100 * TIMING_GOAL:g}%), 99th percentile of the worst sample "
                f"{figures['timing']['p99']:.3f}; floating-point model {100 * float_share:.2f}%")

    if "fidelity" in wanted:
        results = run_pool(fidelity_job, [SEED_FIDELITY + k for k in range(fidelity_bursts)], args.jobs)
        worst = max(r["error_db"] for r in results)
        figures["fidelity"] = {"bursts": fidelity_bursts, "worst_db": worst,
                               "mean_db": float(np.mean([r["error_db"] for r in results]))}
        verdict("chain fidelity", worst <= FIDELITY_LIMIT_DB,
                f"worst error {worst:.1f} dB against the signal over {fidelity_bursts} bursts "
                f"(limit {FIDELITY_LIMIT_DB:g} dB)")

    elapsed = time.time() - began
    print(f"{len(lines)} targets, {sum(l.startswith('PASS') for l in lines)} passed, "
          f"{sum(l.startswith('FAIL') for l in lines)} failed, {elapsed:.0f} s")
    (build / "targets.json").write_text(json.dumps({"quick": quick, "writes": WRITES, "figures": figures,
                                                    "lines": lines}, indent=2))
    return 1 if failed or not (lines or figures) else 0


if __name__ == "__main__":
    sys.exit(main())
