#!/usr/bin/env python3
import argparse
import fnmatch
import glob
import importlib.util
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", "..", ".."))

# the block's own table and configurations, with the proof steps of the HARQ rows
spec = importlib.util.spec_from_file_location("prove_rows", os.path.join(ROOT, "dv", "mutants", "eqy", "prove.py"))
prove_rows = importlib.util.module_from_spec(spec)
spec.loader.exec_module(prove_rows)
prove_rows.TABLE = os.path.join(ROOT, "dv", "fe", "mutants", "mutants.tsv")
prove_rows.HERE = HERE


# Unmatched names may be patterns with *, as eqy takes them, so each is matched against every
# name of a partition rather than looked up as it is written.
def unpinned_partitions(config, work):
    pins = {}
    strategy = None
    unmatched = []
    for line in config.splitlines():
        words = line.split()
        if line.startswith("[strategy"):
            strategy = words[1].rstrip("]")
        elif line.startswith("["):
            strategy = None
        elif words and words[0] == "pin" and strategy:
            pins[words[1]] = strategy
        elif words and words[0] in ("gold-nomatch", "gate-nomatch"):
            unmatched.append(words[1])
    with open(os.path.join(work, "partition.list")) as handle:
        partitions = {line.split()[1] for line in handle if line.strip()}
    problems = [f"pinned partition {name} does not exist" for name in pins if name not in partitions]
    held = {}
    for name in sorted(partitions):
        with open(os.path.join(work, "partitions", name + ".il")) as handle:
            names = set(re.findall(r"\\(\S+)", handle.read()))
        found = sorted({pattern for pattern in unmatched
                        if any(fnmatch.fnmatchcase(signal, pattern) for signal in names)})
        if found:
            held[name] = found
            if name not in pins:
                problems.append(f"partition {name} holds unmatched {', '.join(found)} but is not pinned")
    if unmatched and not held:
        problems.append("no partition holds an unmatched name, so the names were not read")
    return pins, partitions, problems


def check_pins(config, work):
    pins, partitions, problems = unpinned_partitions(config, work)
    for name in sorted(pins):
        if name not in partitions:
            continue
        status_path = os.path.join(work, "strategies", name, pins[name], "status")
        status = open(status_path).read().split()[0] if os.path.exists(status_path) else "missing"
        if status != "PASS":
            problems.append(f"partition {name}: {pins[name]} status {status}")
    return problems


