#!/usr/bin/env python3
"""Measure the beamformer's model targets with the bit-exact and floating-point models."""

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
sys.path.insert(0, str(ROOT / "dv" / "bf" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "fe" / "model"))

import bf_field as bfd  # noqa: E402
import bf_float as bfl  # noqa: E402
import bf_model as bm  # noqa: E402
import fe_model as fm  # noqa: E402
import fe_signal as fs  # noqa: E402

# limits
FIDELITY_LIMIT_DB = -60.0
GAIN_LIMIT_DB = 11.8
SYNC_GOAL = 0.99

# fidelity of a beam steered on its signal
STEERINGS = 1000
FIDELITY_FRAMES = 4096
SIGNAL_DBFS = -20.0
INDEPENDENT_STEERINGS = 200

# array gain
GAIN_BEARINGS = 25
GAIN_FRAMES = 16384
GAIN_SNR_DB = 0.0

# bursts on the array
BURSTS = 2000
BURST_SNR_DB = -21.0
BEARING_LIMIT = 60.0
SCALE_LIMIT = 4e-3
REPLICA_LENGTH = 1024
ELEMENT_RMS = 6144.0
SYNC_WINDOW = 8.0

SEED_FIDELITY = 7_000_000
SEED_INDEPENDENT = 7_500_000
SEED_GAIN = 8_000_000
SEED_BURST = 9_000_000

UNIFORM = 1 << 11


def db(ratio):
    return 10 * np.log10(max(float(ratio), 1e-30))


def periodic_beam(x, delays, weights):
    """Bit-exact beam of periodic channels: the second of two periods, the line full from the first."""
    frames = x.shape[1]
    taps = bm.tap_bank(np.asarray(delays)[None, :], np.asarray(weights)[None, :], 0xFFFF)[0]
    y, clip = bm.beam_stream(np.tile(x, 2), taps, np.asarray(delays) >> 8)
    return y[frames:], int(clip[frames:].sum())


# (1) fidelity

def fidelity_job(seed):
    rng = np.random.default_rng(seed)
    frames = FIDELITY_FRAMES
    signal = bfd.band_signal(frames, bfd.dbfs_rms(SIGNAL_DBFS), rng)
    delays = rng.integers(0, bm.DELAY_MAX + 1, bm.CHANNELS)
    share = rng.uniform(0.0, 1.0, bm.CHANNELS) + 1e-3
    weights = np.clip(np.round(share / share.sum() * 32768), 1, 32767).astype(np.int64)

    # each channel advanced by its steering delay so the beam adds the signal coherently
    x = bfd.quantize(bfl.fft_delay(np.broadcast_to(signal, (bm.CHANNELS, frames)), -delays / 256.0))
    gains = weights / 32768.0
    exact, clips = periodic_beam(x, delays, weights)
    ideal = bfl.ideal_beam(x, delays, gains)
    floating = bfl.float_beam(x, delays, gains)
    power = np.mean(ideal ** 2)
    return {
        "seed": seed,
        "error_db": db(np.mean((exact - ideal) ** 2) / power),
        "float_db": db(np.mean((floating - ideal) ** 2) / power),
        "rounding_db": db(np.mean((exact - floating) ** 2) / power),
        "clips": clips,
    }


def independent_job(seed):
    rng = np.random.default_rng(seed)
    frames = FIDELITY_FRAMES
    x = bfd.quantize(bfd.band_signal(frames, bfd.dbfs_rms(SIGNAL_DBFS), rng, count=bm.CHANNELS))
    delays = rng.integers(0, bm.DELAY_MAX + 1, bm.CHANNELS)
    weights = np.full(bm.CHANNELS, UNIFORM, dtype=np.int64)
    exact, clips = periodic_beam(x, delays, weights)
    ideal = bfl.ideal_beam(x, delays, weights / 32768.0)
    floating = bfl.float_beam(x, delays, weights / 32768.0)
    power = np.mean(ideal ** 2)
    return {
        "seed": seed,
        "error_db": db(np.mean((exact - ideal) ** 2) / power),
        "float_db": db(np.mean((floating - ideal) ** 2) / power),
        "rounding_db": db(np.mean((exact - floating) ** 2) / power),
        "clips": clips,
    }


# (2) array gain

def gain_job(task):
    seed, bearing = task
    rng = np.random.default_rng(seed)
    frames = GAIN_FRAMES
    signal = bfd.band_signal(frames, bfd.dbfs_rms(SIGNAL_DBFS), rng)
    waves = bfd.plane_wave(signal, bearing)
    noise_rms = bfd.dbfs_rms(SIGNAL_DBFS) / 10 ** (GAIN_SNR_DB / 20)
    noise = bfd.band_signal(frames, noise_rms, rng, count=bfd.ELEMENTS)
    x = bfd.quantize(waves + noise)
    snr_in = np.mean(bfd.band_power(waves) / bfd.band_power(noise))

    delays, weights = bfd.steering(bearing)
    y, clips = periodic_beam(x, delays, weights)
    arrival = bfd.arrival_delays(bearing)
    reference = bfl.fft_delay(signal, arrival.max() - arrival.min() + bm.BULK)
    alpha = np.dot(y, reference) / np.dot(reference, reference)
    residual = y - alpha * reference
    snr_out = bfd.band_power(alpha * reference) / bfd.band_power(residual)
    return {"bearing": bearing, "snr_in_db": db(snr_in), "snr_out_db": db(snr_out),
            "gain_db": db(snr_out / snr_in), "clips": clips}


