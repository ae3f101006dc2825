#!/usr/bin/env python3
"""Layout summary from the reports of the OpenROAD flow."""

import argparse
import json
import re
import sys
from pathlib import Path

STEP_TIME = re.compile(
    r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\. CPU time: .* Peak memory: (\d+)KB\.$"
)

# Logs of every step of the flow from synthesis to the final report
STEPS = (
    "1_1_yosys_canonicalize",
    "1_2_yosys",
    "1_synth",
    "2_1_floorplan",
    "2_2_floorplan_macro",
    "2_3_floorplan_tapcell",
    "2_4_floorplan_pdn",
    "3_1_place_gp_skip_io",
    "3_2_place_iop",
    "3_3_place_gp",
    "3_4_place_resized",
    "3_5_place_dp",
    "4_1_cts",
    "5_1_grt",
    "5_2_route",
    "5_3_fillcell",
    "6_1_fill",
    "6_1_merge",
    "6_report",
)


def fail(message):
    print(f"pnr: {message}")
    sys.exit(1)


def metric(path, key, kind=float):
    if not path.exists():
        fail(f"{path} missing")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        fail(f"unparsed {path}: {error}")
    if key not in metrics:
        fail(f"{key} missing from {path}")
    try:
        value = float(metrics[key])
    except (TypeError, ValueError):
        fail(f"unparsed {key} in {path}: {metrics[key]}")
    if kind is int and not value.is_integer():
        fail(f"{key} in {path} is no count: {metrics[key]}")
    return kind(value)


CHECKS = ("setup", "hold", "recovery", "removal", "max_tns", "min_tns")


def number(text, path, line):
    try:
        return float(text)
    except ValueError:
        fail(f"unparsed line in {path}: {line}")


# Read the worst and total negative slack of every corner and the unrouted nets
def read_corners(path, corners):
    if not path.exists():
        fail(f"{path} missing")
    slack = {}
    unrouted = None
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 4 and fields[0] == "corner" and fields[2] in CHECKS:
            if fields[3] == "none":
                fail(f"no {fields[2]} path at corner {fields[1]} in {path}")
            slack[fields[1], fields[2]] = number(fields[3], path, line)
        elif len(fields) == 2 and fields[0] == "unrouted" and fields[1].isdigit():
            unrouted = int(fields[1])
        else:
            fail(f"unparsed line in {path}: {line}")
    for corner in corners:
        for check in CHECKS:
            if (corner, check) not in slack:
                fail(f"no {check} slack at corner {corner} in {path}")
    if unrouted is None:
        fail(f"no unrouted-net count in {path}")
    return slack, unrouted


# Sum the wall time and take the peak memory over the steps, every step present
def read_steps(logs):
    seconds = 0.0
    peak = 0
    steps = 0
    for step in STEPS:
        if not (logs / f"{step}.log").exists():
            fail(f"{logs / step}.log missing")
    for log in sorted(logs.glob("[0-9]_*.log")):
        times = []
        for line in log.read_text().splitlines():
            if line.startswith("Elapsed time:"):
                match = STEP_TIME.match(line)
                if not match:
                    fail(f"unparsed line in {log}: {line}")
                times.append(match)
        if not times:
            fail(f"no elapsed time in {log}")
        for match in times:
            hours = int(match.group(1) or 0)
            seconds += hours * 3600 + int(match.group(2)) * 60 + float(match.group(3))
            peak = max(peak, int(match.group(4)))
        steps += 1
    if steps == 0:
        fail(f"no step logs in {logs}")
    return seconds, peak, steps


