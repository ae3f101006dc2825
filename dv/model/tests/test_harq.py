# Tests of HARQ combining

import numpy as np
import pytest

from nblmodel import channel, codes, encoder, fixed, harq


def attempt_bytes(code, word, ebn0, rng, punct_cols, short_syms):
    """LLR buffer of one transmission of a codeword."""
    mask = encoder.transmitted_mask(code, punct_cols, short_syms)
    received = channel.quantize(channel.transmit(code, word, ebn0, rng, punct_cols, short_syms))
    return received[mask].reshape(-1)


def test_combine_saturates_and_ignores_high_bits():
    code = codes.by_name("g16_z8_r1")
    count = code.n * code.p
    new = np.full(count, 30)
    new[1::2] = -30
    old = np.full(count, 0xC0 | 5)
    old[1::2] = 0x40 | (-5 & 0x3F)
    combined = harq.combine(code, new & 0x3F | 0x80, old, 1)
    assert np.all(combined.reshape(-1)[0::2] == 31)
    assert np.all(combined.reshape(-1)[1::2] == -32)
    out = harq.write_back(combined)
    assert np.all(out[0::2] == 31) and np.all(out[1::2] == 0xE0)


def test_first_attempt_ignores_buffer():
    code = codes.by_name("g16_z8_r1")
    rng = np.random.default_rng(1)
    new = rng.integers(-32, 32, code.n * code.p)
    junk = rng.integers(0, 256, code.n * code.p)
    combined = harq.combine(code, new & 0x3F, junk, 0)
    assert np.array_equal(combined.reshape(-1), new)


def test_untransmitted_symbols_keep_buffer():
    code = codes.by_name("g64_z21")
    punct_cols, short_syms = 1, 10
    rng = np.random.default_rng(2)
    mask = encoder.transmitted_mask(code, punct_cols, short_syms)
    sent = int(mask.sum()) * code.p
    new = rng.integers(-32, 32, sent)
    old = rng.integers(-32, 32, (code.n, code.p))
    combined = harq.combine(code, new & 0x3F, old.reshape(-1) & 0x3F, 1, punct_cols, short_syms)
    assert np.array_equal(combined[~mask], old[~mask])
    fresh = harq.combine(code, new & 0x3F, old.reshape(-1) & 0x3F, 0, punct_cols, short_syms)
    assert not np.any(fresh[~mask])


def test_untransmitted_llrs_do_not_reach_decoder():
    code = codes.by_name("g64_z21")
    punct_cols, short_syms = 1, 10
    rng = np.random.default_rng(3)
    info = rng.integers(0, code.q, code.k - short_syms)
    _, word = encoder.encode(code, info, punct_cols, short_syms)
    llr = attempt_bytes(code, word, 4.0, rng, punct_cols, short_syms)
    zero = np.zeros(code.n * code.p, np.int64)
    noise = rng.integers(-32, 32, code.n * code.p)
    mask = encoder.transmitted_mask(code, punct_cols, short_syms)
    noise.reshape(code.n, code.p)[mask] = 0
    clean = harq.decode(code, llr, zero, 1, punct_cols, short_syms)
    dirty = harq.decode(code, llr, noise & 0x3F, 1, punct_cols, short_syms)
    assert np.array_equal(clean.result.app0[1], dirty.result.app0[1])
    assert np.array_equal(clean.result.output, dirty.result.output)


@pytest.mark.parametrize("punct_cols,short_syms,seed", [(0, 0, 0), (0, 0, 1), (1, 10, 2), (1, 10, 3)])
def test_two_failed_attempts_combine_to_success(punct_cols, short_syms, seed):
    code = codes.by_name("g64_z21")
    ebn0 = 1.0
    rng = np.random.default_rng(seed)
    info = rng.integers(0, code.q, code.k - short_syms)
    _, word = encoder.encode(code, info, punct_cols, short_syms)
    first = attempt_bytes(code, word, ebn0, rng, punct_cols, short_syms)
    second = attempt_bytes(code, word, ebn0, rng, punct_cols, short_syms)
    empty = np.zeros(code.n * code.p, np.int64)

    # Each attempt alone fails
    alone = [harq.decode(code, llr, empty, 0, punct_cols, short_syms) for llr in (first, second)]
    for attempt in alone:
        assert attempt.result.status == fixed.STATUS_MAX_ITER

    # The second attempt combined with the first succeeds
    combined = harq.decode(code, second, alone[0].harq_out, 1, punct_cols, short_syms)
    assert combined.result.status == fixed.STATUS_OK
    assert encoder.is_codeword(code, combined.result.decisions[-1])
    assert np.array_equal(combined.result.output, info)