# (3) front-end bursts on the steered beam

def front_end(chirp):
    model = fm.FeModel()
    model.configure(chirp.replica(), REPLICA_K=chirp.coupling)
    if not model.write("CTRL", 1):
        raise RuntimeError("front end refused ENABLE")
    return model


def burst_job(seed):
    rng = np.random.default_rng(seed)
    bearing = float(rng.uniform(-BEARING_LIMIT, BEARING_LIMIT))
    scale = float(rng.uniform(-SCALE_LIMIT, SCALE_LIMIT))
    chirp = fs.Chirp(REPLICA_LENGTH)
    burst = fs.Burst(fs.DEFAULT_FORMAT, chirp, seed=seed)
    lead = (REPLICA_LENGTH + 256) * fs.DECIMATION
    extent = (burst.duration - burst.begin) * fs.INPUT_RATE * (1 + 0.01)
    tail = (2048 + 256) * fs.DECIMATION
    samples = int(lead + extent + tail)
    clean = fs.render(fs.Placement(burst, float(lead), scale), samples)

    # the burst is band-limited and padded with silence, so a circular delay is the exact one
    arrival = bfd.arrival_delays(bearing)
    waves = bfl.fft_delay(np.broadcast_to(clean, (bfd.ELEMENTS, samples)), arrival - arrival.min())

    # white noise with the in-band SNR of the front end's convention (the band is a third)
    signal_power = burst.power()
    noise_power = 3.0 * signal_power / 10 ** (BURST_SNR_DB / 10)
    level = ELEMENT_RMS / np.sqrt(signal_power + noise_power)
    noise = rng.standard_normal((bfd.ELEMENTS, samples)) * np.sqrt(noise_power) * level
    x = bfd.quantize(waves * level + noise)
    element_clips = int(np.sum(np.abs(waves * level + noise) > 32767))
    del waves, noise

    delays, weights = bfd.steering(bearing)
    taps = bm.tap_bank(delays[None, :], weights[None, :], 0xFFFF)[0]
    beam, clips = bm.beam_stream(x, taps, delays >> 8)
    del x

    total = arrival.max() - arrival.min() + bm.BULK
    truth = fs.truth_of(fs.Placement(burst, float(lead) + total, scale))
    model = front_end(chirp)
    model.run(beam)
    best = None
    for record in model.bursts:
        if record.record.format_class != 0:
            continue
        start = record.record.start / 2**16
        step = record.record.step / 2**30
        index = np.arange(truth.positions.size)
        error = float(np.max(np.abs(start + index * step - truth.positions)))
        best = error if best is None else min(best, error)
    synced = best is not None and best <= SYNC_WINDOW
    return {"seed": seed, "bearing": bearing, "scale": scale, "synced": synced, "error": best,
            "records": len(model.bursts), "beam_clips": int(clips.sum()), "element_clips": element_clips,
            "beam_rms": float(np.sqrt(np.mean(beam.astype(np.float64) ** 2)))}


