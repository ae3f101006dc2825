"""Compare the job results and cycles of gate_test with those of the RTL run"""

import re
import sys

# Lines of the test with their time, the bus cover counts, and the length of the test
EVENT = re.compile(r"^\[[0-9]+\] gate: ")
COVER = re.compile(r"^cover: [a-z0-9_]+ [0-9]+$")
JOB = re.compile(r"gate: tag [0-9a-f]+ .* done at cycle [0-9]+$")
TOTAL = re.compile(r"^gate: [0-9]+ cycles$")


def results(path):
    """Return the compared lines of one log and its job lines"""
    lines = []
    jobs = []
    totals = 0
    with open(path, encoding="utf-8") as log:
        for line in log:
            line = line.rstrip("\n")
            if EVENT.match(line) or COVER.match(line) or TOTAL.match(line):
                lines.append(line)
            if JOB.search(line):
                jobs.append(line)
            if TOTAL.match(line):
                totals += 1
    if not jobs or totals != 1:
        sys.exit(f"gate_compare: {path} has {len(jobs)} job lines and {totals} total lines")
    return lines, jobs


def main():
    """Fail unless both logs give the same jobs at the same cycles"""
    if len(sys.argv) != 3:
        sys.exit("usage: gate_compare.py <netlist log> <rtl log>")
    netlist, netlist_jobs = results(sys.argv[1])
    rtl, rtl_jobs = results(sys.argv[2])
    for line in netlist_jobs:
        print(f"gate_compare: netlist {line}")
    for line in rtl_jobs:
        print(f"gate_compare: rtl     {line}")
    if netlist != rtl:
        for number, (left, right) in enumerate(zip(netlist, rtl)):
            if left != right:
                print(f"gate_compare: line {number}: netlist '{left}', rtl '{right}'")
                break
        sys.exit(f"gate_compare: the netlist and the RTL differ ({len(netlist)} and {len(rtl)} lines)")
    print(f"gate_compare: netlist and RTL agree on {len(netlist)} lines, {len(netlist_jobs)} jobs")


if __name__ == "__main__":
    main()
