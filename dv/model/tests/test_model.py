# Tests of the reference model

import os

import numpy as np
import pytest

import spec_ref
from nblmodel import accuracy, cases, channel, codes, encoder, fixed, schedule
from nblmodel.gf import field

SAT = fixed.SAT
REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
CASES = os.path.join(REPO, "dv", "tests", "cases")


def vector(p, entries, e=0, nm=16):
    """Truncated check-domain vector with LLR 0 at index `zero`, the listed
    {index: llr} entries and SAT elsewhere."""
    q = 1 << p
    values = np.full(q, SAT, np.int64)
    for index, llr in entries.items():
        values[index] = llr
    return fixed.select(values, e, nm)


# Fields and encoder

@pytest.mark.parametrize("p", [3, 4, 5, 6])
def test_power_order_matches_galois(p):
    gf = field(p)
    galois_field = gf.galois()
    alpha = galois_field(2)
    for i in range(1, gf.q):
        assert gf.poly_of[i] == int(alpha ** (i - 1))
    assert gf.poly_of[0] == 0
    for i in range(gf.q):
        for e in (0, 1, gf.q - 2):
            assert gf.div_exp(gf.mul_exp(i, e), e) == i


@pytest.mark.parametrize("code", codes.family(), ids=lambda c: c.name)
def test_encoder_words_pass_galois(code):
    rng = np.random.default_rng(5)
    for punct, short in ((0, 0), (1, 0), (0, 7), (1, 7)):
        # Leave out the pair that validation refuses on a code with K = Z (punct_cols x Z + short_syms above K)
        if punct * code.z + short > code.k:
            continue
        info = rng.integers(0, code.q, code.k - short)
        sent, word = encoder.encode(code, info, punct, short)
        assert encoder.is_codeword(code, word)
        assert len(sent) == code.n - punct * code.z - short
        broken = word.copy()
        broken[code.n - 1] = (broken[code.n - 1] % (code.q - 1)) + 1 if broken[code.n - 1] else 1
        assert not encoder.is_codeword(code, broken)


def test_table_files_round_trip(tmp_path):
    for code in codes.family():
        code.write(str(tmp_path))
        again = codes.load(str(tmp_path), code.name)
        assert (again.p, again.z, again.rows, again.cols) == (code.p, code.z, code.rows, code.cols)
        assert again.table_words() == code.table_words()


# Truncated vectors

def test_fill_value_and_unstored_flags():
    values = np.full(64, SAT, np.int64)
    values[[0, 5, 9]] = [0, 3, 7]
    values[10:23] = 20
    tvec = fixed.select(values, 0, 16)
    full, unstored = tvec.read()
    assert bin(tvec.mask).count("1") == 16
    assert tvec.fill() == 20
    assert full[0] == 0 and full[5] == 3 and full[9] == 7
    assert all(full[x] == 20 for x in range(64) if unstored[x])
    assert unstored.sum() == 48


def test_fill_is_zero_for_erasure():
    tvec = fixed.channel_vector([0] * 6, 6, kind=0)
    full, unstored = tvec.read()
    assert tvec.mask == 0xFFFF and tvec.decision() == 0
    assert not full.any()


def test_multiply_divide_round_trip():
    rng = np.random.default_rng(3)
    gf = field(6)
    for _ in range(50):
        values = rng.integers(0, SAT + 1, 64)
        values[rng.integers(64)] = 0
        values[rng.integers(64, size=3)] = 0
        tvec = fixed.select(values, int(rng.integers(63)), 16)
        e = int(rng.integers(63))
        rotated = tvec.multiply(e)
        assert rotated.divide(e) == tvec
        full, _ = tvec.read()
        full_rotated, _ = rotated.read()
        assert np.array_equal(full_rotated[gf.rot[e]], full)
        assert rotated.decision() == gf.rot[e][tvec.decision()]


def test_pack_round_trip():
    rng = np.random.default_rng(4)
    for nm in (8, 12, 16):
        values = rng.integers(0, SAT + 1, 64)
        values[7] = 0
        tvec = fixed.select(values, 0, nm)
        word = tvec.pack(64)
        assert word < (1 << fixed.TVec.pack_width(nm, 64))
        assert fixed.TVec.unpack(word, 64, nm) == tvec


