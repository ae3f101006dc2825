#!/usr/bin/env python3
"""Synthesis and timing summary."""

import argparse
import json
import re
import sys
from pathlib import Path

# Stage budget of logic after the launching register's clock-to-output
LOGIC_BUDGET_PS = 1600.0

FLOP = re.compile(r"^(DFF|ASYNC_DFF|SDF)")
LATCH = re.compile(r"^(DHL|DLL)")


def fail(message):
    print(f"synth: {message}")
    sys.exit(1)


def module_totals(modules, top):
    """Roll cells, area and flop bits up through the hierarchy."""
    totals = {}

    def visit(name):
        if name in totals:
            return totals[name]
        body = modules[name]
        cells = 0
        area = 0.0
        flops = 0
        latches = 0
        rams = 0
        for kind, count in body["num_cells_by_type"].items():
            child = kind.lstrip("\\")
            if child in modules:
                sub = visit(child)
                cells += count * sub["cells"]
                flops += count * sub["flops"]
                latches += count * sub["latches"]
                rams += count * sub["rams"]
            elif child.startswith("nbl_ram_"):
                rams += count
            else:
                cells += count
                flops += count if FLOP.match(child) else 0
                latches += count if LATCH.match(child) else 0
        # Yosys already counts the area of submodules in a module's area
        area = float(body["area"])
        totals[name] = {"cells": cells, "area": area, "flops": flops, "latches": latches, "rams": rams}
        return totals[name]

    visit(top)
    return totals


def instance_counts(modules, top):
    """Count the instances of every module, as merged lanes share one module."""
    counts = {}

    def walk(name, times):
        counts[name] = counts.get(name, 0) + times
        for kind, count in modules[name]["num_cells_by_type"].items():
            child = kind.lstrip("\\")
            if child in modules:
                walk(child, times * count)

    walk(top, 1)
    return counts


def unit_sizes(units, top, totals, counts):
    """Sum the kept modules of each unit instance, the top keeps what is left."""
    keys = ("cells", "area", "flops", "latches", "rams")
    sizes = {unit: dict.fromkeys(keys, 0) | {"modules": 0} for unit in units}
    for name, total in totals.items():
        if "$" not in name:
            continue
        path = name.split("$", 1)[1]
        if not path.startswith(top + "."):
            continue
        path = re.sub(r"gen_lane\[\d+\]", "gen_lane[*]", path[len(top) + 1 :])
        path = re.sub(r"gen_core\[\d+\]", "gen_core[*]", path)
        for unit in units:
            if unit != top and path == unit.replace("/", "."):
                for key in keys:
                    sizes[unit][key] += total[key] * counts.get(name, 1)
                sizes[unit]["modules"] += 1
    # A unit below the flow's size limit is flattened into its parent, which then holds its area
    for unit in units:
        if unit != top and sizes[unit]["modules"] == 0:
            print(f"synth: unit {unit} was flattened, its cells count in its parent")
    if top in sizes:
        for key in keys:
            sizes[top][key] = totals[top][key] - sum(sizes[u][key] for u in units if u != top)
        sizes[top]["modules"] = 1
    return sizes


