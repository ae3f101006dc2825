#!/usr/bin/env python3
"""Verdict of make eqy_release from the work folder of eqy."""

import argparse
import re
import sys
from pathlib import Path

WIRE = re.compile(r"^\s*wire\s+(.*?)\s*(\S+)$")
CELL = re.compile(r"^\s*cell\s+(\S+)\s+(\S+)$")
RAMS = ("\\nbl_ram_1p", "\\nbl_ram_2p")
SHOWN = 20


def refuse(top, gold, reason):
    print(f"eqy_release: {top} NOT proved equivalent to {gold}: {reason}")
    sys.exit(1)


# Ports and RAM wrapper instances of the flattened top of one side
def read_top(path, top, args):
    if not path.exists():
        refuse(args.top, args.gold, f"{path} missing, eqy did not read the design")
    ports = {}
    rams = {}
    module = None
    cell = None
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "module":
            module = fields[1]
            continue
        if module != "\\" + top:
            continue
        if fields[0] == "wire":
            match = WIRE.match(line)
            words = match.group(1).split()
            for direction in ("input", "output", "inout"):
                if direction in words:
                    width = int(words[words.index("width") + 1]) if "width" in words else 1
                    ports[match.group(2)] = (direction, width)
        elif fields[0] == "cell":
            match = CELL.match(line)
            cell = None
            if match and match.group(1) in RAMS:
                cell = match.group(2)
                rams[cell] = [match.group(1)]
        elif fields[0] == "end":
            cell = None
        elif cell is not None:
            rams[cell].append(" ".join(fields))
    if not ports:
        refuse(args.top, args.gold, f"no ports of {top} in {path}")
    return ports, {name: sorted(body) for name, body in rams.items()}


# Status of one strategy on one partition, where a cached one repeats that of the strategy before
def status_of(path):
    if not path.exists():
        return "not run"
    text = path.read_text().split()
    if "(cached)" in text:
        return "cached"
    return text[0] if text else "empty"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--gold", required=True)
    args = parser.parse_args()
    work = args.work

    # Compare the ports and the black boxes, which eqy itself does not
    gold_ports, gold_rams = read_top(work / "gold.il", args.top, args)
    gate_ports, gate_rams = read_top(work / "gate.il", args.top, args)
    problems = []
    for name in sorted(set(gold_ports) | set(gate_ports)):
        if gold_ports.get(name) != gate_ports.get(name):
            problems.append(f"port {name}: {gold_ports.get(name, 'absent')} in gold, "
                            f"{gate_ports.get(name, 'absent')} in gate")
    for name in sorted(set(gold_rams) | set(gate_rams)):
        if gold_rams.get(name) != gate_rams.get(name):
            problems.append(f"RAM wrapper {name} differs in type, parameters or connections")
    print(f"eqy_release: {len(gold_ports)} ports and {len(gold_rams)} RAM wrappers in gold, "
          f"{len(gate_ports)} and {len(gate_rams)} in gate")

    # Read the last status of every partition and the strategy that gave it
    targets = work / "summary_targets.list"
    if not targets.exists():
        refuse(args.top, args.gold, f"{targets} missing, eqy did not partition the design")
    results = {}
    for line in targets.read_text().split():
        partition = line.split("/")[1]
        strategies = sorted((work / "strategies" / partition).iterdir())
        verdicts = [(folder.name, status_of(folder / "status")) for folder in strategies]
        ran = [item for item in verdicts if item[1] != "cached"]
        decided = [item for item in ran if item[1] in ("PASS", "FAIL")]
        results[partition] = decided[0] if decided else (ran or verdicts)[-1]
    if not results:
        refuse(args.top, args.gold, "eqy made no partition")

    counts = {}
    for strategy, status in results.values():
        counts[(strategy, status)] = counts.get((strategy, status), 0) + 1
    for (strategy, status), count in sorted(counts.items()):
        print(f"eqy_release: {count} partitions {status} by strategy {strategy}")

    # Name the outputs and flops whose logic differs, with the trace of the first ones
    open_parts = sorted(name for name, (_, status) in results.items() if status != "PASS")
    for name in open_parts[:SHOWN]:
        strategy, status = results[name]
        trace = work / "strategies" / name / strategy / "trace.vcd"
        where = f", trace {trace}" if trace.exists() else ""
        print(f"eqy_release: partition {name} {status} by {strategy}{where}")
    if len(open_parts) > SHOWN:
        print(f"eqy_release: {len(open_parts) - SHOWN} more partitions not proved")
    for problem in problems:
        print(f"eqy_release: {problem}")

    final = " ".join(name for name in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT") if (work / name).exists())
    if open_parts or problems or not (work / "PASS").exists():
        refuse(args.top, args.gold, f"{len(open_parts)} of {len(results)} partitions not proved, "
               f"{len(problems)} port or RAM differences, eqy status {final or 'missing'}")
    print(f"eqy_release: {len(results)} partitions proved")
    print(f"eqy_release: {args.top} equivalent to {args.gold}")


if __name__ == "__main__":
    main()
