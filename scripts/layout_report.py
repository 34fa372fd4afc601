#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
VARIANT = "base"


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def number(text, path, line):
    try:
        return float(text)
    except ValueError:
        raise ReportError(f"{path}: not a number in line: {line}") from None


# summary written by the layout's final hook
def read_summary(path):
    summary = {"setup": {}, "hold": {}, "paths": {}, "unrouted_nets": []}
    for line in read_lines(path):
        words = line.split()
        if not words:
            continue
        key = words[0]
        if key in ("cells", "macros", "unrouted") and len(words) == 2:
            summary[key] = int(number(words[1], path, line))
        elif key in ("core_area_um2", "design_area_um2", "utilization") and len(words) == 2:
            summary[key] = number(words[1], path, line)
        elif key == "die_um" and len(words) == 3:
            summary[key] = (number(words[1], path, line), number(words[2], path, line))
        elif key in ("setup", "hold") and len(words) == 3:
            summary[key][words[1]] = number(words[2], path, line)
        elif key == "register_path" and len(words) == 6 and words[1] in ("setup", "hold"):
            summary["paths"][(words[1], words[2])] = (number(words[3], path, line), words[4], words[5])
        elif key == "unrouted_net" and len(words) == 2:
            summary["unrouted_nets"].append(words[1])
        else:
            raise ReportError(f"{path}: unparsed line: {line}")
    for key in ("cells", "macros", "die_um", "core_area_um2", "design_area_um2", "utilization",
                "unrouted"):
        if key not in summary:
            raise ReportError(f"{path}: no {key}")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if corner not in summary[check]:
                raise ReportError(f"{path}: no {check} slack at the {corner} corner")
            if (check, corner) not in summary["paths"]:
                raise ReportError(f"{path}: no register path for {check} at the {corner} corner")
    if summary["unrouted"] != len(summary["unrouted_nets"]):
        raise ReportError(f"{path}: unrouted count does not match the nets listed")
    return summary


# timing of the whole block from the routed units
def read_block(path):
    block = {"setup": {}, "hold": {}, "paths": {}}
    for line in read_lines(path):
        words = line.split()
        if not words:
            continue
        if words[0] in ("setup", "hold") and len(words) == 3:
            block[words[0]][words[1]] = number(words[2], path, line)
        elif words[0] == "register_path" and len(words) == 6 and words[1] in ("setup", "hold"):
            block["paths"][(words[1], words[2])] = (number(words[3], path, line), words[4], words[5])
        else:
            raise ReportError(f"{path}: unparsed line: {line}")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if corner not in block[check] or (check, corner) not in block["paths"]:
                raise ReportError(f"{path}: no {check} figures at the {corner} corner")
    return block


# router's violation report: one record per violation
DRC_LINE = re.compile(r"^(violation type: .+|\s*srcs: .*|\s*bbox = .+|\s*comment: .*)$")


def count_drc(path):
    count = 0
    for line in read_lines(path):
        if not line.strip():
            continue
        if not DRC_LINE.match(line):
            raise ReportError(f"{path}: unparsed line: {line}")
        if line.startswith("violation type:"):
            count += 1
    return count


# worst slack over every corner, from the flow's final report
SLACK_LINE = re.compile(r"^worst slack (max|min) (-?[0-9.]+|INF)$")


def finish_slack(path):
    lines = read_lines(path)
    slack = {}
    inside = False
    for line in lines:
        if line.startswith("finish report_worst_slack"):
            inside = True
            continue
        if inside and line.startswith("finish "):
            break
        if not inside or not line.strip() or line.startswith(("---", "===")):
            continue
        found = SLACK_LINE.match(line.strip())
        if not found:
            raise ReportError(f"{path}: unparsed line in the worst slack section: {line}")
        slack[found.group(1)] = float(found.group(2))
    if "max" not in slack:
        raise ReportError(f"{path}: no worst setup slack in the final report")
    return slack


def unit_figures(folder):
    summary = read_summary(folder / "6_layout_summary.rpt")
    summary["drc"] = count_drc(folder / "5_route_drc.rpt")
    overall = finish_slack(folder / "6_finish.rpt")
    setup = min(summary["setup"].values())
    hold = min(summary["hold"].values())
    for check, worst in (("max", setup), ("min", hold)):
        if check in overall and abs(overall[check] - worst) > 0.01:
            raise ReportError(f"{folder}: worst {check} slack {worst:.3f} by corner disagrees"
                              f" with {overall[check]:.3f} in the final report")
    return summary


