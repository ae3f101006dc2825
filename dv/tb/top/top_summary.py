#!/usr/bin/env python3
"""Summary of the top-level test runs: results, wall times, cycles and cover points."""

import argparse
import os
import re
import sys

# Cover points that the test plan expects, with the tests that hit them
EXPECTED_COVER = {
    "multiple_reads_open": ["back_to_back", "harq"],
    "reads_at_limit": ["read_limit"],
    "zero_strobe_beats": ["axi_err_wstrb"],
    "interleaved_read_beats": ["awgn_decode", "harq", "small_codes"],
    "read_slverr": ["axi_err_llr", "axi_err_aw"],
    "read_decerr": ["axi_err_llr"],
    "write_slverr": ["axi_err_out", "axi_err_aw"],
    "write_decerr": ["axi_err_out"],
    "fetch_slverr": ["fetch_err"],
    "fetch_decerr": ["fetch_err"],
    "completion_slverr": ["cpl_err"],
    "completion_decerr": ["cpl_err"],
    "error_with_writes_open": ["axi_err_aw"],
    "load_busy_reads": ["commit_behind_full", "load_cpl_full"],
    "completion_ring_full": ["load_cpl_full"],
    "completion_ring_wraps": ["load_cpl_full"],
    "job_table_full": ["commit_behind_full", "load_cpl_full"],
    "four_slots_in_flight": ["small_codes"],
    "punctured_decodes": ["small_codes", "encode"],
    "shortened_decodes": ["small_codes", "encode"],
    "tied_decodes": ["small_codes"],
    "lanes_wide_decodes": ["small_codes"],
    "eight_layer_decodes": ["small_codes"],
    "rank_below_p": ["small_codes"],
    "wrap_z63": ["throughput", "awgn_decode", "back_to_back"],
    "column_in_consecutive_layers": ["small_codes", "throughput", "awgn_decode"],
    "reload_with_jobs_queued": ["load_cpl_full"],
    "llr_error_mid_fetch": ["axi_err_llr"],
    "app_write_at_phase2_read": ["throughput", "back_to_back"],
    "one_port_write_between_reads": ["throughput", "back_to_back"],
    "output_read_held_by_init": ["init_slow_output", "back_to_back", "init_lengths"],
    "init_after_max_iter_drain": ["short_after_long", "back_to_back", "init_lengths"],
    "decode_read_after_init": ["init_lengths", "short_after_long"],
    "phase1_held_by_check_nodes": ["small_codes", "init_lengths", "short_after_long"],
    "bubble_during_output": ["bubble_field_change", "handover_bubble", "axi_err_llr", "dec_enc_dec", "bad_code"],
    "field_change_during_output": ["bubble_field_change", "mixed_fields", "init_slow_output", "small_codes"],
    "gf16_decode_jobs": ["mixed_fields", "small_codes"],
    "gf32_decode_jobs": ["mixed_fields", "small_codes"],
    "gf64_decode_jobs": ["mixed_fields", "small_codes", "awgn_decode"],
}

