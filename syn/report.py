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


# Read the reset budget, the reset nets, the recovery and removal slack of every unit and the release at every port
def read_reset(path, units, top):
    if not path.exists():
        fail(f"{path} missing")
    budget = None
    nets = []
    slack = {}
    ports = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        try:
            if fields[0] == "budget" and len(fields) == 3:
                budget = (float(fields[1]), float(fields[2]))
            elif fields[0] == "net" and len(fields) == 4 and fields[1] in ("port", "cell"):
                nets.append((fields[1], int(fields[2]), fields[3]))
            elif fields[0] in ("recovery", "removal") and len(fields) == 3 and fields[1] in units:
                slack[fields[1], fields[0]] = None if fields[2] == "none" else float(fields[2])
            elif fields[0] == "port" and len(fields) == 5 and fields[1] in units:
                ports.setdefault(fields[1], []).append((float(fields[3]), float(fields[4])))
            else:
                fail(f"unparsed line in {path}: {line}")
        except (IndexError, ValueError):
            fail(f"unparsed line in {path}: {line}")
    if budget is None:
        fail(f"no reset budget in {path}")
    if not nets:
        fail(f"no reset net in {path}")
    for unit in units:
        for check in ("recovery", "removal"):
            if (unit, check) not in slack:
                fail(f"no {check} slack of {unit} in {path}")
    # A reset from a cell is the synchronized one, which must reach every unit port
    if any(source == "cell" for source, _, _ in nets):
        for unit in units:
            if unit != top and unit not in ports:
                fail(f"no reset port of {unit} in {path}")
    return budget, nets, slack, ports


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
    # Reset
    budget, nets, reset_slack, ports = read_reset(args.reports / "reset.txt", units, args.top)

    # One row per unit
    rows = []
    passed = 0
    failed = 0
    sizes = unit_sizes(units, args.top, totals, instance_counts(modules, args.top))
    for unit in units:
        size = sizes[unit]
        module = f"{size['modules']} modules"
        worst = read_path(reports[unit]) if unit in reports else None
        recovery = reset_slack[unit, "recovery"]
        removal = reset_slack[unit, "removal"]
        reset_failed = any(value is not None and value < 0 for value in (recovery, removal))
        if worst is None and not reset_failed:
            verdict = "no register-to-register path"
        elif (worst and worst["slack"] < 0) or reset_failed:
            verdict = "FAIL"
            failed += 1
        else:
            verdict = "ok" if worst["logic"] <= LOGIC_BUDGET_PS else "ok, logic over 1.6 ns"
            passed += 1
        rows.append((unit, module or "-", size, worst, recovery, removal, verdict))

    # Print the table
    header = (
        f"{'unit':34} {'cells':>8} {'area um2':>10} {'flops':>7} {'rams':>5} "
        f"{'arrival':>8} {'logic':>7} {'slack':>7} {'recovery':>8} {'removal':>7}  verdict, worst path"
    )

    def ns(value, width):
        return f"{'-':>{width}}" if value is None else f"{value / 1000:{width}.3f}"

    lines = [header]
    for unit, module, size, worst, recovery, removal, verdict in rows:
        timing = (
            f"{worst['arrival'] / 1000:8.3f} {worst['logic'] / 1000:7.3f} {worst['slack'] / 1000:7.3f}"
            if worst
            else f"{'-':>8} {'-':>7} {'-':>7}"
        )
        lines.append(
            f"{unit:34} {size['cells']:8d} {size['area']:10.1f} {size['flops']:7d} {size['rams']:5d} "
            f"{timing} {ns(recovery, 8)} {ns(removal, 7)}  {verdict}"
        )
        if worst:
            lines.append(f"{'':34}   from {worst['start']}")
            lines.append(f"{'':34}   to   {worst['end']}")
    whole = totals[args.top]
    worst_recovery = min((v for (_, c), v in reset_slack.items() if c == "recovery" and v is not None), default=None)
    worst_removal = min((v for (_, c), v in reset_slack.items() if c == "removal" and v is not None), default=None)
    lines.append(
        f"{'total ' + args.top:34} {whole['cells']:8d} {whole['area']:10.1f} {whole['flops']:7d} "
        f"{whole['rams']:5d} {'':8} {'':7} {'':7} {ns(worst_recovery, 8)} {ns(worst_removal, 7)}"
    )

    # Release of the reset at each unit port, all lanes and cores of a unit together
    if ports:
        lines.append("")
        lines.append(f"{'reset at the unit port':34} {'ports':>8} {'earliest':>10} {'latest':>7}  verdict")
        for unit in units:
            if unit not in ports:
                continue
            early = min(low for low, _ in ports[unit])
            late = max(high for _, high in ports[unit])
            inside = budget[0] <= early and late <= budget[1]
            lines.append(
                f"{unit:34} {len(ports[unit]):8d} {early / 1000:10.3f} {late / 1000:7.3f}  "
                f"{'ok' if inside else 'FAIL, outside the budget'}"
            )
            if inside:
                passed += 1
            else:
                failed += 1
        lines.append(f"synth: reset budget at a unit port {budget[0] / 1000:.3f} to {budget[1] / 1000:.3f} ns")
    for source, loads, net in nets:
        lines.append(f"synth: reset net {net} from a {source}, {loads} pins before buffering")
    if whole["latches"]:
        lines.append(f"synth: {whole['latches']} latches in the netlist")
        failed += 1
    summary = "\n".join(lines)
    (args.reports / "summary.txt").write_text(summary + "\n")
    print(summary)
    print("synth: times in ns at the slow corner, area of standard cells only, RAMs as macros, reset trees built")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