# the pin check alone, on the partitions of eqy's setup step, without the proofs
def check_pin_list(row_id, build, source=None):
    row = prove_rows.read_row(row_id)
    folder = os.path.abspath(os.path.join(build, row_id + "-pins"))
    if os.path.exists(folder):
        shutil.rmtree(folder)
    gate = os.path.join(folder, "rtl")
    shutil.copytree(os.path.join(ROOT, "rtl"), gate)
    prove_rows.apply_fault(row, gate)
    source = source or os.path.join(HERE, row_id, "equiv.eqy")
    with open(source) as handle:
        text = handle.read().format(gold=os.path.join(ROOT, "rtl"), gate=gate, eqy=HERE)
    config = os.path.join(folder, "equiv.eqy")
    with open(config, "w") as handle:
        handle.write(text)
    work = os.path.join(folder, "work")
    result = subprocess.run(["eqy", "-f", "-m", "-d", work, config], cwd=folder, capture_output=True, text=True)
    with open(os.path.join(folder, "eqy.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    if result.returncode != 0 or not os.path.exists(os.path.join(work, "partition.list")):
        return ["eqy setup failed, log " + os.path.join(folder, "eqy.log")]
    pins, partitions, problems = unpinned_partitions(text, work)
    print(f"{row_id} {os.path.basename(os.path.dirname(source))}/{os.path.basename(source)}: "
          f"{len(partitions)} partitions, {len(pins)} pinned", flush=True)
    return problems


def run_eqy(config, folder, jobs, timeout):
    work = os.path.join(folder, "work")
    command = ["eqy", "-f", "-j", str(jobs), "-d", work, config]
    try:
        result = subprocess.run(command, cwd=folder, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timeout"
    except FileNotFoundError:
        return "tool missing"
    log = os.path.join(folder, "eqy.log")
    with open(log, "w") as handle:
        handle.write(result.stdout + result.stderr)
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        with open(config) as handle:
            problems = check_pins(handle.read(), work)
        with open(log, "a") as handle:
            handle.writelines(problem + "\n" for problem in problems)
        return "not proved" if problems else "equivalent"
    if "Failed to prove equivalence" in result.stdout:
        return "not proved"
    return "error"


# a SymbiYosys proof passes only on a finished proof, never on a bounded check
def run_sby(config, folder, timeout):
    work = os.path.join(folder, "work")
    command = ["sby", "-f", "-d", work, config]
    try:
        result = subprocess.run(command, cwd=folder, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timeout"
    except FileNotFoundError:
        return "tool missing"
    with open(os.path.join(folder, "sby.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    status_path = os.path.join(work, "status")
    status = open(status_path).read().split() if os.path.exists(status_path) else ["missing"]
    if result.returncode == 0 and status[0] == "PASS" and "successful proof" in result.stdout:
        return "equivalent"
    if status[0] in ("FAIL", "UNKNOWN"):
        return "not proved"
    return "error"


# Every eqy and SymbiYosys configuration of the row runs against the same faulty copy, and
# the row is equivalent only when each of them proves.
def prove(row_id, build, jobs, timeout):
    row = prove_rows.read_row(row_id)
    folder = os.path.abspath(os.path.join(build, row_id))
    if os.path.exists(folder):
        shutil.rmtree(folder)
    gate = os.path.join(folder, "rtl")
    shutil.copytree(os.path.join(ROOT, "rtl"), gate)
    prove_rows.apply_fault(row, gate)

    configs = sorted(glob.glob(os.path.join(HERE, row_id, "*.eqy")))
    configs += sorted(glob.glob(os.path.join(HERE, row_id, "*.sby")))
    if not configs:
        return "no configuration"
    verdicts = []
    for source in configs:
        name, kind = os.path.splitext(os.path.basename(source))
        part = os.path.join(folder, name)
        os.makedirs(part)
        with open(source) as handle:
            text = handle.read().format(gold=os.path.join(ROOT, "rtl"), gate=gate, eqy=HERE)
        config = os.path.join(part, name + kind)
        with open(config, "w") as handle:
            handle.write(text)
        if kind == ".eqy":
            verdict = run_eqy(config, part, jobs, timeout)
        else:
            verdict = run_sby(config, part, timeout)
        log = os.path.join(part, "eqy.log" if kind == ".eqy" else "sby.log")
        print(f"{row_id} {name}{kind} {verdict}, log {log}", flush=True)
        verdicts.append(verdict)
    failed = [verdict for verdict in verdicts if verdict != "equivalent"]
    return failed[0] if failed else "equivalent"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "eqy-fe"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    # the property directed proofs of F05 take about an hour on two jobs
    parser.add_argument("--timeout", type=int, default=10800)
    parser.add_argument("--pins-only", action="store_true",
                        help="check only that every partition holding an unmatched name is pinned")
    parser.add_argument("--config", help="configuration to check instead of the row's own, with --pins-only")
    args = parser.parse_args()
    failed = 0
    if args.pins_only:
        for row_id in args.ids:
            problems = check_pin_list(row_id, args.build, args.config)
            for problem in problems:
                print(f"{row_id} {problem}", flush=True)
            print(f"{row_id} pins {'not covered' if problems else 'cover every unmatched name'}", flush=True)
            failed += bool(problems)
        sys.exit(1 if failed else 0)
    for row_id in args.ids:
        verdict = prove(row_id, args.build, args.jobs, args.timeout)
        print(f"{row_id} {verdict}", flush=True)
        failed += verdict != "equivalent"
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