def read_path(path):
    """Startpoint, endpoint, arrival, clock-to-output and slack of one path report."""
    text = path.read_text()
    if "No paths found" in text:
        return None
    start = re.search(r"^Startpoint: (\S+)", text, re.M)
    end = re.search(r"^Endpoint: (\S+)", text, re.M)
    arrival = re.search(r"^\s*(-?[\d.]+)\s+data arrival time", text, re.M)
    slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", text, re.M)
    if not (start and end and arrival and slack):
        fail(f"cannot parse {path}")

    # Find the launch: the first output pin of the startpoint after its clock pin
    launch = None
    start_name = start.group(1)
    for line in text.splitlines():
        row = re.match(r"^\s*(?:\d+\s+)?(-?[\d.]+)\s+(-?[\d.]+)\s+[\^v]\s+(\S+)", line)
        if row and row.group(3).startswith(start_name + "/") and launch is None:
            launch = float(row.group(2))
        elif row and launch is not None and row.group(3).startswith(start_name + "/"):
            launch = float(row.group(2))
            break
    external = re.search(r"^\s*(-?[\d.]+)\s+(-?[\d.]+)\s+[\^v]\s+input external delay", text, re.M)
    if "/" not in start_name and external:
        launch = float(external.group(2))
    if launch is None:
        fail(f"cannot find the launch of {start_name} in {path}")
    return {
        "start": start_name,
        "end": end.group(1),
        "arrival": float(arrival.group(1)),
        "logic": float(arrival.group(1)) - launch,
        "slack": float(slack.group(1)),
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--reports", required=True, type=Path)
    args = parser.parse_args()

    # Cells and area
    stat_file = args.reports / "stat.json"
    if not stat_file.exists():
        fail(f"{stat_file} missing")
    # Skip the library messages that Yosys logs ahead of the statistics
    text = stat_file.read_text()
    start = 0 if text.startswith("{") else text.find("\n{\n") + 1
    if start == 0 and not text.startswith("{"):
        fail(f"no statistics in {stat_file}")
    modules = json.loads(text[start:])["modules"]
    modules = {name.lstrip("\\"): body for name, body in modules.items()}
    if args.top not in modules:
        fail(f"top {args.top} not in the statistics")
    totals = module_totals(modules, args.top)

    # Unit instances and their path reports
    units_file = args.reports / "units.txt"
    if not units_file.exists():
        fail(f"{units_file} missing")
    units = []
    reports = {}
    for line in units_file.read_text().splitlines():
        fields = line.split()
        if fields[0] == "unit":
            units.append(fields[1])
        elif fields[0] == "report":
            reports[fields[1]] = Path(fields[2])
        else:
            fail(f"unparsed line in {units_file}: {line}")
    # One row per unit
    rows = []
    passed = 0
    failed = 0
    sizes = unit_sizes(units, args.top, totals, instance_counts(modules, args.top))
    for unit in units:
        size = sizes[unit]
        module = f"{size['modules']} modules"
        worst = read_path(reports[unit]) if unit in reports else None
        if worst is None:
            verdict = "no register-to-register path"
        elif worst["slack"] < 0:
            verdict = "FAIL"
            failed += 1
        else:
            verdict = "ok" if worst["logic"] <= LOGIC_BUDGET_PS else "ok, logic over 1.6 ns"
            passed += 1
        rows.append((unit, module or "-", size, worst, verdict))

    # Print the table
    header = (
        f"{'unit':34} {'cells':>8} {'area um2':>10} {'flops':>7} {'rams':>5} "
        f"{'arrival':>8} {'logic':>7} {'slack':>7}  verdict, worst path"
    )
    lines = [header]
    for unit, module, size, worst, verdict in rows:
        timing = (
            f"{worst['arrival'] / 1000:8.3f} {worst['logic'] / 1000:7.3f} {worst['slack'] / 1000:7.3f}"
            if worst
            else f"{'-':>8} {'-':>7} {'-':>7}"
        )
        lines.append(
            f"{unit:34} {size['cells']:8d} {size['area']:10.1f} {size['flops']:7d} {size['rams']:5d} "
            f"{timing}  {verdict}"
        )
        if worst:
            lines.append(f"{'':34}   from {worst['start']}")
            lines.append(f"{'':34}   to   {worst['end']}")
    whole = totals[args.top]
    lines.append(
        f"{'total ' + args.top:34} {whole['cells']:8d} {whole['area']:10.1f} {whole['flops']:7d} "
        f"{whole['rams']:5d}"
    )
    if whole["latches"]:
        lines.append(f"synth: {whole['latches']} latches in the netlist")
        failed += 1
    summary = "\n".join(lines)
    (args.reports / "summary.txt").write_text(summary + "\n")
    print(summary)
    print("synth: times in ns at the slow corner, area of standard cells only, RAMs as macros")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