def run_pool(function, tasks, jobs, name):
    results = []
    began = time.time()
    step = max(1, len(tasks) // 10)
    with Pool(jobs) as pool:
        for result in pool.imap(function, tasks, chunksize=4):
            results.append(result)
            if len(results) % step == 0 or len(results) == len(tasks):
                print(f"  {name}: {len(results)} of {len(tasks)} in {time.time() - began:.0f} s", flush=True)
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--build", default="build/bf-targets")
    parser.add_argument("--only", nargs="*", default=None, help="runs: fidelity gain bursts")
    parser.add_argument("--bursts", type=int, default=BURSTS, help="bursts of run 'bursts'")
    args = parser.parse_args()
    runs = {"fidelity", "gain", "bursts"}
    wanted = set(args.only) if args.only else runs
    if wanted - runs:
        parser.error(f"unknown run {', '.join(sorted(wanted - runs))}")

    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    bm.farrow_table()
    fm.tables()
    began = time.time()
    rows = []
    figures = {}
    failed = False

    def verdict(name, value, limit, passed, text):
        nonlocal failed
        failed |= not passed
        rows.append((name, value, limit, "PASS" if passed else "FAIL"))
        print(f"{'PASS' if passed else 'FAIL'}  {name}: {text}", flush=True)

    def report(name, value, text):
        rows.append((name, value, "reported", ""))
        print(f"      {name}: {text}", flush=True)

    if "fidelity" in wanted:
        results = run_pool(fidelity_job, [SEED_FIDELITY + k for k in range(STEERINGS)], args.jobs, "fidelity")
        errors = np.array([r["error_db"] for r in results])
        mean = db(np.mean(10 ** (errors / 10)))
        worst = float(errors.max())
        floating = db(np.mean([10 ** (r["float_db"] / 10) for r in results]))
        rounding = db(np.mean([10 ** (r["rounding_db"] / 10) for r in results]))
        clips = sum(r["clips"] for r in results)
        figures["fidelity"] = {"steerings": STEERINGS, "worst_db": worst, "mean_db": mean,
                               "worst_seed": results[int(errors.argmax())]["seed"],
                               "float_mean_db": floating, "rounding_mean_db": rounding, "clips": clips}
        verdict("fidelity, steered on its signal", f"{worst:.1f} dB", f"<= {FIDELITY_LIMIT_DB:g} dB",
                worst <= FIDELITY_LIMIT_DB and clips == 0,
                f"error against the ideal beam worst {worst:.1f} dB, mean {mean:.1f} dB over {STEERINGS} "
                f"steerings (limit {FIDELITY_LIMIT_DB:g} dB); float Farrow {floating:.1f} dB, rounding "
                f"{rounding:.1f} dB, {clips} clipped samples")

        results = run_pool(independent_job, [SEED_INDEPENDENT + k for k in range(INDEPENDENT_STEERINGS)],
                           args.jobs, "independent")
        errors = np.array([r["error_db"] for r in results])
        mean = db(np.mean(10 ** (errors / 10)))
        rounding = db(np.mean([10 ** (r["rounding_db"] / 10) for r in results]))
        figures["independent"] = {"steerings": INDEPENDENT_STEERINGS, "worst_db": float(errors.max()),
                                  "mean_db": mean, "rounding_mean_db": rounding}
        report("fidelity, independent channels, weights 1/16", f"{errors.max():.1f} dB",
               f"worst {errors.max():.1f} dB, mean {mean:.1f} dB over {INDEPENDENT_STEERINGS} steerings, "
               f"rounding {rounding:.1f} dB")

    if "gain" in wanted:
        bearings = np.linspace(-BEARING_LIMIT, BEARING_LIMIT, GAIN_BEARINGS)
        results = run_pool(gain_job, [(SEED_GAIN + k, float(b)) for k, b in enumerate(bearings)], args.jobs,
                           "gain")
        gains = np.array([r["gain_db"] for r in results])
        worst = float(gains.min())
        clips = sum(r["clips"] for r in results)
        figures["gain"] = {"bearings": bearings.tolist(), "gain_db": gains.tolist(), "worst_db": worst,
                           "mean_db": float(gains.mean()), "clips": clips}
        verdict("array gain, 16 channels", f"{worst:.2f} dB", f">= {GAIN_LIMIT_DB:g} dB",
                worst >= GAIN_LIMIT_DB and clips == 0,
                f"worst {worst:.2f} dB, mean {gains.mean():.2f} dB over {GAIN_BEARINGS} bearings in "
                f"+-{BEARING_LIMIT:g} degrees (limit {GAIN_LIMIT_DB:g} dB, ideal {db(16):.2f} dB)")

    if "bursts" in wanted:
        count = args.bursts
        results = run_pool(burst_job, [SEED_BURST + k for k in range(count)], args.jobs, "bursts")
        synced = sum(r["synced"] for r in results)
        rate = synced / count
        figures["bursts"] = {"bursts": count, "synced": synced, "rate": rate,
                             "missed": [(r["seed"], r["bearing"], r["scale"]) for r in results if not r["synced"]],
                             "beam_clips": sum(r["beam_clips"] for r in results),
                             "element_clips": sum(r["element_clips"] for r in results),
                             "records": sum(r["records"] for r in results)}
        note = "" if count == BURSTS else f", {count} bursts instead of {BURSTS}"
        verdict("bursts synced on the steered beam", f"{100 * rate:.2f}%", f">= {100 * SYNC_GOAL:g}%",
                rate >= SYNC_GOAL and count >= BURSTS,
                f"{synced} of {count} bursts synced at {BURST_SNR_DB:g} dB per element "
                f"({100 * rate:.2f}%, limit {100 * SYNC_GOAL:g}% of {BURSTS}{note})")

    print()
    print(f"{'target':48s} {'figure':>10s} {'limit':>12s}  result")
    for name, value, limit, result in rows:
        print(f"{name:48s} {value:>10s} {limit:>12s}  {result}")
    figures["elapsed_s"] = time.time() - began
    (build / "bf_targets.json").write_text(json.dumps(figures, indent=1))
    (build / "bf_targets.txt").write_text(
        "\n".join(f"{name}\t{value}\t{limit}\t{result}" for name, value, limit, result in rows) + "\n")
    print(f"report in {build}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