# Cover points that the test plan expects of the build with two pipelines, which runs the whole suite too
EXPECTED_COVER_PIPES2 = {
    "multiple_reads_open": ["back_to_back", "throughput2", "et_alternate"],
    "reads_at_limit": ["read_limit"],
    "interleaved_read_beats": ["awgn_decode", "harq", "small_codes"],
    "four_slots_in_flight": ["small_codes"],
    "punctured_decodes": ["small_codes", "encode"],
    "shortened_decodes": ["small_codes", "encode"],
    "tied_decodes": ["small_codes"],
    "lanes_wide_decodes": ["small_codes"],
    "eight_layer_decodes": ["small_codes"],
    "rank_below_p": ["small_codes"],
    "decode_read_after_init": ["init_lengths", "short_after_long"],
    "phase1_held_by_check_nodes": ["small_codes", "init_lengths", "short_after_long"],
    "zero_strobe_beats": ["axi_err_wstrb"],
    "read_slverr": ["axi_err_llr", "axi_err_aw"],
    "read_decerr": ["axi_err_llr"],
    "write_slverr": ["axi_err_out", "axi_err_aw"],
    "write_decerr": ["axi_err_out"],
    "fetch_slverr": ["fetch_err"],
    "fetch_decerr": ["fetch_err"],
    "completion_slverr": ["cpl_err", "fields_cpl_full"],
    "completion_decerr": ["cpl_err"],
    "error_with_writes_open": ["axi_err_aw"],
    "load_busy_reads": ["commit_behind_full", "load_cpl_full"],
    "completion_ring_full": ["load_cpl_full", "fields_cpl_full"],
    "completion_ring_wraps": ["load_cpl_full", "fields_cpl_full"],
    "job_table_full": ["commit_behind_full", "load_cpl_full"],
    "wrap_z63": ["throughput2", "back_to_back"],
    "column_in_consecutive_layers": ["throughput2"],
    "reload_with_jobs_queued": ["load_cpl_full"],
    "llr_error_mid_fetch": ["axi_err_llr"],
    "app_write_at_phase2_read": ["throughput2", "back_to_back"],
    "one_port_write_between_reads": ["throughput2", "back_to_back"],
    "output_read_held_by_init": ["cpl_err", "init_slow_output", "layer_hazard"],
    "init_after_max_iter_drain": ["back_to_back", "throughput2", "fields_cpl_full"],
    "bubble_during_output": ["bubble_field_change", "handover_bubble", "axi_err_llr", "dec_enc_dec", "bad_code"],
    "field_change_during_output": ["bubble_field_change", "mixed_fields", "fields_cpl_full"],
    "dispatch_beside_output": ["dispatch_beside_output"],
    "gf16_decode_jobs": ["mixed_fields", "small_codes"],
    "gf32_decode_jobs": ["mixed_fields", "small_codes"],
    "gf64_decode_jobs": ["mixed_fields", "small_codes", "awgn_decode"],
}

# Fewest hits of a cover point that one test of the build with two pipelines must reach in its own run
COVER_MINIMUM_PIPES2 = {
    ("dispatch_beside_output", "dispatch_beside_output"): 4,
}

# Cover points that the test plan expects of the GF(256) build
EXPECTED_COVER_GF256 = {
    "nm_eff_below_nm": ["fields256", "mixed256"],
    "ties_all_256": ["punct256"],
    "punctured_decodes": ["punct256", "fields256"],
    "shortened_decodes": ["short256", "fields256"],
    "gf16_decodes": ["fields256", "mixed256"],
    "gf32_decodes": ["fields256", "mixed256"],
    "gf64_decodes": ["fields256", "mixed256", "throughput256_g64"],
    "gf128_decodes": ["fields256", "gf128_codes", "mixed256"],
    "gf256_decodes": ["fields256", "gf256_codes", "punct256", "short256", "rank256", "mixed256"],
    "gf128_encodes": ["gf128_codes"],
    "gf256_encodes": ["gf256_codes"],
    "rank_below_p": ["rank256", "fields256"],
    "llr_error_mid_fetch": ["axi_err_llr256"],
    "read_slverr": ["axi_err_llr256"],
    "read_decerr": ["axi_err_llr256"],
    "wrap_z63": ["throughput256", "gf256_codes", "gf128_codes"],
    "stored_below_nm": ["fields256", "mixed256"],
    "rank_below_8": ["rank256", "axi_err_llr256"],
    "tied_all_256": ["punct256", "fields256"],
    "gf16_decode_jobs": ["fields256", "mixed256"],
    "gf32_decode_jobs": ["fields256", "mixed256"],
    "gf64_decode_jobs": ["fields256", "mixed256", "throughput256_g64"],
    "gf128_decode_jobs": ["fields256", "gf128_codes", "mixed256"],
    "gf256_decode_jobs": ["fields256", "gf256_codes", "punct256", "short256", "rank256", "mixed256"],
}

# Only GF(256) jobs run in rank256, so its own count of rank_below_p shows a GF(256) row of rank below 8
COVER_MINIMUM_GF256 = {
    ("rank256", "rank_below_p"): 1,
}

