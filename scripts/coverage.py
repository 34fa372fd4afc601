#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

BRANCH_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
COVER_TYPES = {"user", "covergroup"}
RECORD = re.compile(r"^C '(.*)' (\d+)$")


def stop(text):
    print(f"coverage: {text}", file=sys.stderr)
    sys.exit(1)


def read_tests(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 2 or not words[1].isdigit():
                stop(f"{path}:{number}: expected 'name seed [plusargs]'")
            # the simulator draws a seed of its own for 0, so the run could not be repeated
            if int(words[1]) == 0:
                stop(f"{path}:{number}: seed 0 is not repeatable in the coverage build")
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


def read_exclusions(path, rtl):
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split(None, 2)
            if len(words) < 3:
                stop(f"{path}:{number}: expected 'file line-or-range reason'")
            source, span, reason = words
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
            if not match:
                stop(f"{path}:{number}: '{span}' is not a line or a range")
            first = int(match.group(1))
            last = int(match.group(2) or first)
            if last < first:
                stop(f"{path}:{number}: range {span} runs backwards")
            source = os.path.normpath(source)
            if not source.startswith(rtl + os.sep) or not os.path.isfile(source):
                stop(f"{path}:{number}: {source} is no RTL file")
            exclusions.append((source, first, last, reason.strip(), number))
    return exclusions


def build(args, build_dir):
    simulator = os.path.join(build_dir, "obj", "sim")
    if args.reuse_build:
        if not os.access(simulator, os.X_OK):
            stop(f"no earlier build in {build_dir}")
        return simulator
    shutil.rmtree(os.path.join(build_dir, "obj"), ignore_errors=True)
    command = [
        "verilator", "--binary", "--timing", "--assert",
        "--coverage-line", "--coverage-user",
        "--x-initial", "unique",
        "--timescale", args.timescale,
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--top-module", args.top,
        "-F", args.filelist,
        "--Mdir", os.path.join(build_dir, "obj"),
        "-o", "sim",
        "-j", str(args.jobs), "--build-jobs", str(args.jobs),
    ]
    command += args.extra.split()
    log_path = os.path.join(build_dir, "build.log")
    print(f"building {args.top} with coverage, log {log_path}", flush=True)
    with open(log_path, "w") as log:
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
    if result.returncode != 0 or not os.access(simulator, os.X_OK):
        with open(log_path, errors="replace") as log:
            sys.stderr.write("".join(log.readlines()[-30:]))
        stop(f"build failed with exit {result.returncode}")
    return simulator


def run_test(test, simulator, build_dir, timeout, prepare=""):
    name, seed, plusargs = test
    folder = os.path.join(build_dir, "tests", f"{name}_{seed}")
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    data = os.path.join(folder, "coverage.dat")
    start = time.time()

    # inputs of the test, written into its folder before it runs
    if prepare:
        command = prepare.format(name=name, seed=seed, folder=folder)
        prepare_log = os.path.join(folder, "prepare.log")
        with open(prepare_log, "w") as log:
            try:
                code = subprocess.run(shlex.split(command), stdout=log, stderr=subprocess.STDOUT,
                                      timeout=timeout).returncode
            except subprocess.TimeoutExpired:
                code = "timeout"
        if code != 0:
            return name, seed, False, f"prepare {code}", time.time() - start, prepare_log, data

    command = [
        os.path.abspath(simulator),
        f"+TEST={name}",
        f"+verilator+seed+{seed}",
        "+verilator+rand+reset+2",
        "+verilator+coverage+file+coverage.dat",
    ] + plusargs
    log_path = os.path.join(folder, "sim.log")
    with open(log_path, "w") as log:
        try:
            code = subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    with open(log_path, errors="replace") as log:
        text = log.read()
    passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    if code == 0 and not passed:
        code = "no pass line"
    if passed and not os.path.isfile(data):
        passed, code = False, "no coverage data"
    return name, seed, passed, code, time.time() - start, log_path, data


def parse_points(path, root):
    points = {}
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = RECORD.match(line)
            if not match:
                stop(f"{path}:{number}: unread line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            if "f" not in fields or "t" not in fields:
                stop(f"{path}:{number}: point without file or type")
            source = fields["f"]
            if os.path.isabs(source):
                source = os.path.relpath(source, root)
            source = os.path.normpath(source)
            kind = fields["t"]
            if kind in COVER_TYPES:
                key = (kind, fields.get("h", ""), source, fields.get("l", ""))
            else:
                key = (kind, source, fields.get("l", ""), fields.get("n", ""),
                       fields.get("o", ""), fields.get("S", ""))
            # instances of one module add up to the module's own source lines
            points[key] = points.get(key, 0) + int(match.group(2))
    return points


def line_set(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def unit_of(source, rtl):
    parts = os.path.relpath(source, rtl).split(os.sep)
    return parts[0] if len(parts) > 1 else rtl


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description="line, branch and cover point coverage of the RTL")
    parser.add_argument("--list", required=True, help="test list: name seed [plusargs]")
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--exclusions", required=True, help="file, line or range, reason")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test")
    parser.add_argument("--known", default="", help="known issues list, as for the test target")
    parser.add_argument("--timescale", default="1ps/1ps")
    parser.add_argument("--extra", default="", help="further words for the coverage build")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--only", default="", help="comma-separated test names")
    parser.add_argument("--reuse-build", action="store_true")
    parser.add_argument("--prepare", default="",
                        help="command run before each test, with {name}, {seed} and {folder}")
    parser.add_argument("--report-only", action="store_true", help="report without failing on the goal")
    args = parser.parse_args()

    root = os.getcwd()
    rtl = os.path.normpath(args.rtl)
    for tool in ("verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            stop(f"{tool} is not on PATH")
    for path in (args.list, args.filelist, args.exclusions):
        if not os.path.isfile(path):
            stop(f"missing {path}")

    tests = read_tests(args.list)
    if args.only:
        wanted = set(args.only.split(","))
        unknown = wanted - {test[0] for test in tests}
        if unknown:
            stop("not in the test list: " + ", ".join(sorted(unknown)))
        tests = [test for test in tests if test[0] in wanted]
    if not tests:
        stop("no test to run")
    known = read_known(args.known)
    exclusions = read_exclusions(args.exclusions, rtl)

    build_dir = os.path.abspath(args.build)
    os.makedirs(build_dir, exist_ok=True)
    simulator = build(args, build_dir)

    # tests
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_test, test, simulator, build_dir, args.timeout, args.prepare)
                   for test in tests]
        for future in futures:
            name, seed, passed, code, elapsed, log_path, data = future.result()
            state = "pass" if passed else ("known" if name in known else "FAIL")
            print(f"{state:5} {name} seed {seed} ({elapsed:.0f} s)"
                  + ("" if passed else f" exit {code}, log {log_path}"), flush=True)
            results.append((name, passed, data))
    failed = [name for name, passed, _ in results if not passed and name not in known]
    data_files = [data for _, passed, data in results if passed]
    if not data_files:
        stop("no test passed, so there is no coverage to merge")

    # merge
    merged = os.path.join(build_dir, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    merge = subprocess.run(["verilator_coverage", "--write", merged] + data_files,
                           capture_output=True, text=True)
    if merge.returncode != 0 or not os.path.isfile(merged):
        sys.stderr.write(merge.stdout + merge.stderr)
        stop("merge failed")
    annotated = os.path.join(build_dir, "annotated")
    shutil.rmtree(annotated, ignore_errors=True)
    annotate = subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged],
                              capture_output=True, text=True, cwd=root)
    if annotate.returncode != 0:
        sys.stderr.write(annotate.stdout + annotate.stderr)
        stop("annotation failed")

    points = parse_points(merged, root)

    # lines and branch arms of the rtl
    line_hits = {}
    arms = {}
    covers = {}
    for key, count in points.items():
        kind = key[0]
        if kind in COVER_TYPES:
            covers[key] = count
            continue
        if kind not in ("line", "branch"):
            continue
        _, source, line, column, arm, span = key
        if not source.startswith(rtl + os.sep):
            continue
        # an else without a body carries no lines of its own
        for number in line_set(span):
            line_hits[(source, number)] = max(line_hits.get((source, number), 0), count)
        if kind == "branch" or arm in BRANCH_ARMS:
            arms[(source, int(line), column, arm)] = count

    if not line_hits:
        stop(f"no line of {rtl}/ in the coverage data")

    # exclusions
    used = set()
    excluded_lines = set()
    for source, first, last, reason, number in exclusions:
        for line in range(first, last + 1):
            if (source, line) in line_hits:
                excluded_lines.add((source, line))
                used.add(number)
            if line_hits.get((source, line), 0) > 0:
                print(f"note: excluded line {source}:{line} is covered")
    for source, first, last, reason, number in exclusions:
        if number not in used:
            print(f"note: exclusion at {args.exclusions}:{number} ({source} {first}-{last}) matches no point")

    table = {}
    missed = []
    for (source, line), count in sorted(line_hits.items()):
        if (source, line) in excluded_lines:
            continue
        row = table.setdefault(unit_of(source, rtl), [0, 0, 0, 0])
        row[0] += 1
        row[1] += count > 0
        if count == 0:
            missed.append(f"line {source}:{line}")
    for (source, line, column, arm), count in sorted(arms.items()):
        if (source, line) in excluded_lines:
            continue
        row = table.setdefault(unit_of(source, rtl), [0, 0, 0, 0])
        row[2] += 1
        row[3] += count > 0
        if count == 0:
            missed.append(f"branch {source}:{line} {arm} (column {column})")

    # report
    report = []
    report.append(f"tests {len(results)}, passed {sum(1 for _, passed, _ in results if passed)}, "
                  f"failed {len(results) - len(data_files)}")
    report.append(f"exclusions {len(exclusions)} ({len(excluded_lines)} lines)")
    report.append("")
    report.append(f"{'unit':12} {'lines':>7} {'hit':>7} {'line %':>7} {'branches':>9} {'hit':>7} {'branch %':>8}")
    total = [0, 0, 0, 0]
    short = []
    for unit in sorted(table):
        lines, lines_hit, branches, branches_hit = table[unit]
        total = [a + b for a, b in zip(total, table[unit])]
        report.append(f"{unit:12} {lines:7} {lines_hit:7} {percent(lines_hit, lines):7.1f} "
                      f"{branches:9} {branches_hit:7} {percent(branches_hit, branches):8.1f}")
        if percent(lines_hit, lines) < args.goal:
            short.append(f"{unit} lines")
        if branches and percent(branches_hit, branches) < args.goal:
            short.append(f"{unit} branches")
    report.append(f"{'total':12} {total[0]:7} {total[1]:7} {percent(total[1], total[0]):7.1f} "
                  f"{total[2]:9} {total[3]:7} {percent(total[3], total[2]):8.1f}")
    if percent(total[1], total[0]) < args.goal:
        short.append("total lines")
    if percent(total[3], total[2]) < args.goal:
        short.append("total branches")

    covers_hit = sum(1 for count in covers.values() if count > 0)
    groups = {}
    for (kind, name, source, line), count in sorted(covers.items()):
        group = name.rsplit(".", 1)[0] if kind == "covergroup" else name
        row = groups.setdefault((kind, group, source), [0, 0, line])
        row[0] += 1
        row[1] += count > 0
        row[2] = min(row[2], line, key=int)
        if count == 0:
            missed.append(f"{kind} {name} ({source}:{line})")
    report.append("")
    report.append(f"cover points {len(covers)}, hit {covers_hit}")
    for (kind, group, source), (bins, hit, line) in sorted(groups.items()):
        if hit < bins:
            report.append(f"  {kind} {group} ({source}:{line}): {hit} of {bins} hit")

    text = "\n".join(report)
    print(text)
    with open(os.path.join(build_dir, "coverage.txt"), "w") as handle:
        handle.write(text + "\n")
    with open(os.path.join(build_dir, "missed.txt"), "w") as handle:
        handle.write("\n".join(missed) + "\n")
    print(f"missed lines and branches: {os.path.join(build_dir, 'missed.txt')}, annotated sources: {annotated}")

    if failed:
        stop("failing tests: " + ", ".join(failed))

    problems = []
    if short:
        problems.append(f"below {args.goal:g}%: " + ", ".join(short))
    if not covers:
        problems.append("no cover points in the coverage data")
    elif covers_hit < len(covers):
        problems.append(f"{len(covers) - covers_hit} cover points never hit")
    for problem in problems:
        print(f"coverage: {problem}")
    if problems and not args.report_only:
        sys.exit(1)


if __name__ == "__main__":
    main()
