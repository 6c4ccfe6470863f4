#!/usr/bin/env python3
"""Print the layout table of make pnr runs from the flow's reports and logs."""
import argparse
import json
import pathlib
import re
import sys

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class Missing(Exception):
    pass


def stage_dir(run, kind):
    return run / kind / PLATFORM / run.name / VARIANT


def read_text(path):
    if not path.is_file():
        raise Missing(f"no {path}")
    return path.read_text(errors="replace")


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise Missing(f"{path} does not parse: {error}")


def metric(data, key, path):
    if key not in data:
        raise Missing(f"no {key} in {path}")
    return data[key]


def search(pattern, text, what, path, flags=re.M):
    match = re.search(pattern, text, flags)
    if not match:
        raise Missing(f"no {what} in {path}")
    return match


def unit_row(run):
    logs = stage_dir(run, "logs")
    reports = stage_dir(run, "reports")

    # DIE
    floorplan = logs / "2_1_floorplan.log"
    die = search(r"Die BBox:\s*\(\s*([-\d.]+)\s+([-\d.]+)\s*\)\s*\(\s*([-\d.]+)\s+([-\d.]+)\s*\)",
                 read_text(floorplan), "die box", floorplan)
    width = float(die.group(3)) - float(die.group(1))
    height = float(die.group(4)) - float(die.group(2))

    # CELLS AND AREA AFTER ROUTING
    # Fill and tap cells are physical only and are left out of the cells and the area.
    report_log = logs / "6_report.log"
    usage = search(r"^Cell type report:.*?^\s+Total\s+\d+\s+[\d.]+$", read_text(report_log),
                   "cell type report", report_log, re.M | re.S).group(0)
    kinds = {name.strip(): (int(count), float(area))
             for name, count, area in re.findall(r"^\s+(\S.*?)\s+(\d+)\s+([\d.]+)$", usage, re.M)}
    if "Total" not in kinds:
        raise Missing(f"no total in the cell type report of {report_log}")
    left_out = ("Macro", "Tap cell", "Fill cell")
    cells = kinds["Total"][0] - sum(kinds.get(kind, (0, 0))[0] for kind in left_out)
    area = kinds["Total"][1] - sum(kinds.get(kind, (0, 0))[1] for kind in left_out)
    macros, macro_area = kinds.get("Macro", (0, 0.0))
    final = logs / "6_report.json"
    core = metric(read_metrics(final), "finish__design__core__area", final)
    utilization = (area + macro_area) / core

    # ROUTER DRC
    route = logs / "5_2_route.json"
    drc = metric(read_metrics(route), "detailedroute__route__drc_errors", route)

    # SIZE, ROUTING AND SLACK PER CORNER
    corners = reports / "6_corners.rpt"
    text = read_text(corners)
    sizes = re.findall(r"^size HFH_(\w+) (\d+)$", text, re.M)
    if not sizes:
        raise Missing(f"no size in {corners}")
    parameters = search(r"^parameters (.+)$", text, "parameters", corners).group(1)
    routed = search(r"^routed ([01])$", text, "routing state", corners).group(1) == "1"
    slack = {}
    for corner in CORNERS:
        for check in CHECKS:
            found = search(rf"^slack {corner} {check} ws (-?[\d.]+) tns (-?[\d.]+)$", text,
                           f"{corner} {check} slack", corners)
            slack[corner, check] = float(found.group(1))

    size = ", ".join(f"{value} {name.lower()}" for name, value in sizes)
    if parameters != "none":
        size += f", {parameters}"
    passed = routed and drc == 0 and min(slack.values()) >= 0
    return {
        "unit": run.name,
        "size": size,
        "die": f"{width:.1f} x {height:.1f}",
        "cells": f"{cells:,}" + (f" + {macros} macros" if macros else ""),
        "area": f"{area:,.0f}",
        "utilization": f"{100 * utilization:.0f}%",
        **{f"{corner} {check}": f"{slack[corner, check]:+.1f}"
           for corner in CORNERS for check in CHECKS},
        "drc": str(drc),
        "routed": "yes" if routed else "no",
        "pass": "pass" if passed else "FAIL",
    }


def last_step(run):
    logs = sorted(stage_dir(run, "logs").glob("[1-6]_*.log"), key=lambda p: p.stat().st_mtime)
    if not logs:
        return ""
    text = logs[-1].read_text(errors="replace")
    error = re.search(r"^\[ERROR .*$", text, re.M)
    return f" (last log {logs[-1].name}" + (f": {error.group(0)})" if error else ")")


HEADINGS = [("unit", "Unit"), ("size", "Size"), ("die", "Die (um)"), ("cells", "Cells"),
            ("area", "Std-cell area (um^2)"), ("utilization", "Utilization")] + \
    [(f"{c} {k}", f"{c} {k} (ps)") for c in CORNERS for k in CHECKS] + \
    [("drc", "DRC"), ("routed", "All routed"), ("pass", "Result")]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="+", type=pathlib.Path,
                        help="a unit's run folder ($(BUILD)/pnr/<unit>) or the folder of runs")
    parser.add_argument("--check", action="store_true",
                        help="also fail unless every unit listed passes")
    args = parser.parse_args()

    runs = []
    for path in args.runs:
        if (path / "logs").is_dir():
            runs.append(path)
        elif path.is_dir():
            runs += sorted(p for p in path.iterdir() if (p / "logs").is_dir())
    if not runs:
        print(f"layout-table: FAIL no run under {' '.join(map(str, args.runs))}", file=sys.stderr)
        return 1

    rows, errors = [], []
    for run in runs:
        try:
            rows.append(unit_row(run))
        except Missing as error:
            errors.append(f"layout-table: FAIL {run.name}: {error}{last_step(run)}")

    if rows:
        print("| " + " | ".join(title for _, title in HEADINGS) + " |")
        print("|" + " --- |" * len(HEADINGS))
        for row in rows:
            print("| " + " | ".join(row[key] for key, _ in HEADINGS) + " |")
    for error in errors:
        print(error, file=sys.stderr)
    failed = [row["unit"] for row in rows if row["pass"] != "pass"]
    if args.check and failed:
        print(f"layout-table: FAIL {' '.join(failed)} misses the layout criteria", file=sys.stderr)
    return 1 if errors or (args.check and failed) else 0


if __name__ == "__main__":
    sys.exit(main())
