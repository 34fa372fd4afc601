#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "ci", "expect", "reason"]
COUNT = 30

# each block keeps its own table, unit folders, draw seed and row prefix
BLOCKS = {
    "harq": {
        "table": "dv/mutants/mutants.tsv",
        "rtl": "rtl",
        "units": ["ingest", "sbm", "viterbi", "list", "feedback", "transmit", "control"],
        "seed": "enamel-harq-mutants",
        "prefix": "M",
    },
    "fe": {
        "table": "dv/fe/mutants/mutants.tsv",
        "rtl": "rtl/fe",
        "units": ["ddc", "ring", "corr", "sync", "resamp", "out", "control"],
        "seed": "enamel-fe-mutants",
        "prefix": "F",
    },
    "bf": {
        "table": "dv/bf/mutants/mutants.tsv",
        "rtl": "rtl/bf",
        "units": ["in", "line", "steer", "engine", "out", "meter", "control"],
        "seed": "enamel-bf-mutants",
        "prefix": "B",
    },
}
TABLE = BLOCKS["harq"]["table"]
UNITS = BLOCKS["harq"]["units"]
RTL_ROOT = BLOCKS["harq"]["rtl"]
SEED = BLOCKS["harq"]["seed"]
PREFIX = BLOCKS["harq"]["prefix"]
# expectations that are settled outside simulation
NOT_RUN = ("equivalent", "waived")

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
    r"hazard|stall|grant|gnt|req|en|full|empty|owner|alloc|free|error|take|tick|irq|access|"
    r"emit|held|go|space|flush|phase|mode|sel|hit|match|pass|fail)\w*\b"
)
SKIP = re.compile(
    r"^\s*(//|import|localparam|parameter|logic|input|output|module|endmodule|"
    r"typedef|assert|assume|cover|property|end|begin|`|for\s*\(|if\s*\(!?\s*rst_n\)|"
    r"[A-Z]\w*\s*=[^=]*,?\s*$)"
)


def candidate_lines(unit):
    folder = os.path.join(RTL_ROOT, unit)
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
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n", restval="")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


# the test that each file's mutants run against, from the list named before the colon
TEST_OF_FILE = {
    "rtl/fe/ddc/enm_fe_ddc.sv": "fe:overrun",
    "rtl/fe/resamp/enm_fe_resamp_fetch.sv": "fe:stall_cut",
    "rtl/fe/resamp/enm_fe_resamp_age.sv": "fe:stall_cut",
    "rtl/fe/control/enm_fe_control.sv": "fe:regs_access",
    "rtl/ingest/enm_ingest.sv": "top:random_clean",
    "rtl/sbm/enm_sbm.sv": "top:timeout",
    "rtl/sbm/enm_sbm_rules.sv": "top:harq_erased",
    "rtl/sbm/enm_sbm_pool.sv": "top:harq_busy",
    "rtl/sbm/enm_sbm_combine.sv": "top:harq_late",
    "rtl/sbm/enm_sbm_soft.sv": "top:smoke",
    "rtl/feedback/enm_feedback_crc.sv": "top:list_rank",
    "rtl/feedback/enm_feedback_out.sv": "top:mpay_stall",
    "rtl/feedback/enm_feedback_counters.sv": "top:regs",
    "rtl/control/enm_control.sv": "top:regs",
    "rtl/transmit/enm_transmit.sv": "top:tx_errors",
}
DEFAULT_TEST_OF_UNIT = {
    "fe/ddc": "fe:burst_a0",
    "fe/ring": "fe:burst_a0",
    "fe/corr": "fe:burst_a0",
    "fe/sync": "fe:random_bursts",
    "fe/resamp": "fe:burst_ap4",
    "fe/out": "fe:burst_ap4",
    "bf/in": "bf:br6_framing",
    "bf/line": "bf:steered",
    "bf/steer": "bf:steered",
    "bf/engine": "bf:steered",
    "bf/out": "bf:stall_drop",
    "bf/meter": "bf:br7_meter",
    "bf/control": "bf:refused_writes",
    "viterbi": "decoder:dec_noisy_mixed",
    "list": "decoder:dec_noisy_mixed",
    "transmit": "top:tx_loopback",
    "feedback": "top:random_clean",
}

LISTS = {
    "top": ("dv/tests/top.list", "dv/tb/enm_tb.f", "enm_tb_top"),
    "decoder": ("dv/tests/decoder.list", "dv/unit/decoder/tb_decoder.f", "tb_decoder"),
    "fe": ("dv/fe/tests/top.list", "dv/fe/tb/enm_fe_tb.f", "enm_fe_tb_top"),
    "fesync": ("dv/fe/unit/sync/sync.list", "dv/fe/unit/sync/tb_sync.f", "tb_sync"),
    "bf": ("dv/bf/tests/top.list", "dv/bf/tb/enm_bf_tb.f", "enm_bf_tb_top"),
}

# lists whose tests take their inputs from the reference model first
PREPARE = {
    "fe": "{python} dv/fe/tests/fe_gen.py {{name}} {{seed}} --folder {{folder}}",
    "bf": "{python} dv/bf/tests/bf_gen.py {{name}} {{seed}} --folder {{folder}}",
}
VECTORS = {
    "fesync": "dv/fe/unit/sync/sync_vectors.py",
}


DECODER_C_FILES = ["dv/model/enm_ref_decoder.c", "dv/model/enm_ref_dpi.c"]


