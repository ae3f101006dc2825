# Tests of the two-core cycle prediction

import math
import re

from nblmodel import codes, schedule

# Lines that the make rules parse
ONE_CORE = re.compile(r"^  ordering rule:.* = (\d+) per codeword")
TWO_CORES = re.compile(r"^  two cores, ordering rule:.* = (\d+) per codeword")
TARGET_TWO_CORES = 16000


def report_lines(**options):
    lines = []
    schedule.report("g64_r56", log=lines.append, **options)
    return lines


def parsed(lines, pattern):
    return [int(match.group(1)) for match in map(pattern.match, lines) if match]


def test_one_core_line_unchanged():
    lines = report_lines()
    assert parsed(lines, ONE_CORE) == [30352]
    assert any(line.startswith("  ordering rule: 29596 cycles decode") for line in lines)
    assert any(line.startswith("  table order: 31932 cycles decode") for line in lines)


def test_two_core_line_parsed_once():
    lines = report_lines()
    assert len(parsed(lines, TWO_CORES)) == 1
    assert parsed(report_lines(pipes=1), TWO_CORES) == []


def test_two_cores_halve_the_core_period():
    code = codes.by_name("g64_r56")
    one = schedule.predict(code, iterations=10)
    two = schedule.predict_pipes(code, pipes=2)
    assert two.decode == one.cycles
    assert two.init == 773
    assert two.stage == 567 * 16 + 40
    assert two.period == two.decode + two.init
    assert two.per_codeword == math.ceil(two.period / 2)
    assert two.per_codeword <= TARGET_TWO_CORES
    assert parsed(report_lines(), TWO_CORES) == [two.per_codeword]


def test_cores_alternate_and_stay_apart():
    two = schedule.predict_pipes(codes.by_name("g64_r56"), pipes=2, jobs=10)
    assert two.cores == [0, 1] * 5

    # The second core trails by one staging and one init
    offsets = [two.finish[j + 1] - two.finish[j] for j in range(0, 10, 2)]
    assert offsets == [two.stage + two.init] * 5


def test_one_core_matches_the_one_core_predictor():
    code = codes.by_name("g64_r56")
    one = schedule.predict_pipes(code, pipes=1)
    assert one.per_codeword == one.decode + one.init
    assert set(one.cores) == {0}


def test_front_end_limits_short_decodes():
    code = codes.by_name("g64_r56")

    # One iteration is shorter than the staging, which becomes the bottleneck
    short = schedule.predict_pipes(code, pipes=2, iterations=1)
    assert short.per_codeword == short.stage + short.init
    assert short.per_codeword > math.ceil((short.decode + short.init) / 2)
