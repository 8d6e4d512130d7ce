#!/usr/bin/env python3

import json
import re
import sys
from pathlib import Path

CORNER_LINE = re.compile(
    r"corner (\w+) setup worst (-?[\d.]+) tns (-?[\d.]+) hold worst (-?[\d.]+) tns (-?[\d.]+)$")
COUNT_LINE = re.compile(r"(cells|macros|signal nets|routed nets|wiring faults): (\d+)$")
USAGE = "usage: pnr_report.py WORK_FOLDER...   (one folder per block, as build/pnr/pg_core)"


class ReportError(Exception):
    pass


def metric(metrics, path, key):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise ReportError(f"{path}: {key} is {value!r}, not a number")
    return value


def read_json(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error


def read_corners(paths):
    counts = {}
    corners = {}
    lines = []
    for path in paths:
        if not path.is_file():
            raise ReportError(f"missing report {path}")
        lines += [(path, line) for line in path.read_text().splitlines()]
    for path, line in lines:
        if not line.strip():
            continue
        match = COUNT_LINE.match(line)
        if match:
            counts[match.group(1)] = int(match.group(2))
            continue
        match = CORNER_LINE.match(line)
        if match:
            corners[match.group(1)] = [float(value) for value in match.groups()[1:]]
            continue
        raise ReportError(f"{path}: cannot read line {line!r}")
    for name in ("cells", "macros", "signal nets", "routed nets", "wiring faults"):
        if name not in counts:
            raise ReportError(f"{paths[0].parent}: no {name} line")
    for corner in ("WC", "BC"):
        if corner not in corners:
            raise ReportError(f"{paths[0].parent}: no corner {corner}")
    return counts, corners


def block_figures(work):
    logs = list(work.glob("logs/asap7/*/base"))
    reports = list(work.glob("reports/asap7/*/base"))
    if len(logs) != 1 or len(reports) != 1:
        raise ReportError(f"{work}: no single flow folder of logs and reports")
    finish_path = logs[0] / "6_report.json"
    route_path = logs[0] / "5_2_route.json"
    clock_tree_path = logs[0] / "4_1_cts.json"
    global_route_path = logs[0] / "5_1_grt.json"
    finish = read_json(finish_path)
    route = read_json(route_path)
    clock_tree = read_json(clock_tree_path)
    global_route = read_json(global_route_path)
    counts, corners = read_corners([reports[0] / "6_corners.rpt", reports[0] / "6_wiring.rpt"])
    if not counts["cells"]:
        raise ReportError(f"{reports[0]}: no cells counted")
    hold_buffers = {
        "clock tree": int(metric(clock_tree, clock_tree_path,
                                 "cts__design__instance__count__hold_buffer")),
        "global route": int(metric(global_route, global_route_path,
                                   "globalroute__design__instance__count__hold_buffer")),
    }
    return {
        "block": work.name,
        "area": metric(finish, finish_path, "finish__design__instance__area"),
        "utilization": metric(finish, finish_path, "finish__design__instance__utilization"),
        "drc": int(metric(route, route_path, "detailedroute__route__drc_errors")),
        "counts": counts,
        "corners": corners,
        "hold buffers": hold_buffers,
    }


def failures(figures):
    found = []
    counts = figures["counts"]
    if counts["routed nets"] != counts["signal nets"]:
        found.append(f"{counts['signal nets'] - counts['routed nets']} nets unrouted")
    if counts["wiring faults"]:
        found.append(f"{counts['wiring faults']} wiring faults")
    if figures["drc"]:
        found.append(f"{figures['drc']} DRC violations")
    for corner, (setup, setup_tns, hold, hold_tns) in figures["corners"].items():
        if setup < 0:
            found.append(f"setup {setup:.1f} ps at {corner}")
        if hold < 0:
            found.append(f"hold {hold:.1f} ps at {corner}")
    return found


def main(folders):
    if not folders:
        print(USAGE)
        return 2
    failed = False
    for folder in folders:
        try:
            figures = block_figures(Path(folder))
        except ReportError as error:
            print(f"{folder}: {error}")
            failed = True
            continue
        counts = figures["counts"]
        print(f"{figures['block']}: {counts['cells']} cells and {counts['macros']} macros, "
              f"area {figures['area']:.0f} um2, utilization {100 * figures['utilization']:.1f}%, "
              f"{counts['routed nets']} of {counts['signal nets']} nets routed, "
              f"{counts['wiring faults']} wiring faults, {figures['drc']} DRC violations")
        hold_buffers = figures["hold buffers"]
        hold_total = sum(hold_buffers.values())
        print(f"  hold buffers: {hold_buffers['clock tree']} after the clock tree, "
              f"{hold_buffers['global route']} after global routing, "
              f"{hold_total} in all, {100 * hold_total / counts['cells']:.1f}% of the cells")
        for corner, (setup, setup_tns, hold, hold_tns) in figures["corners"].items():
            print(f"  {corner}: setup worst {setup:.1f} ps, TNS {setup_tns:.1f} ps; "
                  f"hold worst {hold:.1f} ps, TNS {hold_tns:.1f} ps")
        found = failures(figures)
        print(f"  {'FAIL: ' + ', '.join(found) if found else 'pass'}")
        failed = failed or bool(found)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