def test_select_ties_use_variable_domain_priority():
    gf = field(6)
    e = 10
    # Two check-domain symbols tie at 0; the one with the lower variable index wins
    a_var, b_var = 3, 60
    values = np.full(64, 9, np.int64)
    values[gf.rot[e][a_var]] = 0
    values[gf.rot[e][b_var]] = 0
    tvec = fixed.select(values, e, 16)
    assert tvec.decision() == gf.rot[e][a_var]
    # The same vector in the variable domain designates the same symbol
    assert tvec.divide(e).decision() == a_var


def test_channel_vector():
    gf = field(4)
    llr = [5, -3, 0, -32]
    full = fixed.channel_full(llr, 4)
    hard = 0b1010
    assert full[gf.index_of[hard]] == 0
    assert full[gf.index_of[hard ^ 0b0001]] == 5
    assert full[gf.index_of[hard ^ 0b1000]] == 32
    assert full[gf.index_of[hard ^ 0b1001]] == 37
    assert full[gf.index_of[hard ^ 0b1011]] == 40
    tvec = fixed.channel_vector(llr, 4)
    # Bit 2 is 0, so hard and hard ^ 0b0100 tie at 0 and the lower index wins
    tied = [gf.index_of[hard], gf.index_of[hard ^ 0b0100]]
    assert tvec.decision() == min(tied)
    shortened = fixed.channel_vector(llr, 6, kind=2)
    assert shortened.mask == 0xFFFF and shortened.decision() == 0
    assert shortened.llr == [SAT] * 15
    punctured = fixed.channel_vector([-9] * 6, 6, kind=1)
    assert punctured.mask == 0xFFFF and punctured.decision() == 0 and punctured.llr == [0] * 15


# Check node, hand-checked

def test_check_node_rank_below_p_and_own_edge():
    us = [vector(4, {0: 0, 1: 5}), vector(4, {0: 0, 2: 7}), vector(4, {0: 0, 5: 9, 1: 12})]
    state = fixed.check_node(us, 4)
    assert state.syndrome == 0 and state.rank == 2
    assert state.basis == [1, 2]
    assert state.coord == [1, 2, 4, 8]
    assert state.min1 == [5, 7, 0, 0]
    # Delta 3 from edge 2 (9) reaches both elements without their own edges
    assert state.min2 == [9, 9, 0, 0]
    assert state.edge == [0, 1, 0, 0]
    gf = field(4)
    by_delta = lambda out: {d: int(out[gf.index_of[d]]) for d in (0, 1, 2, 3, 4)}
    assert by_delta(fixed.recover(state, 0, 0)) == {0: 0, 1: 9, 2: 7, 3: 9, 4: SAT}
    assert by_delta(fixed.recover(state, 0, 1)) == {0: 0, 1: 5, 2: 9, 3: 9, 4: SAT}
    assert by_delta(fixed.recover(state, 0, 2)) == {0: 0, 1: 5, 2: 7, 3: 7, 4: SAT}


def test_check_node_edge_owning_two_elements():
    # Edge 0 owns deltas 1 and 2; edge 1 offers delta 3 at 20 and delta 1 at 30
    us = [vector(4, {0: 0, 1: 4, 2: 6}), vector(4, {0: 0, 5: 20, 1: 30}), vector(4, {0: 0, 2: 25})]
    state = fixed.check_node(us, 4)
    assert state.basis == [1, 2, 3][:state.rank] and state.rank == 2
    assert state.edge[:2] == [0, 0] and state.min1[:2] == [4, 6]
    # Element 0: delta 1 gives min2 30, delta 3 gives 20; element 1: delta 2 gives 25, delta 3 20
    assert state.min2[:2] == [20, 20]
    gf = field(4)
    out = fixed.recover(state, 0, 0)
    assert [int(out[gf.index_of[d]]) for d in (1, 2, 3)] == [20, 20, 20]


def test_check_node_coordinates():
    gf = field(4)
    us = [vector(4, {0: 0, gf.index_of[3]: 4}), vector(4, {0: 0, gf.index_of[5]: 6}), vector(4, {0: 0})]
    state = fixed.check_node(us, 4)
    assert state.basis == [3, 5] and state.rank == 2
    assert state.coord == [4, 5, 6, 8]
    out = fixed.recover(state, 0, 2)
    assert [int(out[gf.index_of[d]]) for d in (6, 3, 5, 1)] == [6, 4, 6, SAT]