# Read the area of every macro from its Liberty file
def read_macros(libs):
    macros = {}
    for lib in libs:
        path = Path(lib)
        if not path.exists():
            fail(f"{path} missing")
        text = path.read_text()
        found = re.findall(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)\s*\{\s*area\s*:\s*([\d.]+)", text, re.M)
        if not found:
            fail(f"no cell area in {path}")
        for name, area in found:
            macros[name] = float(area)
    return macros


# Count the cells and macros of the whole design in the flow's synthesis statistics
def synth_summary(reports, top, libs):
    path = reports / "synth_stat.txt"
    if not path.exists():
        fail(f"{path} missing")
    text = path.read_text()
    macros = read_macros(libs)

    # Take the totals of the hierarchy, or the top itself when the netlist is flat
    start = text.find("=== design hierarchy ===")
    if start < 0:
        start = text.find(f"=== {top} ===")
    if start < 0:
        fail(f"no statistics of {top} in {path}")
    section = text[start:].splitlines()

    cells = None
    area = None
    macro_count = 0
    macro_area = 0.0
    for line in section:
        fields = line.split()
        if len(fields) == 3 and fields[2] == "cells" and fields[0].isdigit():
            cells = int(fields[0])
            macro_count = 0
            macro_area = 0.0
        elif len(fields) == 3 and fields[2] in macros and fields[0].isdigit():
            macro_count += int(fields[0])
            macro_area += int(fields[0]) * macros[fields[2]]
        match = re.match(rf"^\s*Chip area for (?:top )?module '\\?{re.escape(top)}': ([\d.]+)$", line)
        if match:
            area = float(match.group(1))
            break
    if cells is None or area is None:
        fail(f"no cell count or chip area of {top} in {path}")

    print(f"standard cells  {cells - macro_count}")
    print(f"macros          {macro_count}")
    print(f"cell area       {area - macro_area:.1f} um2")
    print(f"macro area      {macro_area:.1f} um2")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--logs", type=Path)
    parser.add_argument("--reports", required=True, type=Path)
    parser.add_argument("--corners", default="WC BC")
    parser.add_argument("--synth", action="store_true", help="report the synthesis step only")
    parser.add_argument("--top")
    parser.add_argument("--libs", default="", help="Liberty files of the macros")
    args = parser.parse_args()
    corners = args.corners.split()

    if args.synth:
        if not args.top or not args.libs.split():
            fail("--synth needs --top and the Liberty files of the macros")
        synth_summary(args.reports, args.top, args.libs.split())
        return
    if args.logs is None:
        fail("--logs missing")

    # Size
    final = args.logs / "6_report.json"
    cells = metric(final, "finish__design__instance__count__stdcell", int)
    macros = metric(final, "finish__design__instance__count__macros", int)
    area = metric(final, "finish__design__instance__area")
    utilization = metric(final, "finish__design__instance__utilization")

    # Routing
    drc = metric(args.logs / "5_2_route.json", "detailedroute__route__drc_errors", int)
    slack, unrouted = read_corners(args.reports / "6_corners.rpt", corners)
    seconds, peak, steps = read_steps(args.logs)

    print(f"cells        {cells}")
    print(f"macros       {macros}")
    print(f"area         {area:.1f} um2")
    print(f"utilization  {utilization * 100:.1f} %")
    for corner in corners:
        print(f"{corner} setup     {slack[corner, 'setup']:.1f} ps")
        print(f"{corner} hold      {slack[corner, 'hold']:.1f} ps")
        print(f"{corner} recovery  {slack[corner, 'recovery']:.1f} ps")
        print(f"{corner} removal   {slack[corner, 'removal']:.1f} ps")
        print(f"{corner} TNS       {slack[corner, 'max_tns']:.1f} ps max, {slack[corner, 'min_tns']:.1f} ps min")
    print(f"DRC          {drc}")
    print(f"unrouted     {unrouted}")
    print(f"runtime      {seconds / 60:.1f} min over {steps} steps")
    print(f"peak memory  {peak / 1024 / 1024:.2f} GB")

    # Judge
    failures = []
    if drc:
        failures.append(f"{drc} DRC violations")
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    for (corner, check), value in sorted(slack.items()):
        if value < 0 and not check.endswith("_tns"):
            failures.append(f"negative {check} slack at {corner}")
    for failure in failures:
        print(f"pnr: FAIL {failure}")
    print(f"pnr: {'failed' if failures else 'passed'}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
