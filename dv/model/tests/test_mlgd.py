# Tests of the cyclic codes and the majority-logic decoder

import itertools
import os

import galois
import numpy as np
import pytest

from nblmodel import __main__ as cli
from nblmodel import cases, channel, cyclic, harq, mlgd
from nblmodel.gf import field

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
CASES = os.path.join(REPO, "dv", "tests", "cases")
DIMENSIONS = {"eg15": (4, 15, 7, 4), "cy31": (5, 31, 16, 8), "eg63": (6, 63, 37, 8), "cy63": (6, 63, 42, 12),
              "eg255": (8, 255, 175, 16)}
DMAX = mlgd.Params().dmax()


def noisy_frame(code, ebn0, seed, short_syms=0):
    rng = np.random.default_rng(seed)
    info = rng.integers(0, code.q, code.k - short_syms)
    _, word = cyclic.encode(code, info, short_syms)
    llr = channel.quantize(channel.transmit(code, word, ebn0, rng, 0, short_syms))
    return info, word, cyclic.staged_llrs(code, llr, short_syms)


def strong_llrs(code, word, magnitude=20):
    sent = channel.bits_of(code, word)
    return np.where(sent == 0, magnitude, -magnitude).astype(np.int64)


def check_lists(code, result, short_syms=0):
    """Every traced list: the decision in slot 0 at deficit 0, no deficit
    outside 0 to DMAX, distinct symbols, shortened symbols untouched."""
    symbols, deficits = result.pass_symbols, result.pass_deficits
    assert np.all(deficits[:, :, 0] == 0)
    assert np.all((deficits >= 0) & (deficits <= DMAX))
    assert np.array_equal(symbols[:, :, 0], result.pass_decisions)
    for row in symbols.reshape(-1, symbols.shape[-1]):
        assert len(set(row.tolist())) == len(row)
    if short_syms:
        assert np.all(result.pass_decisions[:, code.n - short_syms :] == 0)
        assert np.all(deficits[:, code.n - short_syms :, 1:] == DMAX)


# Codes

@pytest.mark.parametrize("name", cyclic.NAMES)
def test_reference_code_dimensions_and_generator(name):
    code = cyclic.by_name(name)
    print(f"{name}: GF({code.q}), n={code.n}, k={code.k}, rho={code.rho}, s={code.step}")
    assert (code.p, code.n, code.k, code.rho) == DIMENSIONS[name]
    assert code.rho + code.n - code.k <= cyclic.SLOT_ENTRIES
    assert (code.n * code.step) % (code.q - 1) == 0
    galois_field = field(code.p).galois()
    h = code.galois_matrix()
    assert np.linalg.matrix_rank(h) == code.n - code.k

    # g(x) is monic, of degree n - k, and divides x^n - 1
    alpha = galois_field.primitive_element
    coefficients = [galois_field(0) if c == 0 else alpha ** (int(c) - 1) for c in code.generator]
    g = galois.Poly(galois_field(coefficients)[::-1])
    assert g.degree == code.n - code.k and g.coeffs[0] == 1
    assert galois.Poly.Degrees([code.n, 0], field=galois_field) % g == 0

    # Every shift x^i g(x), so every codeword, satisfies H c = 0
    generator_rows = galois_field.Zeros((code.k, code.n))
    for i in range(code.k):
        generator_rows[i, i : i + code.n - code.k + 1] = galois_field(coefficients)
    assert not np.any(h @ generator_rows.T)


def test_eg255_fills_the_slot():
    code = cyclic.by_name("eg255")
    assert code.rho + code.n - code.k == cyclic.SLOT_ENTRIES


