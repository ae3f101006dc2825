# Block rows of degree 1

import os

import numpy as np
import pytest

import spec_ref
from nblmodel import cases, channel, codes, encoder, fixed
from nblmodel.gf import field

SAT = fixed.SAT
CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases")
LISTED = ["g64_z8_deg1_last", "g64_z8_deg1_first", "g64_z8_deg1_only"]


def _frame(code, ebn0, seed):
    rng = np.random.default_rng(seed)
    info = rng.integers(0, code.q, code.k)
    _, word = encoder.encode(code, info)
    llr = channel.quantize(channel.transmit(code, word, ebn0, rng, 0))
    return info, word, channel.staged_llrs(code, llr, 0, 0)


@pytest.mark.parametrize("name", LISTED)
def test_listed_codes_pass_the_commit_rules(name):
    code = codes.by_name(name)
    code.validate()
    assert 1 in code.degrees()
    assert code in codes.family()


def test_check_node_of_one_edge_forces_zero():
    # Build a row of one edge, decision at index 3, index 0 at 4 and index 5 at 9
    gf = field(4)
    values = np.full(gf.q, SAT, np.int64)
    values[3], values[0], values[5] = 0, 4, 9
    u = fixed.select(values)
    state = fixed.check_node([u], 4)
    assert state.syndrome == gf.poly_of[3]
    assert state.rank == 2
    assert state.min1[:2] == [4, 9]
    assert state.min2[:2] == [SAT, SAT]
    assert state.edge[:2] == [0, 0]

    # Recover 0 at the zero symbol and SAT at every other symbol
    c2v = fixed.recover(state, 3, 0)
    assert c2v[0] == 0
    assert all(c2v[1:] == SAT)

    # Take the zero symbol as the new APP decision
    app = fixed.select(values)
    new_app, full, flipped = fixed.vnu_phase2(app, 0, None, 0, 0, state, 3)
    assert flipped and new_app.decision() == 0
    assert full[0] == 0 and all(full[1:] == SAT)


@pytest.mark.parametrize("name", LISTED)
@pytest.mark.parametrize("nm, et", [(16, False), (8, True)])
def test_decoder_matches_plain_implementation(name, nm, et):
    code = codes.by_name(name)
    for seed, ebn0 in ((3, 3.0), (4, 4.5), (5, 7.0)):
        _, _, staged = _frame(code, ebn0, seed)
        result = fixed.decode(code, staged, 4, et, 0, 0, nm)
        status, iterations, changed, output, history = spec_ref.decode(code, staged.tolist(), 4, et, 0, 0, nm)
        assert (result.status, result.iterations, result.changed) == (status, iterations, changed)
        assert list(result.output) == output
        assert np.array_equal(result.decisions, np.array(history))


def test_row_of_degree_one_zeroes_its_symbols():
    code = codes.by_name("g64_z8_deg1_only")
    gf = field(code.p)
    for seed in range(4):
        info, _, staged = _frame(code, 3.0, seed)
        result = fixed.decode(code, staged, 4, True)

        # Check that the information column, in no check, keeps its channel decisions
        assert result.status == fixed.STATUS_OK and result.iterations <= 2
        assert list(result.output) == list(gf.poly_of[result.channel_decisions[: code.k]])
        assert result.changed == 0

        # Check that the parity column, alone in its check, decodes to zero
        assert not result.decisions[-1][code.k :].any()
        assert encoder.is_codeword(code, result.decisions[-1])


@pytest.mark.parametrize("name", LISTED)
def test_ok_on_a_row_of_degree_one_passes_galois(name):
    code = codes.by_name(name)
    ok = 0
    for seed in range(6):
        _, _, staged = _frame(code, 5.0, seed)
        result = fixed.decode(code, staged, 4, True)
        if result.status == fixed.STATUS_OK:
            assert encoder.is_codeword(code, result.decisions[-1])
            ok += 1
    assert ok > 0


@pytest.mark.parametrize("case", ["deg1_last", "deg1_first", "nm8_deg1_last", "nm8_deg1_first"])
def test_committed_cases_end_ok_and_max_iter(case):
    path = os.path.join(CASES, case, "expect.hex")
    if not os.path.exists(path):
        pytest.fail(f"missing {path}")
    jobs = codes.read_hex_words(os.path.join(CASES, case, "jobs.hex"))
    decodes = [word for word, job in zip(codes.read_hex_words(path), jobs) if job & 1 == cases.OP_DECODE]
    assert {word & 3 for word in decodes} == {fixed.STATUS_OK, fixed.STATUS_MAX_ITER}
    assert {(word >> 8) & 0xFF for word in decodes} >= {2, 4}
