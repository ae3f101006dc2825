# Tests of GF(128), GF(256) and the NM = 24 build

import os
import re

import galois
import numpy as np
import pytest

import spec_ref
from nblmodel import accuracy, cases, channel, codes, encoder, fixed, schedule
from nblmodel.gf import PRIMITIVE, field

SAT = fixed.SAT
WIDE_CODES = ["g256_r56", "g128_r56", "g256_z8_r1", "g256_z21", "g128_z8_r1", "g128_z21"]


# Fields

@pytest.mark.parametrize("p, poly", [(7, 0b10000011), (8, 0b100011101)])
def test_wide_fields_match_galois(p, poly):
    assert PRIMITIVE[p] == poly
    assert int(galois.GF(2**p).irreducible_poly) == poly
    gf = field(p)
    alpha = gf.galois()(2)
    for i in range(1, gf.q):
        assert gf.poly_of[i] == int(alpha ** (i - 1))
    for a in range(0, gf.q, 7):
        for b in range(0, gf.q, 5):
            product = gf.galois()(int(gf.poly_of[a])) * gf.galois()(int(gf.poly_of[b]))
            assert gf.poly_of[gf.mul(a, b)] == int(product)


# Codes

def test_reference_codes_have_the_default_shape():
    default = codes.by_name("g64_r56")
    for name, p in (("g256_r56", 8), ("g128_r56", 7)):
        code = codes.by_name(name)
        assert code.p == p
        assert (code.z, code.rows, code.cols, code.n, code.k) == (63, 4, 24, 1512, 1260)
        assert len(code.entries) == 90 == len(default.entries)
        assert code.degrees() == default.degrees()
        assert sum(code.degrees()) * code.z == 5670
        assert max(entry.exp for entry in code.entries) < code.q - 1


def test_wide_table_words_round_trip(tmp_path):
    for name in WIDE_CODES:
        code = codes.by_name(name)
        code.write(str(tmp_path))
        again = codes.load(str(tmp_path), name)
        assert (again.p, again.z, again.rows, again.cols) == (code.p, code.z, code.rows, code.cols)
        assert [(e.row, e.col, e.shift, e.exp) for e in again.entries] == \
            [(e.row, e.col, e.shift, e.exp) for e in code.entries]
    assert codes.by_name("g256_r56").geom_word() & 0xF == 8


# H c^T = 0 at p = 7 and 8

@pytest.mark.parametrize("name", WIDE_CODES)
def test_wide_encodes_and_decodes_pass_galois(name):
    code = codes.by_name(name)
    rng = np.random.default_rng(3)
    print(f"{name}: encode and decode, H c^T checked with galois")
    for punct, short in ((0, 0), (1, 0), (0, 40), (1, 40)):
        info = rng.integers(0, code.q, code.k - short)
        _, word = encoder.encode(code, info, punct, short)
        assert encoder.is_codeword(code, word)
        broken = word.copy()
        broken[code.k] = broken[code.k] % (code.q - 1) + 1
        assert not encoder.is_codeword(code, broken)
    ok = 0
    for seed in range(2 if code.n > 600 else 4):
        frame = cases.make_frame(code, cases.Job(ebn0=6.0, et=1), np.random.default_rng(seed), nm=24)
        if frame.result.status == fixed.STATUS_OK:
            assert encoder.is_codeword(code, frame.result.decisions[-1])
            ok += 1
    assert ok > 0


# NM_eff packing

def test_gf16_vector_on_nm24_is_stored_whole():
    rng = np.random.default_rng(8)
    values = rng.integers(0, SAT + 1, 16)
    values[3] = 0
    tvec = fixed.select(values, 0, 24)
    assert tvec.nm_eff == 16
    assert tvec.mask == 0xFFFF
    assert len(tvec.llr) == 23 and tvec.llr[15:] == [0] * 8
    assert tvec.fill() == max(tvec.llr[:15])
    full, unstored = tvec.read()
    assert np.array_equal(full, values) and not unstored.any()
    word = tvec.pack(256)
    assert fixed.TVec.pack_width(24, 256) == 399
    assert word < (1 << 399)
    assert (word >> (6 * 15)) & ((1 << 48) - 1) == 0
    assert fixed.TVec.unpack(word, 16, 24) == tvec

    # Unused entries are ignored by the reader
    dirty = word | (((1 << 48) - 1) << (6 * 15))
    assert fixed.TVec.unpack(dirty, 16, 24) == tvec