def test_for(unit, path):
    if path.startswith("rtl/bf/"):
        return TEST_OF_FILE.get(path) or DEFAULT_TEST_OF_UNIT.get("bf/" + unit, "bf:steered")
    if path.startswith("rtl/fe/"):
        return TEST_OF_FILE.get(path) or DEFAULT_TEST_OF_UNIT.get("fe/" + unit, "fe:burst_a0")
    return TEST_OF_FILE.get(path) or DEFAULT_TEST_OF_UNIT.get(unit, "top:random_clean")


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
        order = shuffled(pool[kind])
        per_unit = {}
        cap = (want + len(UNITS) - 1) // len(UNITS) + 1
        # every unit gets a row of this kind first where it has a line for one
        for first_pass in (True, False):
            for item in order:
                if len([pick for pick in picks if pick[4] == kind]) >= want:
                    break
                unit = item[0]
                if item in picks or apply_operator(item[3]) is None:
                    continue
                if first_pass and per_unit.get(unit, 0) > 0:
                    continue
                if per_unit.get(unit, 0) >= cap:
                    continue
                per_unit[unit] = per_unit.get(unit, 0) + 1
                picks.append(item)
    next_id = len(rows) + 1
    for unit, path, number, text, kind in picks:
        rows.append({
            "id": f"{PREFIX}{next_id:02d}", "unit": unit, "file": path, "line": str(number), "kind": kind,
            "old": text.strip(), "new": apply_operator(text).strip(), "test": test_for(unit, path),
            "ci": "no", "expect": "",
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
    # the row's line is found by its text, nearest to the recorded number
    number = int(row["line"])
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return "line gone"
    number = min(matches, key=lambda match: abs(match - number))
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return None


def run_row(row, args):
    folder = os.path.abspath(os.path.join(args.build, row["id"]))
    problem = mutate_copy(row, folder)
    if problem:
        return problem
    list_name, _, test = row["test"].partition(":")
    test_list, filelist, top = LISTS[list_name]
    extra = " ".join(os.path.join(folder, path) for path in DECODER_C_FILES)
    command = [
        sys.executable, "scripts/run_tests.py", "--list", test_list, "--filelist", filelist,
        "--top", top, "--build", os.path.join(folder, "sim"), "--jobs", "1", "--only", test,
        "--sim-cmd", args.sim_cmd, "--extra", extra if list_name == "decoder" else "",
        "--timeout", str(args.timeout),
    ]
    if list_name in PREPARE:
        command += ["--prepare", PREPARE[list_name].format(python=sys.executable)]
    if list_name in VECTORS:
        vectors = subprocess.run([sys.executable, VECTORS[list_name], "--out",
                                  os.path.join(folder, "sim", "vectors")],
                                 cwd=folder, capture_output=True, text=True)
        if vectors.returncode != 0:
            return "build error"
    result = subprocess.run(command, cwd=folder, capture_output=True, text=True)
    if result.returncode == 0:
        return "survived"
    logs = []
    for root, _, files in os.walk(os.path.join(folder, "sim")):
        for name in files:
            if name == "sim.log":
                with open(os.path.join(root, name), errors="replace") as handle:
                    logs.append(handle.read())
    text = "\n".join(logs)
    if "exit timeout" in result.stdout:
        return "wall-clock timeout"
    if "test " not in text and "TEST" not in text:
        return "build error"
    return "killed"


def run(args):
    rows = read_table()
    selected = [row for row in rows if (args.all or row["ci"] == "yes")]
    requested = set(args.ids.split(",")) if args.ids else set()
    if requested:
        selected = [row for row in rows if row["id"] in requested]
    if not selected:
        sys.exit("no mutant selected")

    # a row proved equivalent or waived is reported, and run only when named
    skipped = [row for row in selected if row["expect"] in NOT_RUN and row["id"] not in requested]
    selected = [row for row in selected if row not in skipped]
    for row in skipped:
        reason = f" ({row['reason']})" if row.get("reason") else ""
        print(f"{row['id']} {row['unit']:8} {row['file']}:{row['line']} {row['expect']}, not run{reason}",
              flush=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(lambda row: run_row(row, args), selected))
    worse = []
    for row, verdict in zip(selected, verdicts):
        expected = row.get("expect") or "killed"
        note = "" if verdict == expected else f" (expected {expected})"
        print(f"{row['id']} {row['unit']:8} {row['file']}:{row['line']} {verdict}{note}", flush=True)
        if verdict not in ("killed", "survived"):
            worse.append(row["id"])
        elif verdict == "survived" and expected == "killed":
            worse.append(row["id"])
        elif verdict == "killed" and expected == "equivalent":
            worse.append(row["id"])
    killed = sum(1 for verdict in verdicts if verdict == "killed")
    print(f"killed {killed} of {len(selected)} run; {len(skipped)} not run (equivalent or waived); "
          "listed survivors are known issues in the table")
    print(f"{len(selected) + len(skipped) - len(worse)} passed, {len(worse)} failed")
    sys.exit(1 if worse else 0)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--block", choices=sorted(BLOCKS), default="harq")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--block", choices=sorted(BLOCKS), default="harq")
    run_parser.add_argument("--all", action="store_true")
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--sim-cmd", required=True)
    run_parser.add_argument("--timeout", type=int, default=600)
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()
    global TABLE, UNITS, RTL_ROOT, SEED, PREFIX
    block = BLOCKS[args.block]
    TABLE, UNITS, RTL_ROOT = block["table"], block["units"], block["rtl"]
    SEED, PREFIX = block["seed"], block["prefix"]
    if args.command == "draw":
        draw(args)
    else:
        run(args)


if __name__ == "__main__":
    main()
