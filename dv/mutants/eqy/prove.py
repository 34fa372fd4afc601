#!/usr/bin/env python3
import argparse
import csv
import os
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
HERE = os.path.dirname(os.path.abspath(__file__))


def read_row(row_id):
    with open(TABLE) as handle:
        rows = csv.DictReader(filter(lambda line: not line.startswith("#"), handle), delimiter="\t")
        for row in rows:
            if row["id"] == row_id:
                return row
    sys.exit(f"{row_id}: no such row")


# the row's line is found by its text, nearest to the recorded number, as in the mutant runner
def apply_fault(row, rtl):
    path = os.path.join(rtl, os.path.relpath(row["file"], "rtl"))
    with open(path) as handle:
        lines = handle.readlines()
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        sys.exit(f"{row['id']}: line gone")
    index = min(matches, key=lambda match: abs(match + 1 - int(row["line"])))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)


# every partition that holds an unmatched register must have taken the sequential strategy it is pinned to
def check_pins(config, work):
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
    for name in sorted(partitions):
        with open(os.path.join(work, "partitions", name + ".il")) as handle:
            netlist = handle.read()
        if any(f"\\{signal} " in netlist or f"\\{signal}\n" in netlist for signal in unmatched):
            if name not in pins:
                problems.append(f"partition {name} holds an unmatched register but is not pinned")
                continue
        if name in pins:
            status_path = os.path.join(work, "strategies", name, pins[name], "status")
            status = open(status_path).read().split()[0] if os.path.exists(status_path) else "missing"
            if status != "PASS":
                problems.append(f"partition {name}: {pins[name]} status {status}")
    return problems


def prove(row_id, build, jobs, timeout):
    row = read_row(row_id)
    folder = os.path.abspath(os.path.join(build, row_id))
    if os.path.exists(folder):
        shutil.rmtree(folder)
    gate = os.path.join(folder, "rtl")
    shutil.copytree(os.path.join(ROOT, "rtl"), gate)
    apply_fault(row, gate)

    with open(os.path.join(HERE, row_id, "equiv.eqy")) as handle:
        config = handle.read()
    config = config.format(gold=os.path.join(ROOT, "rtl"), gate=gate, eqy=HERE)
    config_path = os.path.join(folder, "equiv.eqy")
    with open(config_path, "w") as handle:
        handle.write(config)

    command = ["eqy", "-f", "-j", str(jobs), "-d", os.path.join(folder, "work"), config_path]
    try:
        result = subprocess.run(command, cwd=folder, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timeout"
    except FileNotFoundError:
        return "tool missing"
    with open(os.path.join(folder, "eqy.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        problems = check_pins(config, os.path.join(folder, "work"))
        with open(os.path.join(folder, "eqy.log"), "a") as handle:
            handle.writelines(problem + "\n" for problem in problems)
        return "not proved" if problems else "equivalent"
    if "Failed to prove equivalence" in result.stdout:
        return "not proved"
    return "error"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "eqy"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    failed = 0
    for row_id in args.ids:
        verdict = prove(row_id, args.build, args.jobs, args.timeout)
        print(f"{row_id} {verdict}, log {os.path.join(args.build, row_id, 'eqy.log')}", flush=True)
        failed += verdict != "equivalent"
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