def test_check_node_ties_do_not_change_outputs():
    us = [vector(4, {0: 0, 1: 5}), vector(4, {0: 0, 1: 5, 2: 8}), vector(4, {0: 0, 2: 9})]
    forward = fixed.check_node(us, 4, order=[0, 1, 2])
    backward = fixed.check_node(us, 4, order=[2, 1, 0])
    assert forward.min1 == backward.min1 and forward.min2 == backward.min2
    assert forward.edge[0] == 0 and backward.edge[0] == 1
    for n in range(3):
        assert np.array_equal(fixed.recover(forward, 0, n), fixed.recover(backward, 0, n))


def test_check_node_syndrome_and_decisions():
    # Edge 0 decides index 2 (poly 2) with index 0 at LLR 3; the others decide 0
    us = [vector(4, {2: 0, 0: 3}), vector(4, {0: 0}), vector(4, {0: 0})]
    state = fixed.check_node(us, 4)
    assert state.syndrome == 2 and state.rank == 1
    assert fixed.recover(state, 0, 1)[0] == 3
    own = fixed.recover(state, 2, 0)
    assert own[2] == SAT and own[0] == 0


def test_state_pack_width():
    us = [vector(6, {0: 0, 1: 5}), vector(6, {0: 0, 2: 7})]
    state = fixed.check_node(us, 6)
    assert fixed.State.pack_width(6) == 147
    assert state.pack(6) < (1 << 147)


# Variable node

def test_vnu_first_iteration_passes_app_through():
    gf = field(6)
    rng = np.random.default_rng(8)
    values = rng.integers(0, SAT + 1, 64)
    values[11] = 0
    app = fixed.select(values, 0, 16)
    u_check, truncated, y = fixed.vnu_phase1(app, 5)
    full, _ = app.read()
    assert np.array_equal(u_check[gf.rot[5]], full)
    assert y == gf.rot[5][app.decision()]


def test_vnu_saturation_aware_subtraction():
    a = np.array([0, SAT, 10] + [SAT] * 13)
    app = fixed.select(a, 0, 16)
    us = [vector(4, {0: 0, 1: 60, 2: 4}), vector(4, {0: 0, 1: 61, 2: 6})]
    state = fixed.check_node(us, 4)
    u_check, _, _ = fixed.vnu_phase1(app, 0, state, 0, 0)
    c2v = fixed.recover(state, 0, 0)
    assert c2v[1] == 61 and c2v[2] == 6
    raw = np.where(a == SAT, a, a - c2v)
    assert np.array_equal(u_check, np.minimum(SAT, raw - raw.min()))
    assert u_check[1] == SAT and u_check[2] == 4


def test_vnu_phase2_adds_new_message():
    us = [vector(4, {0: 0, 1: 5}), vector(4, {0: 0, 2: 7})]
    state = fixed.check_node(us, 4)
    app = fixed.select(np.array([0, 2, 3] + [40] * 13), 0, 16)
    new_app, full, flip = fixed.vnu_phase2(app, 0, None, 0, 0, state, 0)
    c2v = fixed.recover(state, 0, 0)
    w = np.array([0, 2, 3] + [40] * 13) + c2v
    assert np.array_equal(full, np.minimum(SAT, w - w.min()))
    assert not flip


def test_vnu_phase2_keeps_saturated_sums():
    u = np.array([0, 5, SAT, SAT] + [SAT] * 12)
    c2v = np.array([5, 0, 0, 3] + [0] * 12)
    app = fixed.vnu_app_k(u, c2v, np.arange(16), 16)
    assert list(app[:4]) == [0, 0, SAT, SAT]
    renormalized = fixed.vnu_app_k(u, c2v, np.arange(16), 16, fixed.VARIANT_RENORM_SAT)
    assert list(renormalized[:4]) == [0, 0, SAT - 5, SAT - 2]


# Decoder

def _frame(code, ebn0, seed, punct=0, short=0, zero_fraction=0.0):
    rng = np.random.default_rng(seed)
    info = rng.integers(0, code.q, code.k - short)
    sent, word = encoder.encode(code, info, punct, short)
    llr = channel.quantize(channel.transmit(code, word, ebn0, rng, punct))
    llr[rng.random(llr.shape) < zero_fraction] = 0
    return info, word, channel.staged_llrs(code, llr, punct, short)