@pytest.mark.parametrize("p, nm", [(4, 24), (5, 24), (6, 24), (7, 24), (8, 24), (8, 16), (4, 16)])
def test_pack_round_trip_nm_eff(p, nm):
    q = 1 << p
    rng = np.random.default_rng(p * 100 + nm)
    values = rng.integers(0, SAT + 1, q)
    values[rng.integers(q)] = 0
    tvec = fixed.select(values, 0, nm)
    assert bin(tvec.mask).count("1") == min(nm, q)
    assert 0 <= tvec.dec < min(nm, q)
    word = tvec.pack(256)
    assert word < (1 << fixed.TVec.pack_width(nm, 256))
    assert fixed.TVec.unpack(word, q, nm) == tvec


def test_pack_refuses_a_field_above_the_build():
    tvec = fixed.select(np.arange(256) % 64, 0, 24)
    with pytest.raises(ValueError):
        tvec.pack(64)


def test_unused_entries_add_no_deviation():
    rng = np.random.default_rng(12)
    vectors = []
    for _ in range(5):
        values = rng.integers(0, 20, 16)
        values[rng.integers(16)] = 0
        vectors.append(fixed.select(values, 0, 24))
    state = fixed.check_node(vectors, 4)
    whole = fixed.check_node([fixed.select(v.read()[0], 0, 16) for v in vectors], 4)
    assert (state.syndrome, state.rank, state.coord, state.min1, state.min2, state.edge) == \
        (whole.syndrome, whole.rank, whole.coord, whole.min1, whole.min2, whole.edge)
    assert state.table_min1 == whole.table_min1


@pytest.mark.parametrize("name", ["g16_z8_r1", "g16_z15"])
def test_gf16_decodes_alike_at_nm16_and_nm24(name):
    code = codes.by_name(name)
    for seed in range(3):
        frame = cases.make_frame(code, cases.Job(ebn0=3.5, punct_cols=1, short_syms=5),
                                 np.random.default_rng(seed), nm=24)
        again = fixed.decode(code, frame.staged, 10, False, 1, 5, nm=16)
        assert (frame.result.status, frame.result.iterations, frame.result.changed) == \
            (again.status, again.iterations, again.changed)
        assert np.array_equal(frame.result.decisions, again.decisions)


def test_state_pack_width_gf256():
    assert fixed.State.pack_width(8) == 212
    values = np.full(256, SAT, np.int64)
    values[[0, 1, 2, 4, 8, 16, 32, 64, 128]] = [0, 1, 2, 3, 4, 5, 6, 7, 8]
    us = [fixed.select(values, 0, 24), fixed.select(np.roll(values, 3), 0, 24)]
    state = fixed.check_node(us, 8)
    assert state.pack(8) < (1 << 212)


# Channel scaling

def _sums(llr, p):
    gf = field(p)
    hard = sum(1 << b for b in range(p) if llr[b] < 0)
    return np.array([sum(abs(int(llr[b])) for b in range(p) if ((int(gf.poly_of[x]) ^ hard) >> b) & 1)
                     for x in range(gf.q)])


@pytest.mark.parametrize("p", [4, 5, 6, 7, 8])
def test_channel_sum_saturates_without_scaling(p):
    gf = field(p)
    rng = np.random.default_rng(p)
    for _ in range(20):
        llr = [int(v) for v in rng.integers(-32, 32, p)]
        full = fixed.channel_full(llr, p)
        assert np.array_equal(full, np.minimum(SAT, _sums(llr, p)))
        tvec = fixed.channel_vector(llr, p, nm=24)
        stored, val, decision = tvec.expanded()
        assert full[decision] == 0
        kept = sorted(range(gf.q), key=lambda x: (full[x], x))[: min(24, gf.q)]
        assert sorted(kept) == tvec.indices()
        assert all(val[x] == full[x] for x in kept)


def test_channel_sum_of_eight_bits_saturates():
    # Index 0 differs in all eight bits and is kept among the SAT ties by its priority
    full = fixed.channel_full([-32] * 8, 8)
    assert full[field(8).index_of[0xFF]] == 0
    assert full[0] == SAT
    stored, val, decision = fixed.channel_vectors(codes.by_name("g256_z21"),
                                                  np.full((168, 8), -32, np.int64), nm=24)
    assert (val[:, 0] == SAT).all()