@pytest.mark.parametrize("name", cyclic.NAMES)
def test_encoder_is_systematic_and_passes_galois(name):
    code = cyclic.by_name(name)
    gf = field(code.p)
    rng = np.random.default_rng(3)
    for short_syms in (0, 1, code.k // 3):
        info = rng.integers(0, code.q, code.k - short_syms)
        sent, word = cyclic.encode(code, info, short_syms)
        assert cyclic.is_codeword(code, word)
        assert len(sent) == code.n - short_syms
        assert np.array_equal(gf.poly_of[word[code.n - code.k : code.n - short_syms]], info)
        assert np.all(word[code.n - short_syms :] == 0)
        assert np.array_equal(sent, gf.poly_of[word[: code.n - short_syms]])
        broken = word.copy()
        broken[0] = broken[0] % (code.q - 1) + 1
        assert not cyclic.is_codeword(code, broken)


def test_table_files_round_trip(tmp_path):
    for code in cyclic.family():
        code.write(str(tmp_path))
        again = cyclic.load(str(tmp_path), code.name)
        assert (again.p, again.n, again.k, again.step, again.taps) == (code.p, code.n, code.k, code.step, code.taps)
        assert np.array_equal(again.generator, code.generator)
        assert again.table_words() == code.table_words()
    geom, rho, step = cyclic.by_name("eg63").geom_words()
    assert geom == 6 | 63 << 8 | 37 << 16 | 1 << 30 and rho == 8 and step == 1


def test_commit_checks_refuse_bad_tables():
    with pytest.raises(ValueError):
        cyclic.CyclicCode("two taps", 6, 63, [(1, 1), (1, 2)], 1).validate()
    with pytest.raises(ValueError):
        cyclic.CyclicCode("row n is not row 0", 6, 21, [(0, 0), (1, 1)], 1).validate()
    with pytest.raises(ValueError):
        cyclic.CyclicCode("length", 6, 64, [(0, 0)], 0).validate()


# Init

@pytest.mark.parametrize("entries", [3, 4])
def test_init_list_follows_the_least_reliable_bits(entries):
    """The masks first in (deficit, mask) order are 0 and the two least
    reliable bits s1 and s2, and at four entries the earlier of s3 and
    s1 + s2."""
    rng = np.random.default_rng(8)
    for trial in range(3000):
        p = int(rng.integers(4, 9))
        magnitudes = rng.integers(0, 40 if trial % 2 else 6, p)
        staged = (magnitudes * np.where(rng.random(p) < 0.5, -1, 1)).reshape(1, p)
        z = np.zeros(1, np.int64)
        symbols = np.zeros((1, entries), np.int64)
        deficits = np.zeros((1, entries), np.int64)
        mlgd.init_fixed_k(staged, np.zeros(1, np.int64), p, 1 << p, entries, DMAX, mlgd.INIT_MUL,
                          mlgd.INIT_SHIFT, mlgd.INIT_ROUND, z, symbols, deficits)
        bit = [min((abs(int(v)) * mlgd.INIT_MUL) >> mlgd.INIT_SHIFT, DMAX) for v in staged[0]]
        order = sorted(range(p), key=lambda b: (bit[b], b))
        s1, s2, s3 = (1 << order[0]), (1 << order[1]), (1 << order[2])
        expected = [(0, 0), (bit[order[0]], s1), (bit[order[1]], s2)]
        if entries == 4:
            expected.append(min((bit[order[2]], s3), (min(bit[order[0]] + bit[order[1]], DMAX), s1 | s2)))
        hard = sum(1 << b for b in range(p) if staged[0, b] < 0)
        assert z[0] == hard
        assert [(int(d), int(s) ^ hard) for s, d in zip(symbols[0], deficits[0])] == expected


def test_shortened_symbol_is_a_known_zero():
    code = cyclic.by_name("eg15")
    staged = np.full((code.n, code.p), -31, np.int64)
    result = mlgd.decode(code, cyclic.staged_llrs(code, staged, 3), 2, False, 3, trace=True)
    for j in range(code.n - 3, code.n):
        assert result.list_symbols[j].tolist() == list(range(mlgd.ML_NM))
        assert result.list_deficits[j].tolist() == [0] + [DMAX] * (mlgd.ML_NM - 1)


# Vote update

def update(entries, votes, params=None):
    params = params or mlgd.Params()
    q = 256
    symbols = np.array([s for s, _ in entries], np.int64)
    deficits = np.array([d for _, d in entries], np.int64)
    where = -np.ones(q, np.int64)
    where[symbols] = np.arange(len(entries))
    mlgd.update_k(np.array(votes, np.int64), len(votes), symbols, deficits, where, len(entries), params.dmax(),
                  params.unlisted, params.flags(), np.zeros(len(entries), np.int64),
                  np.zeros(len(entries), np.int64))
    for slot, symbol in enumerate(symbols):
        assert where[symbol] == slot
    return list(zip(symbols.tolist(), deficits.tolist()))


def test_update_displaces_the_largest_deficit():
    # t = 0, 3+2-4, 6+2; the candidate 12 starts at min(6+2, 15)+2-3 = 7 < 8
    entries = [(5, 0), (7, 3), (9, 6)]
    assert update(entries, [5, 5, 7, 7, 7, 7, 12, 12, 12]) == [(5, 0), (7, 1), (12, 7)]

    # With two votes it starts at 8 and does not beat the victim
    assert update(entries, [5, 5, 7, 7, 7, 7, 12, 12]) == [(5, 0), (7, 1), (9, 8)]

    # A saturated victim gives way to any candidate, and a closer one does not
    assert update([(5, 0), (7, 3), (9, 15)], [5, 5, 5, 12]) == [(5, 0), (7, 6), (12, 15)]
    assert update([(5, 0), (7, 3), (9, 8)], [5, 5, 5, 12]) == [(5, 0), (7, 6), (9, 11)]


def test_update_changes_the_decision_and_renormalizes():
    assert update([(5, 0), (7, 3), (9, 6)], [7] * 6 + [5, 5]) == [(7, 0), (5, 1), (9, 9)]


def test_update_keeps_the_decision_on_a_tie():
    assert update([(5, 0), (7, 2), (9, 2)], [7, 7, 9, 9]) == [(5, 0), (7, 0), (9, 0)]


def test_update_breaks_a_tie_below_zero_by_slot():
    assert update([(5, 0), (7, 1), (9, 1)], [9, 9, 7, 7]) == [(7, 0), (5, 1), (9, 0)]


def test_update_picks_the_smallest_of_tied_candidates():
    assert update([(5, 0), (7, 1), (9, 2)], [40, 30, 40, 30, 40, 30]) == [(5, 0), (7, 1), (30, 1)]


def test_update_victim_is_the_highest_slot_on_a_tie():
    assert update([(5, 0), (7, 4), (9, 4), (1, 2)], [20, 20, 20]) == [(5, 0), (7, 4), (20, 3), (1, 2)]


def test_update_does_not_depend_on_vote_order():
    rng = np.random.default_rng(12)
    for _ in range(400):
        symbols = rng.choice(16, int(rng.choice([3, 4])), replace=False)
        entries = [(int(symbols[0]), 0)] + [(int(s), int(rng.integers(0, DMAX + 1))) for s in symbols[1:]]
        votes = rng.integers(0, 16, int(rng.choice([4, 8, 12, 16])))
        first = update(entries, votes)
        for _ in range(3):
            assert update(entries, rng.permutation(votes)) == first


def test_update_saturates_and_never_goes_negative():
    rng = np.random.default_rng(13)
    for _ in range(400):
        symbols = rng.choice(64, mlgd.ML_NM, replace=False)
        entries = [(int(symbols[0]), 0)] + [(int(s), int(rng.integers(0, DMAX + 1))) for s in symbols[1:]]
        votes = rng.choice(np.concatenate([symbols, rng.integers(0, 64, 3)]), 16)
        result = update(entries, votes)
        assert result[0][1] == 0
        assert all(0 <= d <= DMAX for _, d in result)


# Whole decodes

@pytest.mark.parametrize("name", cyclic.NAMES)
def test_noiseless_frame_decodes_in_zero_iterations(name):
    code = cyclic.by_name(name)
    rng = np.random.default_rng(4)
    info = rng.integers(0, code.q, code.k)
    _, word = cyclic.encode(code, info)
    result = mlgd.decode(code, strong_llrs(code, word), 10, True)
    assert (result.status, result.iterations, result.changed) == (mlgd.STATUS_OK, 0, 0)
    assert np.array_equal(result.output, info)
    result = mlgd.decode(code, strong_llrs(code, word), 5, False, trace=True)
    assert (result.status, result.iterations, result.changed) == (mlgd.STATUS_OK, 5, 0)
    check_lists(code, result)
    assert np.all(result.list_deficits[:, 1:] == DMAX)


@pytest.mark.parametrize("name", ["eg15", "cy31", "eg63", "eg255"])
def test_few_symbol_errors_are_corrected(name):
    code = cyclic.by_name(name)
    gf = field(code.p)
    rng = np.random.default_rng(6)
    info = rng.integers(0, code.q, code.k)
    _, word = cyclic.encode(code, info)
    staged = strong_llrs(code, word, 12)
    wrong = rng.choice(np.arange(code.n - code.k, code.n), 2, replace=False)
    for j in wrong:
        staged[j] = -np.sign(staged[j]) * 3
    result = mlgd.decode(code, staged, 10, True, trace=True)
    print(f"{name}: {result.iterations} iterations, {result.changed} symbols changed")
    assert result.status == mlgd.STATUS_OK and result.iterations >= 1
    assert np.array_equal(result.output, info)
    assert result.changed == 2
    assert np.array_equal(result.decisions, word)
    check_lists(code, result)
    assert np.all(gf.index_of[result.pass_decisions[-1]] == word)


@pytest.mark.parametrize("name,ebn0,short_syms", [("eg15", 4.0, 0), ("cy31", 4.0, 5), ("eg63", 4.0, 0),
                                                  ("eg63", 4.0, 10), ("cy63", 4.5, 0), ("eg255", 4.4, 0)])
def test_lists_hold_the_invariant_on_noisy_frames(name, ebn0, short_syms):
    code = cyclic.by_name(name)
    statuses = []
    for seed in range(6):
        info, word, staged = noisy_frame(code, ebn0, [code.n, short_syms, seed], short_syms)
        result = mlgd.decode(code, staged, 12, seed % 2 == 0, short_syms, trace=True)
        check_lists(code, result, short_syms)
        assert len(result.syndromes) == result.iterations + 1
        assert (result.status == mlgd.STATUS_OK) == (not np.any(result.syndromes[-1]))
        if result.status == mlgd.STATUS_OK:
            assert cyclic.is_codeword(code, result.decisions)
        statuses.append(result.status)
    print(f"{name}: statuses {statuses}")


def test_saturation_and_decision_changes_are_reached():
    code = cyclic.by_name("eg63")
    saturated = changes = 0
    for seed in range(4):
        _, word, staged = noisy_frame(code, 4.0, [21, seed])
        result = mlgd.decode(code, staged, 20, False, trace=True)
        check_lists(code, result)
        saturated += int(np.count_nonzero(result.pass_deficits[1:] == DMAX))
        changes += int(np.count_nonzero(np.diff(result.pass_decisions, axis=0)))
    print(f"{saturated} saturated entries, {changes} decision changes")
    assert saturated > 0 and changes > 0


def test_reference_models_parse():
    assert mlgd.parse("mlgd") == mlgd.Params()
    full = mlgd.parse("mlgd_full")
    assert full.list_length(256) == 256 and full.width == 0
    assert mlgd.parse("mlgd_real").real
    assert mlgd.parse("mlgd:nm=8,width=6,unlisted=3").nm == 8
    assert mlgd.parse("mlgd:ties=5").flags() == 11 and mlgd.Params().flags() == 1
    with pytest.raises(ValueError):
        mlgd.parse("mlgd:size=3")


# Cases and command line

def test_committed_case_recomputes(tmp_path):
    spec = next(s for s in cases.case_specs() if s.name == "ml_eg15")
    cases.build_case(spec, str(tmp_path / spec.name))
    committed = os.path.join(CASES, spec.name)
    names = sorted(os.listdir(committed))
    assert names == sorted(os.listdir(tmp_path / spec.name))
    for name in names:
        with open(os.path.join(committed, name)) as a, open(tmp_path / spec.name / name) as b:
            assert a.read() == b.read(), name


def test_harq_pairs_on_a_cyclic_code(tmp_path):
    spec = next(s for s in cases.case_specs() if s.name == "ml_harq_eg63")
    frames = cases.build_case(spec, str(tmp_path / spec.name))
    code = cyclic.by_name("eg63")
    for first, second in zip(frames[0::2], frames[1::2]):
        assert first.result.status == mlgd.STATUS_MAX_ITER
        assert second.result.status == mlgd.STATUS_OK and np.array_equal(second.result.output, second.info)
        new = harq.new_llrs(code, second.llr_bytes, 0, second.job.short_syms)
        old = harq.signed6(first.harq_out).reshape(code.n, code.p)
        assert np.array_equal(second.staged, np.clip(new + old, -32, 31))
        assert np.array_equal(second.harq_out, second.staged.reshape(-1) & 0xFF)


def test_frames_and_accuracy_commands(tmp_path, capsys):
    assert cli.main(["frames", "--code", "eg15", "--ebn0", "5", "--frames", "3", "--out", str(tmp_path)]) == 0
    for name in ("code.hex", "geom.hex", "staged.hex", "llr.hex", "expect.hex", "out.hex", "tx_info.hex",
                 "ml_list.hex"):
        assert os.path.exists(tmp_path / name)
    # No frame error at 5 dB leaves FER 1e-2 unbracketed, so the command fails
    assert cli.main(["accuracy", "--code", "eg15", "--ebn0", "3", "5", "--frames", "50", "--processes", "1",
                     "--models", "mlgd", "mlgd_full"]) == 1
    out = capsys.readouterr().out
    assert "eg15" in out and "accuracy: FAILED, mlgd against mlgd_full is not bracketed" in out


# Plain implementation of the chapter, with galois arithmetic

def plain_decode(code, staged, max_iter, et, short_syms):
    galois_field = field(code.p).galois()
    alpha = galois_field.primitive_element
    n, p, nm, dmax = code.n, code.p, mlgd.ML_NM, DMAX

    def coefficient(i, tap):
        column, exponent = code.taps[tap]
        return alpha ** ((exponent + i * code.step) % (code.q - 1))

    # Init
    lists = []
    for j in range(n):
        if j >= n - short_syms:
            lists.append([(k, 0 if k == 0 else dmax) for k in range(nm)])
            continue
        hard = sum(1 << b for b in range(p) if staged[j][b] < 0)
        delta = [min(dmax, (3 * abs(int(staged[j][b]))) >> 3) for b in range(p)]
        masks = sorted(range(1 << p), key=lambda f: (min(dmax, sum(delta[b] for b in range(p) if f >> b & 1)), f))
        lists.append([(hard ^ f, min(dmax, sum(delta[b] for b in range(p) if f >> b & 1))) for f in masks[:nm]])
    channel_decisions = [entries[0][0] for entries in lists]

    def syndromes():
        values = []
        for i in range(n):
            total = galois_field(0)
            for tap, (column, _) in enumerate(code.taps):
                total += coefficient(i, tap) * galois_field(lists[(column + i) % n][0][0])
            values.append(int(total))
        return values

    iterations = 0
    status = None
    for _ in range(max_iter):
        s = syndromes()
        if et and not any(s):
            status = mlgd.STATUS_OK
            break
        for j in range(n - short_syms):
            entries = lists[j]
            decision = galois_field(entries[0][0])
            votes = []
            for tap, (column, _) in enumerate(code.taps):
                i = (j - column) % n
                votes.append(int(decision + galois_field(s[i]) / coefficient(i, tap)))
            listed = [x for x, _ in entries]
            v = [votes.count(x) for x in listed]
            unlisted = sorted({y for y in votes if y not in listed}, key=lambda y: (-votes.count(y), y))
            t = [0] + [entries[k][1] + v[0] - v[k] for k in range(1, nm)]
            symbols = list(listed)
            if unlisted:
                y = unlisted[0]
                w = max(range(1, nm), key=lambda k: (t[k], k))
                t_y = min(max(d for _, d in entries) + mlgd.UNLISTED_OFFSET, dmax) + v[0] - votes.count(y)
                if t_y < t[w]:
                    symbols[w], t[w] = y, t_y
            low = min(t)
            best = t.index(low) if low < 0 else 0
            new = [(symbols[k], min(dmax, t[k] - low)) for k in range(nm)]
            new[0], new[best] = new[best], new[0]
            lists[j] = new
        iterations += 1
    if status is None:
        status = mlgd.STATUS_OK if not any(syndromes()) else mlgd.STATUS_MAX_ITER
    return status, iterations, channel_decisions, lists


@pytest.mark.parametrize("name,ebn0,short_syms,et,frames", [("eg15", 3.5, 0, 1, 3), ("cy31", 4.0, 4, 0, 2),
                                                            ("eg63", 4.0, 0, 1, 2), ("cy63", 4.5, 6, 0, 1)])
def test_model_matches_the_plain_implementation(name, ebn0, short_syms, et, frames):
    code = cyclic.by_name(name)
    gf = field(code.p)
    changes = 0
    for seed in range(frames):
        _, _, staged = noisy_frame(code, ebn0, [7, code.n, seed], short_syms)
        result = mlgd.decode(code, staged, 8, bool(et), short_syms)
        status, iterations, channel_decisions, lists = plain_decode(code, staged, 8, et, short_syms)
        assert (result.status, result.iterations) == (status, iterations)
        assert np.array_equal(gf.poly_of[result.channel_decisions], channel_decisions)
        assert result.list_symbols.tolist() == [[x for x, _ in entries] for entries in lists]
        assert result.list_deficits.tolist() == [[d for _, d in entries] for entries in lists]
        changes += result.changed
    print(f"{name}: {changes} symbols changed over {frames} frames")
    assert changes > 0
