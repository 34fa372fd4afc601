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

# registers as software sets them for the default format
THRESHOLD = 1100
REGISTERS = {
    "CARRIER": fs.CARRIER_WORD,
    "THRESHOLD": THRESHOLD,
    "DOPPLER_TOL": 4211,
    "CLUSTER_SPAN": 480,
    "REF_RATIO": 26090,
    "FORMAT_D0": fs.DEFAULT_FORMAT.spacing,
    "FORMAT_L0": fs.DEFAULT_FORMAT.offset,
    "FORMAT_N0": fs.DEFAULT_FORMAT.length,
}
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


def fixed_model(chirp):
    model = fm.FeModel()
    model.configure(chirp.replica(), REPLICA_K=chirp.coupling, **REGISTERS)
    if not model.write("CTRL", 1):
        raise RuntimeError("ENABLE refused")
    return model


def draw_scale(seed):
    return float(np.random.default_rng(seed).uniform(-SCALE_LIMIT, SCALE_LIMIT))


def positions_error(start, step, truth):
    index = np.arange(truth.positions.size)
    return float(np.max(np.abs(start + index * step - truth.positions)))


def burst_job(task):
    seed, snr_db, with_float = task
    scale = draw_scale(seed)
    stream, chirp, fmt = fs.burst_stream(scale=scale, snr_db=snr_db, seed=seed, replica_length=REPLICA_LENGTH)
    truth = stream.truths[0]
    result = {"seed": seed, "snr": snr_db, "scale": scale}

    model = fixed_model(chirp)
    model.run(stream.samples)
    errors = [
        positions_error(b.record.start / 2**16, b.record.step / 2**30, truth)
        for b in model.bursts if b.record.format_class == 0
    ]
    hits = [e for e in errors if e <= SYNC_WINDOW]
    result["fixed_synced"] = bool(hits)
    result["fixed_error"] = min(hits) if hits else None
    result["fixed_false"] = len(model.bursts) - len(hits[:1])

    if with_float:
        ideal = chirp(np.arange(chirp.length) / fs.BASEBAND_RATE)
        settings = model.settings.copy()
        records, _ = ff.FloatChain(ideal, settings).run(stream.samples)
        errors = [positions_error(r.start, r.step, truth) for r in records if r.format_class == 0]
        hits = [e for e in errors if e <= SYNC_WINDOW]
        result["float_synced"] = bool(hits)
        result["float_error"] = min(hits) if hits else None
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
                        help="targets to run: sync float noise timing fidelity")
    parser.add_argument("--set", nargs="*", default=[], metavar="NAME=VALUE",
                        help="register values other than the chosen ones")
    args = parser.parse_args()
    for item in args.set:
        name, value = item.split("=")
        if name not in REGISTERS:
            parser.error(f"unknown register {name}")
        REGISTERS[name] = int(value, 0)

    quick = args.quick
    bursts = 200 if quick else 2000
    curve_bursts = 150 if quick else 1000
    grid = [-16.0, -15.0, -14.0, -13.0, -12.0, -11.0, -10.0]
    noise_seconds = 10 if quick else 60
    fidelity_bursts = 5 if quick else 20
    wanted = set(args.only) if args.only else {"sync", "float", "noise", "timing", "fidelity"}

    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    began = time.time()
    fm.tables()

    print("registers: " + ", ".join(f"{k} = {v}" for k, v in REGISTERS.items())
          + f", REPLICA_LEN = {REPLICA_LENGTH}, REPLICA_K = {fs.Chirp(REPLICA_LENGTH).coupling}")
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
        results = run_pool(burst_job, [(SEED_SYNC + k, SYNC_SNR, False) for k in range(bursts)], args.jobs)
        synced = sum(r["fixed_synced"] for r in results)
        rate = synced / bursts
        false = sum(r["fixed_false"] for r in results)
        figures["sync"] = {"bursts": bursts, "synced": synced, "rate": rate, "false_records": false,
                           "missed_seeds": [r["seed"] for r in results if not r["fixed_synced"]]}
        verdict("sync rate", rate >= SYNC_GOAL,
                f"{synced} of {bursts} bursts synced at {SYNC_SNR:g} dB ({100 * rate:.2f}%, limit "
                f"{100 * SYNC_GOAL:g}%), {false} other records")

    if "float" in wanted:
        tasks = [(SEED_CURVE + k, snr, True) for snr in grid for k in range(curve_bursts)]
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

    if "timing" in wanted:
        results = run_pool(burst_job, [(SEED_TIMING + k, TIMING_SNR, True) for k in range(bursts)], args.jobs)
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
    (build / "targets.json").write_text(json.dumps({"quick": quick, "registers": REGISTERS, "figures": figures,
                                                    "lines": lines}, indent=2))
    return 1 if failed or not lines else 0


if __name__ == "__main__":
    sys.exit(main())
