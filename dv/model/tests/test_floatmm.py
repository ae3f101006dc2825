# Tests of the floating-point Min-max decoder

import numpy as np
import pytest

from nblmodel import channel, codes, encoder, floatmm


def plain_minmax(a, b):
    q = len(a)
    x = np.arange(q)
    return np.array([np.maximum(a, b[x ^ z]).min() for z in range(q)])


def kernels(a, b):
    q = len(a)
    fast = np.zeros(q)
    direct = np.zeros(q)
    work = (np.zeros(q, np.bool_), np.zeros(q, np.int64), np.zeros(q, np.int64))
    a_order = np.zeros(q, np.int64)
    b_order = np.zeros(q, np.int64)
    count = np.zeros(q + 1, np.int64)
    key = np.zeros(q, np.int64)
    floatmm.sort_order(a, q, a_order, count, key)
    floatmm.sort_order(b, q, b_order, count, key)
    for vector, order in ((a, a_order), (b, b_order)):
        assert np.array_equal(np.sort(order), np.arange(q))
        assert np.array_equal(vector[order], np.sort(vector))
    order = np.zeros(q, np.int64)
    floatmm.minmax_sorted(a, a_order, b, b_order, q, fast, order, *work)
    floatmm.minmax_direct(a, b, q, direct)
    return fast, direct, order


def random_vector(rng, q, kind):
    """Check-domain vectors with the minimum at 0, as the decoder makes them."""
    if kind == "spread":
        values = rng.exponential(4.0, q)
    elif kind == "ties":
        values = rng.integers(0, 6, q).astype(np.float64)
    elif kind == "erased":
        values = np.zeros(q)
    else:
        values = np.full(q, floatmm.KNOWN)
        values[rng.integers(q)] = 0.0
    return values - values.min()


# Check update against the plain definition

@pytest.mark.parametrize("p", [4, 6, 7, 8])
def test_sorted_step_matches_plain(p):
    q = 1 << p
    rng = np.random.default_rng([17, p])
    kinds = ["spread", "ties", "erased", "known"]
    trials = 0
    for first in kinds:
        for second in kinds:
            for _ in range(6):
                a = random_vector(rng, q, first)
                b = random_vector(rng, q, second)
                expected = plain_minmax(a, b)
                fast, direct, order = kernels(a, b)
                assert np.array_equal(fast, expected), (p, first, second)
                assert np.array_equal(direct, expected), (p, first, second)
                assert np.array_equal(np.sort(order), np.arange(q))
                assert np.all(np.diff(fast[order]) >= 0)
                trials += 1
    print(f"GF({q}): {trials} random pairs, sorted and direct steps equal to the plain definition, all orders increasing")


# Whole decodes of both check updates

@pytest.mark.parametrize("punct_cols, short_syms", [(0, 0), (1, 0), (0, 20)])
def test_sorted_decode_matches_direct(punct_cols, short_syms):
    code = codes.by_name("g16_z15")
    rng = np.random.default_rng([23, punct_cols, short_syms])
    frames = 0
    for ebn0 in (1.5, 2.5, 3.5):
        for _ in range(3):
            info = rng.integers(0, code.q, code.k)
            info[code.k - short_syms :] = 0
            word = encoder.encode_full(code, info)
            real = channel.transmit(code, word, ebn0, rng, punct_cols, short_syms)
            for et in (True, False):
                fast = floatmm.run(code, real, 6, et, punct_cols, short_syms)
                direct = floatmm.run(code, real, 6, et, punct_cols, short_syms, direct=True)
                assert np.array_equal(fast[0], direct[0])
                assert fast[1] == direct[1]
                assert np.array_equal(fast[2], direct[2])
                frames += 1
    print(f"g16_z15: {frames} decodes, sorted and direct steps give the same APP vectors")
