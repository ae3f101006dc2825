#!/usr/bin/env python3
"""Summary of the runs of one make sim replay."""

import argparse
import os
import re
import sys

FRAMES = re.compile(r"^sim: (\d+) frames run, (\d+) bit-exact with the model$")
FER = re.compile(r"^sim: FER [0-9.]+ RTL \((\d+) of (\d+)\), [0-9.]+ model \((\d+) of (\d+)\), "
                 r"counting every frame (.*)$")
UNDETECTED = re.compile(r"^sim: undetected errors, (.*): (\d+) RTL, (\d+) model$")
TALLY = re.compile(r"^(\d+) passed, (\d+) failed$")
COVER = re.compile(r"^cover: (\w+) (\d+)$")


def log(text):
    print(f"sim: {text}", flush=True)


def read_text(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        return None


def parse(text):
    """Counts of one run's summary lines, or None for a line that is missing."""
    found = {"frames": None, "fer": None, "undetected": None, "tally": None, "cover": {}}
    for line in text.splitlines():
        line = line.strip()
        if match := FRAMES.match(line):
            found["frames"] = tuple(int(value) for value in match.groups())
        elif match := FER.match(line):
            found["fer"] = tuple(int(value) for value in match.groups()[:4]) + (match.group(5),)
        elif match := UNDETECTED.match(line):
            found["undetected"] = (match.group(1), int(match.group(2)), int(match.group(3)))
        elif match := TALLY.match(line):
            found["tally"] = (int(match.group(1)), int(match.group(2)))
        elif match := COVER.match(line):
            found["cover"][match.group(1)] = int(match.group(2))
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="folder of the run logs")
    parser.add_argument("--test", required=True)
    parser.add_argument("--runs", type=int, required=True)
    parser.add_argument("--frames", type=int, default=None, help="frames that the runs must add up to")
    args = parser.parse_args()

    frames = exact = rtl_errors = model_errors = rtl_undetected = model_undetected = 0
    checks_passed = checks_failed = 0
    fer_rule = undetected_rule = ""
    cover = {}
    failed_runs = []
    for run in range(args.runs):
        name = f"{args.test}_run{run}"
        text = read_text(os.path.join(args.dir, f"{name}.log"))
        status = read_text(os.path.join(args.dir, f"{name}.status"))
        if text is None or status is None:
            failed_runs.append(f"{name} (log or exit status missing)")
            continue
        found = parse(text)
        missing = [key for key in ("frames", "fer", "undetected", "tally") if found[key] is None]
        if missing:
            failed_runs.append(f"{name} (no {', '.join(missing)} line, exit status {status.strip()})")
            continue
        if status.strip() != "0" or found["tally"][1] != 0:
            failed_runs.append(f"{name} ({found['tally'][1]} checks failed, exit status {status.strip()})")

        # Add up the counts of the run
        frames += found["frames"][0]
        exact += found["frames"][1]
        rtl_errors += found["fer"][0]
        model_errors += found["fer"][2]
        fer_rule = found["fer"][4]
        undetected_rule = found["undetected"][0]
        rtl_undetected += found["undetected"][1]
        model_undetected += found["undetected"][2]
        checks_passed += found["tally"][0]
        checks_failed += found["tally"][1]
        for point, count in found["cover"].items():
            cover[point] = max(cover.get(point, 0), count) if point.endswith("_peak") else cover.get(point, 0) + count

    for point, count in cover.items():
        print(f"cover: {point} {count}")
    log(f"{args.runs - len(failed_runs)} of {args.runs} runs passed, {checks_passed} checks passed, "
        f"{checks_failed} failed")
    for run in failed_runs:
        log(f"FAILED run {run}")
    if frames == 0:
        log("FAILED, no run gave a frame summary")
        return 1
    log(f"{frames} frames run, {exact} bit-exact with the model")
    log(f"FER {rtl_errors / frames:.4f} RTL ({rtl_errors} of {frames}), {model_errors / frames:.4f} model "
        f"({model_errors} of {frames}), counting every frame {fer_rule}")
    log(f"undetected errors, {undetected_rule}: {rtl_undetected} RTL, {model_undetected} model")
    if args.frames is not None and frames != args.frames:
        log(f"FAILED, the runs replayed {frames} frames, not {args.frames}")
        return 1
    return 1 if failed_runs else 0


if __name__ == "__main__":
    sys.exit(main())