@pytest.mark.parametrize("name, ebn0, punct, short, nm, zeros", [
    ("g16_z8_r1", 3.0, 0, 0, 16, 0.3),
    ("g32_z8_r2", 4.0, 0, 3, 16, 0.0),
    ("g64_z8_r1", 5.0, 1, 0, 16, 0.2),
    ("g32_z31", 4.0, 1, 10, 12, 0.1),
    ("g16_z15", 4.0, 0, 0, 8, 0.0),
])
def test_decoder_matches_plain_implementation(name, ebn0, punct, short, nm, zeros):
    code = codes.by_name(name)
    _, _, staged = _frame(code, ebn0, 17, punct, short, zeros)
    result = fixed.decode(code, staged, 3, False, punct, short, nm)
    status, iterations, changed, output, history = spec_ref.decode(code, staged.tolist(), 3, False, punct, short, nm)
    assert (result.status, result.iterations, result.changed) == (status, iterations, changed)
    assert list(result.output) == output
    assert np.array_equal(result.decisions, np.array(history))


def test_decoder_ok_passes_galois():
    checked = 0
    for name in ("g16_z8_r1", "g64_z8_r1", "g16_z15", "g32_z31"):
        code = codes.by_name(name)
        for seed in range(4):
            _, _, staged = _frame(code, 7.0, seed)
            result = fixed.decode(code, staged, 10, True)
            if result.status == fixed.STATUS_OK:
                assert encoder.is_codeword(code, result.decisions[-1])
                checked += 1
    assert checked > 0


def test_decoder_stays_on_codeword_without_early_termination():
    code = codes.by_name("g16_z15")
    for seed in range(4):
        _, word, staged = _frame(code, 4.0, seed)
        result = fixed.decode(code, staged, 10, False)
        assert np.array_equal(result.decisions[-1], word)


def test_all_zero_llrs_decode_to_a_codeword():
    code = codes.by_name("g32_z8_r2")
    result = fixed.decode(code, np.zeros((code.n, code.p), np.int64), 5, True)
    assert result.status == fixed.STATUS_OK and result.iterations == 1
    assert not result.decisions[-1].any()


# Committed case files

def _read(path):
    return codes.read_hex_words(path)


@pytest.mark.parametrize("case", ["core_g32_z8_r2", "tie_g16_z8_r1", "mixed_g64_z21", "enc_small", "deg1_first",
                                  "nm8_deg1_only"])
def test_committed_case_matches_model(case):
    directory = os.path.join(CASES, case)
    if not os.path.isdir(directory):
        pytest.fail(f"missing case folder {directory}")
    name = next(s for s in cases.case_specs() if s.name == case).code
    code = codes.by_name(name)
    assert _read(os.path.join(directory, "code.hex")) == code.table_words()
    (nm,) = _read(os.path.join(directory, "nm.hex"))
    jobs = _read(os.path.join(directory, "jobs.hex"))
    shorts = _read(os.path.join(directory, "short.hex"))
    staged = iter(_read(os.path.join(directory, "staged.hex")))
    llr_bytes = iter(_read(os.path.join(directory, "llr.hex")))
    info_bytes = iter(_read(os.path.join(directory, "info.hex")))
    outs = iter(_read(os.path.join(directory, "out.hex")))
    expects = _read(os.path.join(directory, "expect.hex"))
    for job, short, expect in zip(jobs, shorts, expects):
        op, et, max_iter, punct = job & 1, (job >> 1) & 1, (job >> 8) & 0xFF, (job >> 16) & 0x3F
        if op == cases.OP_ENCODE:
            info = [next(info_bytes) for _ in range(code.k - short)]
            sent, word = encoder.encode(code, np.array(info), punct, short)
            assert encoder.is_codeword(code, word)
            assert [next(outs) for _ in range(len(sent))] == list(sent)
            continue
        raw = np.array([next(staged) for _ in range(code.n * code.p)], np.int64)
        signed = ((raw + 32) & 0x3F) - 32
        mask = encoder.transmitted_mask(code, punct, short)
        sent = signed.reshape(code.n, code.p)[mask].reshape(-1)
        assert [((next(llr_bytes) + 32) & 0x3F) - 32 for _ in range(sent.size)] == list(sent)
        result = fixed.decode(code, signed.reshape(code.n, code.p), max_iter, bool(et), punct, short, nm)
        assert expect == result.status | (result.iterations << 8) | (result.changed << 16)
        assert [next(outs) for _ in range(code.k - short)] == list(result.output)


# Replay frames

