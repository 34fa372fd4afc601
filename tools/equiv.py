#!/usr/bin/env python3
"""Equivalence proofs of the netlists, one eqcheck job each: the RTL reference against the
synthesized netlist, then each routed unit against its module of that netlist."""
import argparse
import json
import os
import shutil
import subprocess
import sys
import time

UNIT = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "scripts", "netlist_unit.py")


def write_job(path, top, golden, args, reference):
    libraries = ", ".join(f"'{library}'" for library in args.lib)
    lines = [
        "input_paths:",
        f"  - {golden}",
        "  - ['in/net.v'" + (", 'in/ref.v.boxes']" if reference else "]"),
        f"verilog_design1_top: '{top}'",
        f"verilog_design2_top: '{top}'",
        f"liberty_files: [{libraries}]",
        "clock: ['clk']",
        f"budget_wall_s: {args.budget}",
        f"threads: {args.threads}",
        "report_json: report.json",
        "log_file: eqcheck.log",
    ]
    if reference:
        reset, _, level = args.reset.partition("=")
        # an x of the RTL is a free value that the netlist must match whatever it is, and registers
        # that kept their place are paired through the hints, so only moved ones are searched
        lines += ["mode: replace", "golden_x: free", "coarse_cells: true", "search: moved",
                  f"reset: {{{reset}: {level}}}", f"reset_cycles: {args.reset_cycles}"]
        if args.hints:
            lines.append("hints: ['in/hints']")
    else:
        # layout adds and sizes gates but keeps every register
        lines.append("registers: paired")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def prove(name, top, golden, netlist, args, reference):
    # the checker refuses inputs in its working folder and paths through links
    work = os.path.realpath(os.path.join(args.out, name))
    shutil.rmtree(work, ignore_errors=True)
    inputs = os.path.join(work, "in")
    os.makedirs(inputs)
    shutil.copy(netlist, os.path.join(inputs, "net.v"))
    if reference:
        shutil.copy(golden, os.path.join(inputs, "ref.v"))
        shutil.copy(golden + ".boxes", os.path.join(inputs, "ref.v.boxes"))
        if args.hints:
            shutil.copytree(args.hints, os.path.join(inputs, "hints"))
        paths = "['in/ref.v', 'in/ref.v.boxes']"
    else:
        shutil.copy(golden, os.path.join(inputs, "golden.v"))
        paths = "['in/golden.v']"
    write_job(os.path.join(work, "job.yaml"), top, paths, args, reference)

    start = time.time()
    with open(os.path.join(work, "run.log"), "w") as log:
        code = subprocess.run([args.checker, "--config", "job.yaml"], cwd=work, stdout=log,
                              stderr=subprocess.STDOUT).returncode
    seconds = time.time() - start
    shutil.rmtree(os.path.join(inputs, "hints"), ignore_errors=True)

    try:
        with open(os.path.join(work, "report.json")) as handle:
            report = json.load(handle)
        verdict = report["verdict"]
        compared = report["comparison"]["compare_points_compared"]
    except (OSError, ValueError, KeyError) as error:
        verdict, compared = f"no report ({error})", "-"
    passed = code == 0 and verdict == "EQUIVALENT"
    return passed, (f"{name} {'proved' if passed else 'FAILED'}: exit {code}, {verdict}, "
                    f"{compared} points, {seconds:.0f} s")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--checker", default="eqcheck")
    parser.add_argument("--ref", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--hints", default="")
    parser.add_argument("--reset", default="rst_n=0", help="reset input and its active level")
    parser.add_argument("--reset-cycles", type=int, default=2)
    parser.add_argument("--synth", required=True, help="synthesized netlist of the whole design")
    parser.add_argument("--routed", action="append", default=[], help="UNIT=PATH of a routed unit netlist")
    parser.add_argument("--skip-synth", action="store_true", help="routed units only")
    parser.add_argument("--out", required=True)
    parser.add_argument("--threads", type=int, default=4)
    parser.add_argument("--budget", type=int, default=3600)
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    results = []

    def record(passed, line):
        print(line, flush=True)
        results.append((passed, line))

    if not os.path.isfile(args.synth):
        record(False, f"synthesized FAILED: no netlist {args.synth}")
    elif args.skip_synth:
        record(False, "synthesized FAILED: not run, so no routed unit is proved against the RTL")
    else:
        record(*prove("synthesized", args.top, args.ref, args.synth, args, True))

    for pair in args.routed:
        unit, _, path = pair.partition("=")
        name = f"routed_{unit}"
        if not os.path.isfile(path):
            record(False, f"{name} FAILED: no netlist {path}")
            continue
        golden = os.path.join(args.out, f"{unit}.v")
        split = subprocess.run([sys.executable, UNIT, "--netlist", args.synth, "--module", unit,
                                "--out", golden], capture_output=True, text=True)
        if split.returncode != 0:
            record(False, f"{name} FAILED: {split.stderr.strip()}")
            continue
        record(*prove(name, unit, golden, path, args, False))

    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        for _, line in results:
            handle.write(line + "\n")
    failed = sum(1 for passed, _ in results if not passed)
    print(f"{len(results) - failed} proved, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
