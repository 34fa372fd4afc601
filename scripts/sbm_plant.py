#!/usr/bin/env python3
"""Deliberate test bugs planted in a copy of the manager's RTL, each run against the whole
manager test list. A planted bug must fail at least one test."""
import argparse
import os
import re
import shutil
import subprocess
import sys

TEST_LIST = "dv/tests/sbm.list"
FILELIST = "dv/unit/sbm/tb_sbm.f"
TOP = "tb_sbm"

# deliberate test bugs, applied to a copy and never to the product: file, line as it
# stands, line as planted, what the bug does
PLANTS = {
    "age_early": (
        "rtl/sbm/enm_sbm_pool.sv",
        "reached_q[b] <= alloc_q[b] && (LifetimeW'(age_q[b]) >= lifetime);",
        "reached_q[b] <= alloc_q[b] && (LifetimeW'(age_q[b]) + LifetimeW'(tick) >= lifetime);",
        "the age comparison counts the tick of its own cycle, so a buffer reaches its lifetime "
        "one cycle early",
    ),
    "age_alloc_tick": (
        "rtl/sbm/enm_sbm_pool.sv",
        "age_q[cmd.buf_id] <= '0;",
        "age_q[cmd.buf_id] <= AgeW'(tick);",
        "a tick in the cycle of the allocating decision is counted in the new age",
    ),
}


def plant(name, folder):
    path, old, new, _ = PLANTS[name]
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for item in ("rtl", "dv", "scripts"):
        shutil.copytree(item, os.path.join(folder, item))
    target = os.path.join(folder, path)
    with open(target) as handle:
        lines = handle.readlines()
    matches = [index for index, text in enumerate(lines) if text.strip() == old]
    if len(matches) != 1:
        return f"{len(matches)} lines of {path} read '{old}'"
    index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)
    return None


def run(name, args):
    folder = os.path.abspath(os.path.join(args.build, name))
    problem = plant(name, folder)
    if problem:
        return False, [problem]
    command = [
        sys.executable, "scripts/run_tests.py", "--list", TEST_LIST, "--filelist", FILELIST,
        "--top", TOP, "--build", os.path.join(folder, "sim"), "--jobs", str(args.jobs),
        "--timeout", str(args.timeout), "--sim-cmd", args.sim_cmd,
    ]
    if args.only:
        command += ["--only", args.only]
    result = subprocess.run(command, cwd=folder, capture_output=True, text=True)
    caught = []
    notes = []
    for line in result.stdout.splitlines():
        if not line.startswith("FAIL"):
            continue
        found = re.match(r"FAIL\s+(\S+) seed (\d+) \(.*\) exit (.+), log (\S+)$", line)
        if not found:
            notes.append(f"unparsed line of the test runner: {line}")
            continue
        test, seed, code, log = found.groups()
        with open(log, errors="replace") as handle:
            text = handle.read()
        # a wall-clock time-out or a run that never reached its verdict is no catch
        if code == "timeout":
            notes.append(f"{test} seed {seed}: wall-clock time-out")
        elif "TEST FAILED" in text:
            caught.append(f"{test} seed {seed}")
        else:
            notes.append(f"{test} seed {seed}: no verdict (exit {code})")
    if not re.search(r"^\d+ passed, \d+ failed$", result.stdout, re.MULTILINE):
        notes.append("the test runner gave no summary: " + (result.stderr.strip() or result.stdout.strip()))
    return bool(caught) and not notes, caught + notes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim-cmd", required=True)
    parser.add_argument("--build", default="build/sbm-plant")
    parser.add_argument("--plants", default=",".join(PLANTS))
    parser.add_argument("--only", default="", help="tests of the list to run, comma separated")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    failed = 0
    for name in args.plants.split(","):
        if name not in PLANTS:
            sys.exit(f"no planted bug named {name}")
        caught, lines = run(name, args)
        print(f"{name}: {PLANTS[name][3]}")
        print(f"  {'caught' if caught else 'NOT CAUGHT'}: " + ("; ".join(lines) or "every test passed"))
        failed += not caught
    print(f"{len(args.plants.split(',')) - failed} caught, {failed} not caught")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