def test_frames_carry_the_information_sent(tmp_path):
    code = codes.by_name("g16_z8_r1")
    count = 4
    frames = cases.write_frames(code.name, 8.0, count, 9, str(tmp_path), log=lambda text: None, processes=1)
    sent = _read(os.path.join(tmp_path, "tx_info.hex"))
    llr = _read(os.path.join(tmp_path, "llr.hex"))
    outs = _read(os.path.join(tmp_path, "out.hex"))
    expects = _read(os.path.join(tmp_path, "expect.hex"))
    assert len(sent) == count * code.k
    for index, frame in enumerate(frames):
        info = sent[index * code.k : (index + 1) * code.k]
        assert info == list(frame.info)

        # Check the information against the signs of the channel LLRs, bit 0 sent as +1
        _, word = encoder.encode(code, np.array(info))
        raw = np.array(llr[index * code.n * code.p : (index + 1) * code.n * code.p], np.int64)
        signed = ((raw + 32) & 0x3F) - 32
        bits = channel.bits_of(code, word).reshape(-1)
        assert np.mean((signed < 0) == (bits == 1)) > 0.9

        # At 8 dB every frame decodes to the word sent
        assert expects[index] & 3 == fixed.STATUS_OK
        assert outs[index * code.k : (index + 1) * code.k] == info


def test_committed_cases_carry_no_information_sent():
    folders = [name for name in os.listdir(CASES) if os.path.isdir(os.path.join(CASES, name))]
    assert folders
    assert not [name for name in folders if os.path.exists(os.path.join(CASES, name, "tx_info.hex"))]


# Schedule

def test_ordering_rule_places_feeding_columns():
    code = codes.by_name("g64_r56")
    orders = schedule.phase_orders(code, 8, True)
    for layer in range(code.rows):
        entries = code.layer(layer)
        phase1, phase2 = orders[layer]
        assert sorted(phase1) == list(range(len(entries))) == sorted(phase2)
        feeds = schedule.feeding_columns(code, layer, 8)
        head = [entries[n].col for n in phase2[: len(feeds)]]
        assert set(head) == feeds
        fed = schedule.feeding_columns(code, (layer - 1) % code.rows, 8)
        tail = [entries[n].col for n in phase1[len(phase1) - len(fed):]] if fed else []
        assert set(tail) == fed


def test_group_symbols_wrap():
    assert schedule.group_symbols(63, 8, 7, 60) == {(56 + l + 60) % 63 for l in range(7)}
    assert len(schedule.group_symbols(63, 8, 7, 0)) == 7


# Own-edge second-value options (experimental variant bits)

def test_second_value_options_hand_checked():
    # Edge 2 offers delta 3 at 9, which reaches delta 1 and delta 2 without edges 0 and 1
    us = [vector(4, {0: 0, 1: 5}), vector(4, {0: 0, 2: 7}), vector(4, {0: 0, 5: 9, 1: 12})]
    expected = {0: [9, 9], fixed.VARIANT_OWN_MIN2: [12, SAT], fixed.VARIANT_REPLACE_TOP: [12, 9],
                fixed.VARIANT_REPLACE_ANY_EDGE: [9, 9], fixed.VARIANT_BOUNDED: [7, 7]}
    for variant, second in expected.items():
        state = fixed.check_node(us, 4, variant=variant)
        assert state.rank == 2 and state.min1 == [5, 7, 0, 0] and state.edge == [0, 1, 0, 0]
        assert state.min2 == second + [0, 0]
        assert state.pack(6) < (1 << fixed.State.pack_width(6))
    gf = field(4)
    state = fixed.check_node(us, 4, variant=fixed.VARIANT_OWN_MIN2)
    by_delta = lambda out: {d: int(out[gf.index_of[d]]) for d in (0, 1, 2, 3, 4)}
    assert by_delta(fixed.recover(state, 0, 0)) == {0: 0, 1: 12, 2: 7, 3: 12, 4: SAT}
    assert by_delta(fixed.recover(state, 0, 1)) == {0: 0, 1: 5, 2: SAT, 3: SAT, 4: SAT}


def _random_row(rng, p, dc):
    q = 1 << p
    us = []
    for _ in range(dc):
        values = rng.integers(1, 40, q)
        values[rng.integers(0, q)] = 0
        us.append(fixed.select(values, int(rng.integers(0, q - 1)), 16))
    return us


