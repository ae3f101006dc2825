#!/usr/bin/env python3
# Line and branch coverage of the RTL

import argparse
import glob
import os
import subprocess
import sys

TARGET = 90.0


def parse_info(path, prefix):
    """Per-file line and branch points of an lcov file, for sources under prefix."""
    files = {}
    current = None
    with open(path) as handle:
        for raw in handle:
            line = raw.strip()
            if line.startswith("SF:"):
                name = os.path.normpath(line[3:])
                current = files.setdefault(name, {"lines": {}, "branches": {}}) if name.startswith(prefix) else None
            elif line == "end_of_record":
                current = None
            elif current is None:
                continue
            elif line.startswith("DA:"):
                number, count = line[3:].split(",")[:2]
                lines = current["lines"]
                lines[int(number)] = max(lines.get(int(number), 0), int(count))
            elif line.startswith("BRDA:"):
                number, block, kind, count = line[5:].split(",")
                if kind == "block":
                    continue
                key = (int(number), block, kind)
                taken = 0 if count == "-" else int(count)
                current["branches"][key] = max(current["branches"].get(key, 0), taken)
            elif line.split(":", 1)[0] in ("TN", "BRF", "BRH", "LF", "LH", "FN", "FNDA", "FNF", "FNH"):
                continue
            else:
                raise ValueError(f"unparsed line in {path}: {line}")
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of coverage .dat files")
    parser.add_argument("--out", required=True, help="folder for the merged data and report")
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("--runs", default="", help="names of the runs to merge, all in --data when empty")
    args = parser.parse_args()

    # Merge the named runs, or every run
    if args.runs.split():
        runs = [os.path.join(args.data, f"{name}.dat") for name in args.runs.split()]
        missing = [path for path in runs if not os.path.isfile(path)]
        for path in missing:
            print(f"coverage: {path} is missing")
        if missing:
            print(f"coverage: {len(missing)} of {len(runs)} runs have no coverage data")
            return 1
    else:
        runs = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    if not runs:
        print(f"coverage: no coverage data in {args.data}")
        return 1
    os.makedirs(args.out, exist_ok=True)
    info = os.path.join(args.out, "rtl.info")
    print(f"coverage: merging {len(runs)} runs")
    # Keep line and branch points, leaving out the counts of cover properties. The type filter is a wildcard
    # pattern, not a regular expression, and *n* matches line and branch but not user.
    subprocess.run(["verilator_coverage", "--filter-type", "*n*", "--write-info", info] + runs,
                   check=True)
    files = parse_info(info, args.prefix)
    if not files:
        print(f"coverage: no source under {args.prefix} in the merged data")
        return 1

    # Report per file, least covered first
    rows = []
    total = {"lines": [0, 0], "branches": [0, 0]}
    for name, data in files.items():
        entry = [name]
        for kind in ("lines", "branches"):
            points = data[kind]
            hit = sum(1 for count in points.values() if count > 0)
            total[kind][0] += hit
            total[kind][1] += len(points)
            entry += [hit, len(points)]
        rows.append(entry)
    rows.sort(key=lambda row: percent(row[1], row[2]))
    report = os.path.join(args.out, "report.txt")
    with open(report, "w") as handle:
        handle.write("file, lines hit, lines, line %, branches hit, branches, branch %\n")
        for name, lhit, lall, bhit, ball in rows:
            handle.write(f"{name}, {lhit}, {lall}, {percent(lhit, lall):.1f}, {bhit}, {ball}, "
                         f"{percent(bhit, ball):.1f}\n")
    for name, lhit, lall, bhit, ball in rows[:8]:
        print(f"  {name}: lines {percent(lhit, lall):.1f}% ({lhit}/{lall}), "
              f"branches {percent(bhit, ball):.1f}% ({bhit}/{ball})")
    print(f"coverage: per-file table in {report}")

    # Compare with the target
    missed = 0
    for kind in ("lines", "branches"):
        hit, count = total[kind]
        value = percent(hit, count)
        verdict = "meets" if value >= TARGET else "misses"
        print(f"coverage: {kind} {value:.1f}% ({hit}/{count}), {verdict} the {TARGET:.0f}% target")
        missed += value < TARGET
    print(f"{2 - missed} passed, {missed} failed")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