# Test that measures the throughput of the build with two pipelines, and its target
THROUGHPUT_PIPES2 = "throughput2"
TARGET_PIPES2 = 16000

# Tests that measure the throughput of the GF(256) build, and its target
THROUGHPUT_GF256 = ("throughput256", "throughput256_g64")
TARGET_GF256 = 32000

TALLY = re.compile(r"^(\d+) passed, (\d+) failed$")
COVER = re.compile(r"^cover: (\w+) (\d+)$")
FIGURE = re.compile(r"^throughput: ([0-9.]+) cycles per codeword")


PREFIX = {1: "test_top", 2: "test_top2", "gf256": "test_top256"}
prefix = PREFIX[1]


def log(text):
    print(f"{prefix}: {text}", flush=True)


def read_text(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        return None


def summarize(directory, name):
    """Result of one run: passed, checks text, wall seconds, cycles, figure and cover counts."""
    result = {"name": name, "passed": False, "tally": "no tally", "wall": None, "start": None,
              "end": None, "cycles": "-", "figure": "", "cover": {}, "reason": ""}
    text = read_text(os.path.join(directory, f"{name}.log"))
    status = read_text(os.path.join(directory, f"{name}.status"))
    times = read_text(os.path.join(directory, f"{name}.time"))
    if times is not None and len(times.split()) == 2:
        start, end = (int(value) for value in times.split())
        result.update(start=start, end=end, wall=(end - start) / 1000.0)
    if text is None or status is None:
        result["reason"] = "log or exit status missing"
        return result
    tally = None
    for line in text.splitlines():
        line = line.strip()
        match = TALLY.match(line)
        if match:
            tally = (int(match.group(1)), int(match.group(2)))
        match = COVER.match(line)
        if match:
            result["cover"][match.group(1)] = int(match.group(2))
        match = FIGURE.match(line)
        if match:
            result["figure"] = f"{match.group(1)} cycles per codeword"
        if line.startswith(f"{name}: ") and line.endswith(" cycles"):
            result["cycles"] = line.split()[1]
    code = status.strip()
    if tally is None:
        result["reason"] = f"no tally line, exit status {code}"
    else:
        result["tally"] = f"{tally[0]} passed, {tally[1]} failed"
        if tally[1] != 0:
            result["reason"] = f"{tally[1]} checks failed"
        elif code != "0":
            result["reason"] = f"exit status {code}"
        else:
            result["passed"] = True
    if not result["passed"] and code == "124":
        result["reason"] += ", wall-clock limit reached"
    return result


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--known", default="")
    parser.add_argument("--pipes", type=int, choices=(1, 2), default=1, help="decode pipelines of the build")
    parser.add_argument("--build", choices=("default", "gf256"), default="default", help="field envelope of the build")
    parser.add_argument("--all-cover", action="store_true", help="fail on a cover point that none of the tests can hit")
    args = parser.parse_args(argv)
    expected_cover = EXPECTED_COVER_PIPES2 if args.pipes == 2 else EXPECTED_COVER
    cover_minimum = COVER_MINIMUM_PIPES2 if args.pipes == 2 else {}
    global prefix
    prefix = PREFIX[args.pipes]
    if args.build == "gf256":
        expected_cover = EXPECTED_COVER_GF256
        cover_minimum = COVER_MINIMUM_GF256
        prefix = PREFIX["gf256"]
    tests = args.tests.split()
    known = set(args.known.split())
    results = [summarize(args.dir, name) for name in tests]

    # One line per test
    log(f"{'test':<20} {'result':<8} {'wall s':>7} {'cycles':>8}  checks")
    for result in results:
        wall = f"{result['wall']:.1f}" if result["wall"] is not None else "-"
        verdict = "pass" if result["passed"] else "FAIL"
        extra = f", {result['figure']}" if result["figure"] else ""
        log(f"{result['name']:<20} {verdict:<8} {wall:>7} {result['cycles']:>8}  {result['tally']}{extra}")

    # Results, known issues apart
    passed = 0
    failed = 0
    failed_known = set()
    for result in results:
        if result["passed"]:
            passed += 1
            if result["name"] in known:
                log(f"known issue {result['name']} passed, so it can leave TOPTB_KNOWN")
        elif result["name"] in known:
            failed_known.add(result["name"])
            log(f"known issue {result['name']} failed ({result['reason']})")
        else:
            failed += 1
            log(f"{result['name']} failed ({result['reason']}), see {args.dir}/{result['name']}.log")
    for name in known - set(tests):
        log(f"TOPTB_KNOWN names {name}, which is not a test")
        failed += 1

    # Cover points summed over the runs that passed
    totals = {}
    for result in results:
        if result["passed"]:
            for point, count in result["cover"].items():
                totals[point] = totals.get(point, 0) + count
    peak = max((result["cover"].get("reads_open_peak", 0) for result in results if result["passed"]),
               default=0)
    peak_all = max((result["cover"].get("reads_open_peak", 0) for result in results), default=0)
    log(f"cover: reads_open_peak {peak} (highest over the runs that passed, {peak_all} over all runs)")
    for point, hitters in expected_cover.items():
        total = totals.get(point, 0)
        if total > 0:
            log(f"cover: {point} {total}")
        elif not set(hitters) & set(tests) and args.all_cover:
            log(f"cover point {point} never hit, and none of {', '.join(hitters)} ran")
            failed += 1
        elif not set(hitters) & set(tests):
            log(f"cover point {point} not checked, because none of {', '.join(hitters)} ran")
        elif set(hitters) & set(tests) <= failed_known:
            ran = [name for name in hitters if name in tests]
            log(f"known issue: cover point {point} not hit, because {' '.join(ran)} failed")
        else:
            log(f"cover point {point} never hit (expected from {', '.join(hitters)})")
            failed += 1

    # Per-test minimum of a cover point, checked on the runs that passed
    for (name, point), minimum in cover_minimum.items():
        result = next((result for result in results if result["name"] == name), None)
        if result is None:
            log(f"minimum of {point} in {name} not checked, because {name} did not run")
            continue
        if not result["passed"]:
            continue
        count = result["cover"].get(point)
        if count is None:
            log(f"{name} passed but printed no count of {point}")
            failed += 1
        elif count < minimum:
            log(f"cover point {point} hit {count} times in {name}, below its minimum of {minimum}")
            failed += 1
        else:
            log(f"cover: {point} {count} in {name} (at least {minimum})")

    # Throughput of two pipelines, which a passing run must print
    if args.pipes == 2 and THROUGHPUT_PIPES2 in tests:
        result = next(result for result in results if result["name"] == THROUGHPUT_PIPES2)
        if result["figure"]:
            log(f"{THROUGHPUT_PIPES2}: {result['figure']} in steady state (target {TARGET_PIPES2})")
        if result["passed"] and not result["figure"]:
            log(f"{THROUGHPUT_PIPES2} passed but printed no throughput line")
            failed += 1

    # Throughput of the GF(256) build, which a passing run must print
    if args.build == "gf256":
        for name in THROUGHPUT_GF256:
            result = next((result for result in results if result["name"] == name), None)
            if result is None:
                continue
            if result["figure"]:
                log(f"{name}: {result['figure']} in steady state (target {TARGET_GF256})")
            if result["passed"] and not result["figure"]:
                log(f"{name} passed but printed no throughput line")
                failed += 1

    # Wall time
    walls = [result["wall"] for result in results if result["wall"] is not None]
    starts = [result["start"] for result in results if result["start"] is not None]
    ends = [result["end"] for result in results if result["end"] is not None]
    if walls:
        log(f"{len(walls)} runs took {sum(walls):.1f} s together, {(max(ends) - min(starts)) / 1000.0:.1f} s "
            f"from the first start to the last end")
    log(f"{len(tests)} tests, {len(failed_known)} known issues failed")
    print(f"{passed} passed, {failed} failed", flush=True)
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