def misses(figures):
    found = []
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if figures[check][corner] < 0:
                found.append(f"{check} slack {figures[check][corner]:+.3f} ns at the {corner} corner")
    if figures["drc"]:
        found.append(f"{figures['drc']} router violations")
    if figures["unrouted"]:
        found.append(f"{figures['unrouted']} unrouted nets")
    return found


def table(title, header, rows):
    lines = [f".. list-table:: {title}", "   :header-rows: 1", ""]
    for cells in [header] + rows:
        lines.append(f"   * - {cells[0]}")
        lines.extend(f"     - {cell}" for cell in cells[1:])
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", required=True, type=Path,
                        help="the flow's report folder of the platform")
    parser.add_argument("--block", type=Path,
                        help="timing of the whole block from the routed units")
    parser.add_argument("--macros", action="append", default=[], metavar="UNIT=COUNT",
                        help="number of SRAM macros that the unit must hold")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    expected_macros = {}
    for pair in args.macros:
        unit, _, count = pair.partition("=")
        if unit not in args.units or not count.isdigit():
            parser.error(f"--macros {pair}: expected UNIT=COUNT for a listed unit")
        expected_macros[unit] = int(count)

    rows = []
    path_rows = []
    failures = []
    errors = []
    for unit in args.units:
        try:
            figures = unit_figures(args.reports / unit / VARIANT)
        except ReportError as error:
            errors.append(f"{unit}: {error}")
            rows.append([f"``{unit}``"] + ["no report"] + ["-"] * 10)
            path_rows.append([f"``{unit}``"] + ["no report"] + ["-"] * 3)
            continue
        width, height = figures["die_um"]
        rows.append([
            f"``{unit}``",
            f"{figures['cells']:,}",
            f"{figures['macros']}",
            f"{width:.0f} x {height:.0f}",
            f"{figures['design_area_um2']:,.0f}",
            f"{100 * figures['utilization']:.1f}%",
            f"{figures['setup']['slow']:+.3f}",
            f"{figures['setup']['fast']:+.3f}",
            f"{figures['hold']['slow']:+.3f}",
            f"{figures['hold']['fast']:+.3f}",
            f"{figures['drc']}",
            f"{figures['unrouted']}",
        ])
        for check, corner in (("setup", "slow"), ("hold", "fast")):
            slack, start, end = figures["paths"][(check, corner)]
            path_rows.append([f"``{unit}``", f"{check}, {corner}", f"{slack:+.3f}",
                              f"``{start}``", f"``{end}``"])
        failures.extend(f"{unit}: {miss}" for miss in misses(figures))
        if unit in expected_macros and figures["macros"] != expected_macros[unit]:
            failures.append(f"{unit}: {figures['macros']} macros, expected {expected_macros[unit]}")

    print(table("Layout results (slacks in ns)",
                ["Unit", "Cells", "Macros", "Die (µm)", "Area (µm²)", "Utilization",
                 "Setup slow", "Setup fast", "Hold slow", "Hold fast", "DRC", "Unrouted"],
                rows))
    print()
    print(table("Worst register-to-register paths",
                ["Unit", "Check", "Slack (ns)", "Start", "End"], path_rows))
    if args.block:
        try:
            block = read_block(args.block)
        except ReportError as error:
            errors.append(f"block: {error}")
        else:
            block_rows = []
            for check in ("setup", "hold"):
                for corner in CORNERS:
                    slack, start, end = block["paths"][(check, corner)]
                    block_rows.append([f"{check}, {corner}", f"{block[check][corner]:+.3f}",
                                       f"{slack:+.3f}", f"``{start}``", f"``{end}``"])
                    if block[check][corner] < 0:
                        failures.append(f"block: {check} slack {block[check][corner]:+.3f} ns"
                                        f" at the {corner} corner")
            print()
            print(table("Whole block from the routed units",
                        ["Check", "Worst slack (ns)", "Worst register path (ns)", "Start", "End"],
                        block_rows))
    print()
    for line in errors:
        print(f"error: {line}")
    for line in failures:
        print(f"miss: {line}")
    if errors:
        return 2
    if failures:
        return 1
    print("every layout routed, without router violations, and meets setup and hold at both corners")
    return 0


if __name__ == "__main__":
    sys.exit(main())
