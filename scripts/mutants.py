#!/usr/bin/env python3
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "seed", "ci"]
UNITS = ["ingest", "sbm", "viterbi", "list", "feedback", "transmit", "control"]
COUNT = 30
SEED = "enamel-harq-mutants"

# fault operators, tried in this order on a drawn line; the first that applies is taken
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " ~^ "),
    ("!", ""),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b\w*(state|valid|ready|busy|start|done|lock|pending|admit|last|first|"
    r"hazard|stall|grant|gnt|req|en|full|empty|count|owner|alloc|free)\w*\b"
)
SKIP = re.compile(
    r"^\s*(//|import|localparam|parameter|logic|input|output|module|endmodule|"
    r"typedef|assert|assume|cover|property|end|begin|`)"
)


def candidate_lines(unit):
    folder = os.path.join("rtl", unit)
    lines = []
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        path = os.path.join(folder, name)
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                body = text.split("//", 1)[0]
                if SKIP.match(body) or not body.strip():
                    continue
                if not any(old in body for old, _ in OPERATORS):
                    continue
                if "<=" in body and not re.search(r"(if|assign|\?|==|&&|\|\|)", body):
                    plain = body.replace("<=", "", 1)
                    if not any(old in plain for old, _ in OPERATORS):
                        continue
                kind = "control" if CONTROL_WORDS.search(body) else "data"
                lines.append((path, number, text.rstrip("\n"), kind))
    return lines


def apply_operator(text):
    code, sep, comment = text.partition("//")
    for old, new in OPERATORS:
        start = 0
        if old == "!" or old == "~":
            match = re.search(r"[!~](?!=)", code)
            if match and match.group(0) == old:
                return code[: match.start()] + code[match.end():] + sep + comment
            continue
        index = code.find(old, start)
        if index >= 0:
            if old in (" < ",) and "<=" in code[index: index + 3]:
                continue
            return code[:index] + new + code[index + len(old):] + sep + comment
    return None


def shuffled(items):
    source = f"build/mutants/random_source"
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((SEED * 4096).encode())
    text = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(
        ["shuf", f"--random-source={source}"], input=text, capture_output=True, text=True, check=True
    )
    return [items[int(line)] for line in result.stdout.split()]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        rows = [row for row in csv.DictReader(filter(lambda line: not line.startswith("#"), handle),
                                              delimiter="\t")]
    return rows


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.write("# deliberate test bugs: each row is applied to a copy of the RTL, never to the product\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    wanted = COUNT - len(rows)
    if wanted <= 0:
        print("table is full")
        return
    pool = {"control": [], "data": []}
    for unit in UNITS:
        for path, number, text, kind in candidate_lines(unit):
            if (path, str(number)) not in taken:
                pool[kind].append((unit, path, number, text, kind))
    control_have = sum(1 for row in rows if row["kind"] == "control")
    control_want = max(0, COUNT // 2 - control_have)
    picks = []
    for kind, want in (("control", control_want), ("data", wanted - control_want)):
        per_unit = {}
        for item in shuffled(pool[kind]):
            if len([pick for pick in picks if pick[4] == kind]) >= want:
                break
            unit = item[0]
            if per_unit.get(unit, 0) >= (want + len(UNITS) - 1) // len(UNITS) + 1:
                continue
            if apply_operator(item[3]) is None:
                continue
            per_unit[unit] = per_unit.get(unit, 0) + 1
            picks.append(item)
    next_id = len(rows) + 1
    for unit, path, number, text, kind in picks:
        rows.append({
            "id": f"M{next_id:02d}", "unit": unit, "file": path, "line": str(number), "kind": kind,
            "old": text.strip(), "new": apply_operator(text).strip(), "test": args.test, "seed": "1",
            "ci": "no",
        })
        next_id += 1
    write_table(rows)
    print(f"drew {len(picks)} rows into {TABLE}")


def mutate_copy(row, folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for item in ("rtl", "dv", "scripts"):
        shutil.copytree(item, os.path.join(folder, item))
    path = os.path.join(folder, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if lines[number - 1].strip() != row["old"]:
        return "line gone"
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return None


def run(args):
    rows = read_table()
    selected = [row for row in rows if (args.all or row["ci"] == "yes")]
    if args.ids:
        selected = [row for row in rows if row["id"] in args.ids.split(",")]
    if not selected:
        sys.exit("no mutant selected")
    results = []
    for row in selected:
        folder = os.path.abspath(os.path.join(args.build, row["id"]))
        problem = mutate_copy(row, folder)
        if problem:
            results.append((row, problem))
            continue
        command = [
            sys.executable, "scripts/run_tests.py", "--list", "dv/tests/top.list",
            "--filelist", "dv/tb/enm_tb.f", "--top", "enm_tb_top", "--build",
            os.path.join(folder, "sim"), "--jobs", "1", "--only", row["test"],
            "--sim-cmd", args.sim_cmd, "--extra", args.extra.replace(os.getcwd(), folder),
            "--timeout", str(args.timeout),
        ]
        result = subprocess.run(command, cwd=folder, capture_output=True, text=True)
        log = result.stdout + result.stderr
        if "error" in log.lower() and "TEST" not in log and result.returncode != 0 and "exit 1" not in log:
            verdict = "build error"
        elif "exit timeout" in log:
            verdict = "wall-clock timeout"
        elif result.returncode != 0:
            verdict = "killed"
        else:
            verdict = "SURVIVED"
        results.append((row, verdict))
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {verdict}", flush=True)
    survivors = [row for row, verdict in results if verdict == "SURVIVED"]
    broken = [row for row, verdict in results if verdict in ("build error", "wall-clock timeout", "line gone")]
    killed = [row for row, verdict in results if verdict == "killed"]
    print(f"{len(killed)} passed, {len(survivors) + len(broken)} failed")
    sys.exit(1 if survivors or broken else 0)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--test", default="random_traffic")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--all", action="store_true")
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--sim-cmd", required=True)
    run_parser.add_argument("--extra", default="")
    run_parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
    else:
        run(args)


if __name__ == "__main__":
    main()
