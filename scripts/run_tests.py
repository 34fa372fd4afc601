#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time

CASES = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "dv", "tests", "cases")


def read_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 2 or not words[1].isdigit():
                sys.exit(f"{path}:{number}: expected 'name seed [plusargs]'")
            tests.append((words[0], int(words[1]), words[2:]))
    return tests


def read_known(path):
    known = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def run_one(test, args):
    name, seed, plusargs = test
    folder = os.path.join(args.build, f"{name}_{seed}")
    os.makedirs(folder, exist_ok=True)
    command = args.sim_cmd.format(
        filelist=os.path.abspath(args.filelist),
        top=args.top,
        seed=seed,
        plusargs=" ".join([f"+TEST={name}", f"+CASES={CASES}"] + plusargs),
        extra=args.extra,
    )
    log_path = os.path.join(folder, "sim.log")
    start = time.time()
    if args.prepare:
        prepare = args.prepare.format(name=name, seed=seed, folder=os.path.abspath(folder))
        prepare_log = os.path.join(folder, "prepare.log")
        with open(prepare_log, "w") as log:
            try:
                code = subprocess.run(shlex.split(prepare), stdout=log, stderr=subprocess.STDOUT,
                                      timeout=args.timeout).returncode
            except subprocess.TimeoutExpired:
                code = "timeout"
        if code != 0:
            return name, seed, False, f"prepare {code}", time.time() - start, prepare_log
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(
                shlex.split(command),
                cwd=folder,
                stdout=log,
                stderr=subprocess.STDOUT,
                timeout=args.timeout,
            )
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    elapsed = time.time() - start
    with open(log_path, errors="replace") as log:
        text = log.read()
    passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    if code == 0 and not passed:
        code = "no pass line"
    return name, seed, passed, code, elapsed, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--known", default="")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--sim-cmd", required=True)
    parser.add_argument("--extra", default="")
    parser.add_argument("--only", default="")
    parser.add_argument("--prepare", default="",
                        help="command run before each simulation, with {name}, {seed} and {folder}")
    args = parser.parse_args()

    tests = read_list(args.list)
    if args.only:
        tests = [test for test in tests if test[0] in args.only.split(",")]
    if not tests:
        sys.exit("no test to run")
    known = read_known(args.known)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for result in pool.map(lambda test: run_one(test, args), tests):
            name, seed, passed, code, elapsed, log_path = result
            state = "pass" if passed else ("known" if name in known else "FAIL")
            print(f"{state:5} {name} seed {seed} ({elapsed:.0f} s)"
                  + ("" if passed else f" exit {code}, log {log_path}"), flush=True)
            results.append((name, passed))

    failed = [name for name, passed in results if not passed and name not in known]
    known_failed = [name for name, passed in results if not passed and name in known]
    known_passed = [name for name, passed in results if passed and name in known]
    for name in known_failed:
        print(f"known issue, still failing: {name}: {known[name]}")
    for name in known_passed:
        print(f"known issue now passes: {name}")
    passed_count = sum(1 for _, passed in results if passed)
    print(f"{passed_count} passed, {len(failed)} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