def test_halved_channel_option_applies_above_gf64():
    bits = np.array([[-9, 4, 31, -32, 0, 7, -1, 2]] * 168, np.int64)
    plain = fixed.channel_vectors(codes.by_name("g256_z21"), bits, nm=24)
    halved = fixed.channel_vectors(codes.by_name("g256_z21"), bits, nm=24, variant=fixed.VARIANT_CHANNEL_HALF)
    full = fixed.channel_full(bits[0], 8)
    assert (plain[1][0][plain[0][0]] == full[plain[0][0]]).all()
    assert (halved[1][0][halved[0][0]] == np.minimum(SAT, _sums(bits[0], 8) >> 1)[halved[0][0]]).all()
    small = np.array([[-9, 4, 31, -32, 0, 7]] * 168, np.int64)
    code = codes.by_name("g64_z21")
    same = fixed.channel_vectors(code, small, variant=fixed.VARIANT_CHANNEL_HALF)
    assert all(np.array_equal(a, b) for a, b in zip(same, fixed.channel_vectors(code, small)))


# Against the plain implementation

@pytest.mark.parametrize("name, ebn0, punct, short, zeros", [
    ("g128_z8_r1", 5.0, 0, 0, 0.2),
    ("g256_z8_r1", 5.0, 1, 5, 0.1),
    ("g256_z8_r1", 4.0, 0, 0, 0.0),
])
def test_wide_decoder_matches_plain_implementation(name, ebn0, punct, short, zeros):
    code = codes.by_name(name)
    rng = np.random.default_rng(21)
    info = rng.integers(0, code.q, code.k - short)
    _, word = encoder.encode(code, info, punct, short)
    llr = channel.quantize(channel.transmit(code, word, ebn0, rng, punct))
    llr[rng.random(llr.shape) < zeros] = 0
    staged = channel.staged_llrs(code, llr, punct, short)
    result = fixed.decode(code, staged, 2, False, punct, short, 24)
    status, iterations, changed, output, history = spec_ref.decode(code, staged.tolist(), 2, False, punct,
                                                                   short, 24)
    assert (result.status, result.iterations, result.changed) == (status, iterations, changed)
    assert list(result.output) == output
    assert np.array_equal(result.decisions, np.array(history))


# Accuracy runs with a punctured block column

def test_punctured_column_ties_all_symbols_at_gf256():
    code = codes.by_name("g256_z21")
    stored, val, decision = fixed.channel_vectors(code, np.full((code.n, 8), -20, np.int64), 1, 0, 24)
    assert (stored[: code.z, :24]).all() and not (stored[: code.z, 24:]).any()
    assert (val[: code.z] == 0).all() and (decision[: code.z] == 0).all()
    assert decision[code.z] != 0


@pytest.mark.parametrize("model", ["float", "fixed"])
def test_accuracy_chunk_decodes_with_a_punctured_column_at_gf256(model):
    count, errors, iterations = accuracy.run_chunk(
        ("g256_z21", model, 5.0, [3, 0, 0], 4, 10, 1, channel.DEMAP_SCALE, 24, 0))
    assert (count, errors) == (4, 0)


# Committed cases of the GF(256) build

@pytest.mark.parametrize("name", ["nm24_g16_z8_r1", "nm24_harq_g256_z21", "nm24_rank_g256_z8_r1"])
def test_committed_gf256_case_matches_model(name, tmp_path):
    directory = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases", name)
    if not os.path.isdir(directory):
        pytest.fail(f"missing case folder {directory}")
    spec = {s.name: s for s in cases.gf256_build_specs()}[name]
    cases.build_case(spec, str(tmp_path), log=lambda text: None)
    for file_name in sorted(os.listdir(directory)):
        with open(os.path.join(directory, file_name)) as committed, open(tmp_path / file_name) as made:
            assert committed.read() == made.read(), f"{name}/{file_name} differs from the model"