def test_replace_matches_exchange_for_one_owned_element():
    rng = np.random.default_rng(5)
    compared = 0
    for p, dc in ((4, 6), (5, 8), (6, 12)):
        gf = field(p)
        for _ in range(30):
            us = _random_row(rng, p, dc)
            state = fixed.check_node(us, p)
            spec = state
            t1, t2, te = (np.asarray(t, np.int64) for t in (spec.table_min1, spec.table_min2, spec.table_edge))
            coord = np.asarray(spec.coord, np.int64)
            edge = np.asarray(spec.edge, np.int64)
            rep_coord, rep_value = fixed.exchange_k(spec.rank, coord, edge, t1, t2, te, p, gf.q)
            assert list(rep_value[:spec.rank]) == state.min2[:spec.rank]
            for n in range(dc):
                if sum(1 for k in range(spec.rank) if spec.edge[k] == n) != 1:
                    continue
                y = us[n].decision()
                exact = fixed.recover_exchange_k(spec.syndrome, spec.rank, coord,
                                                 np.asarray(spec.min1, np.int64), edge, rep_coord,
                                                 rep_value, gf.poly_of[y], n, p, gf.q, gf.poly_of)
                assert np.array_equal(fixed.recover(state, y, n), exact)
                compared += 1
    assert compared > 20


def test_second_value_bounds():
    rng = np.random.default_rng(9)
    for _ in range(40):
        us = _random_row(rng, 6, 10)
        spec = fixed.check_node(us, 6)
        own = fixed.check_node(us, 6, variant=fixed.VARIANT_OWN_MIN2)
        top = fixed.check_node(us, 6, variant=fixed.VARIANT_REPLACE_TOP)
        bounded = fixed.check_node(us, 6, variant=fixed.VARIANT_BOUNDED)
        largest = max(spec.min1[: spec.rank], default=0)
        for k in range(spec.rank):
            assert spec.min1[k] <= spec.min2[k] <= top.min2[k] <= own.min2[k]
            assert bounded.min2[k] == min(own.min2[k], largest)


@pytest.mark.parametrize("variant", [0, fixed.VARIANT_BOUNDED])
def test_second_value_options_decode_clean_frames(variant):
    code = codes.by_name("g64_z21")
    for seed in range(2):
        info, _, staged = _frame(code, 7.0, seed)
        result = fixed.decode(code, staged, 10, True, variant=variant)
        assert result.status == fixed.STATUS_OK
        assert encoder.is_codeword(code, result.decisions[-1])
        assert np.array_equal(result.output, info)


def _former_replace(state, p):
    """Second values as the replacement option computed them before it became
    the specification: a search over every delta with its coordinates rebuilt
    bit by bit."""
    q = 1 << p
    second = list(state.min2)
    for k in range(state.rank):
        best = SAT
        for d in range(1, q):
            c = 0
            for i in range(p):
                if (d >> i) & 1:
                    c ^= state.coord[i]
            if not (c >> k) & 1:
                continue
            own = state.table_edge[d] == state.edge[k]
            value = state.table_min2[d] if own else state.table_min1[d]
            best = min(best, value)
        second[k] = best
    return second


def test_default_equals_former_replacement_option():
    rng = np.random.default_rng(23)
    owners_of_two = 0
    for p, dc in ((4, 4), (4, 8), (5, 6), (5, 12), (6, 4), (6, 12), (6, 24)):
        for _ in range(40):
            us = _random_row(rng, p, dc)
            state = fixed.check_node(us, p)
            assert state.min2 == _former_replace(state, p)
            edges = [state.edge[k] for k in range(state.rank)]
            owners_of_two += any(edges.count(n) >= 2 for n in set(edges))
    assert owners_of_two > 10


# Punctured-symbol options (experimental variant bits)

def test_erased_edge_reads_the_other_edges():
    rng = np.random.default_rng(31)
    for p, dc in ((4, 5), (5, 8), (6, 12), (6, 24)):
        gf = field(p)
        for _ in range(20):
            us = _random_row(rng, p, dc)
            erased = int(rng.integers(0, dc))
            us[erased] = fixed.channel_vector([0] * p, p, kind=1)
            spec = fixed.check_node(us, p)
            state = fixed.check_node(us, p, variant=fixed.VARIANT_ERASED_BASIS)
            assert state.rank == p and state.min1 == [0] * p and state.edge == [erased] * p
            y = us[erased].decision()
            exact = fixed.recover_edge_basis_k(
                *(np.asarray(t, np.int64) for t in (spec.table_min1, spec.table_min2, spec.table_edge)),
                spec.syndrome, gf.poly_of[y], erased, p, gf.q, gf.poly_of)
            assert np.array_equal(fixed.recover(state, y, erased), exact)
            for n in range(dc):
                if n != erased:
                    assert not fixed.recover(state, us[n].decision(), n).any()
            assert state.pack(6) < (1 << fixed.State.pack_width(6))