def test_harq_case_pairs_fail_then_combine_to_ok():
    spec = {s.name: s for s in cases.gf256_build_specs()}["nm24_harq_g256_z21"]
    code = codes.by_name(spec.code)
    rng = np.random.default_rng(spec.seed)
    frames = []
    for job in spec.jobs:
        frames.append(cases.make_harq_frame(code, job, rng, frames[-1] if frames else None, 24))
    for first, second in zip(frames[::2], frames[1::2]):
        assert first.result.status == fixed.STATUS_MAX_ITER and not first.job.combine
        assert second.result.status == fixed.STATUS_OK and second.job.combine
        assert np.array_equal(second.result.output, first.info)


# Cycle prediction of the GF(256) build

def _shape(line):
    return re.sub(r"\d+(\.\d+)?", "#", re.sub(r"\[[\d, ]*\]", "[]", line))


@pytest.mark.parametrize("name", ["g256_r56", "g128_r56"])
def test_gf256_prediction_prints_the_default_lines(name):
    default, wide = [], []
    schedule.report("g64_r56", log=default.append, pipes=1, p1=24, p2=28, basis=60)
    schedule.report(name, log=wide.append, pipes=1, p1=24, p2=28, basis=60)
    assert [_shape(line) for line in wide] == [_shape(line) for line in default]
    assert wide[0].startswith(f"code {name}: Z=63, rows=4, dc=[21, 22, 23, 24], LANES=8, P1=24, P2=28, basis=60")
    per_codeword = [int(m.group(1)) for m in map(re.compile(r"^  ordering rule:.* = (\d+) per codeword").match, wide)
                    if m]
    assert len(per_codeword) == 1


def test_gf256_prediction_at_the_limits():
    prediction = schedule.predict(codes.by_name("g256_r56"), 8, 16, 20, 44, 10, True)
    assert prediction.ideal == 28800 and prediction.init == 756
    assert prediction.cycles + prediction.init == 30272
    deeper = schedule.predict(codes.by_name("g256_r56"), 8, 24, 28, 80, 10, True)
    assert deeper.cycles > prediction.cycles


def test_gf256_frames_carry_the_build(tmp_path):
    cases.write_frames("g256_z8_r1", 6.0, 2, 3, str(tmp_path), nm=24, trace=True, log=lambda text: None,
                       processes=1)
    assert codes.read_hex_words(str(tmp_path / "pmax.hex")) == [8]
    words = codes.read_hex_words(str(tmp_path / "app0.hex"))
    assert len(words) == 2 * 96 and max(words) < (1 << 399)


def test_rank_case_reaches_ranks_below_eight(monkeypatch):
    ranks = []
    plain_check_node = spec_ref.check_node

    def counting(gf, us):
        state = plain_check_node(gf, us)
        ranks.append(state["rank"])
        return state

    monkeypatch.setattr(spec_ref, "check_node", counting)
    spec = {s.name: s for s in cases.gf256_build_specs()}["nm24_rank_g256_z8_r1"]
    code = codes.by_name(spec.code)
    rng = np.random.default_rng(spec.seed)
    for job in spec.jobs:
        frame = cases.make_frame(code, job, rng, 24)
        ranks.clear()
        status, iterations, changed, output, history = spec_ref.decode(
            code, frame.staged.tolist(), job.max_iter, bool(job.et), job.punct_cols, job.short_syms, 24)
        assert (status, iterations, changed) == (frame.result.status, frame.result.iterations,
                                                 frame.result.changed)
        assert np.array_equal(np.array(history), frame.result.decisions)
        assert any(0 < rank < 8 for rank in ranks)
        print(f"nm24_rank_g256_z8_r1 job: ranks {sorted(set(ranks))}")


@pytest.mark.parametrize("name", ["nm24_punct_g256_z21", "nm24_tie_g256_z21"])
def test_gf256_case_decode_matches_plain_implementation(name):
    spec = {s.name: s for s in cases.gf256_build_specs()}[name]
    code = codes.by_name(spec.code)
    job = spec.jobs[0]
    frame = cases.make_frame(code, job, np.random.default_rng(spec.seed), 24)
    status, iterations, changed, output, history = spec_ref.decode(
        code, frame.staged.tolist(), job.max_iter, bool(job.et), job.punct_cols, job.short_syms, 24)
    assert (status, iterations, changed) == (frame.result.status, frame.result.iterations, frame.result.changed)
    assert list(frame.result.output) == output
    assert np.array_equal(np.array(history), frame.result.decisions)