def test_two_erased_edges_give_zero_messages():
    rng = np.random.default_rng(37)
    us = _random_row(rng, 6, 10)
    us[2] = us[7] = fixed.channel_vector([0] * 6, 6, kind=1)
    state = fixed.check_node(us, 6, variant=fixed.VARIANT_ERASED_BASIS)
    for n in range(10):
        assert not fixed.recover(state, us[n].decision(), n).any()


def test_narrow_punctured_formats_fit_the_vector():
    width = fixed.TVec.pack_width(16, 64)
    rng = np.random.default_rng(41)
    for bits, step, nm in ((2, 4, 45), (3, 2, 30), (4, 2, 23), (4, 1, 23)):
        assert 64 + (nm - 1).bit_length() + bits * (nm - 1) <= width
        assert 64 + nm.bit_length() + bits * nm > width
        values = rng.integers(0, 40, 64)
        values[5] = 0
        app = values.copy()
        stored, decision = fixed.narrow_k(app, 64, bits, step, 16)
        assert stored.sum() == nm and decision == int(np.flatnonzero(values == 0)[0])
        kept = app[stored]
        assert kept.max() <= ((1 << bits) - 1) * step and not (kept % step).any()


def test_punctured_levels_keep_zeros():
    rng = np.random.default_rng(43)
    for count in (3, 7):
        values = rng.integers(0, 64, 64)
        values[[3, 9]] = 0
        out = fixed.levels_k(values, 64, count)
        assert np.array_equal(out == 0, values == 0)
        assert len(set(out[out > 0].tolist())) <= count


def test_regenerated_punctured_u_matches_whole_vectors():
    code = codes.by_name("g64_z21")
    for seed in range(6):
        _, _, staged = _frame(code, 3.0, seed, punct=1)
        whole = fixed.decode(code, staged, 10, True, 1, variant=fixed.VARIANT_DIAG_PUNCT_FULL)
        regen = fixed.decode(code, staged, 10, True, 1, variant=fixed.VARIANT_PUNCT_REGEN)
        assert whole.iterations == regen.iterations
        assert np.array_equal(whole.decisions, regen.decisions)


@pytest.mark.parametrize("variant", [
    "ERASED_BASIS", "ERASED_BASIS+PUNCT_FIRST_WHOLE", "PUNCT_FIRST_SKIP", "PUNCT_LLR4+PUNCT_STEP2",
    "PUNCT_LEVELS", "ERASED_BASIS+PUNCT_REGEN", "ERASED_BASIS+PUNCT_FIRST_WHOLE+PUNCT_SECOND_WHOLE"])
def test_punctured_options_decode_clean_frames(variant):
    code = codes.by_name("g64_z21")
    _, number = accuracy.parse_model("fixed:" + variant)
    for seed in range(2):
        info, _, staged = _frame(code, 7.0, seed, punct=1)
        result = fixed.decode(code, staged, 10, True, 1, variant=number)
        assert result.status == fixed.STATUS_OK
        assert encoder.is_codeword(code, result.decisions[-1])
        assert np.array_equal(result.output, info)


# Exit status of the accuracy command on given points

@pytest.mark.parametrize("fixed_fers, status", [
    ((0.1, 0.002), 0),
    ((0.9, 0.5), 1),
    ((0.2, 0.0), 1),
])
def test_accuracy_command_fails_on_a_miss(monkeypatch, capsys, fixed_fers, status):
    from nblmodel import __main__ as cli

    points = {"float": (0.1, 0.001), "fixed": fixed_fers}

    def fake_run_all(pool, args, scale, log):
        return [(model, ebn0, 100, round(fer * 100), fer, 1.0)
                for model in args.models for ebn0, fer in zip(args.ebn0, points[model])]

    monkeypatch.setattr(accuracy, "run_all", fake_run_all)
    assert cli.main(["accuracy", "--ebn0", "3", "4", "--frames", "100", "--processes", "1"]) == status
    out = capsys.readouterr().out
    assert ("accuracy: FAILED" in out) == (status != 0)
