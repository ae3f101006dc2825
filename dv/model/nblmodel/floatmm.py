# Floating-point layered Min-max decoder on full vectors

import numpy as np
from numba import njit

from .fixed import code_arrays
from .gf import field

INF = 1.0e30
KNOWN = 1.0e6


@njit(cache=True)
def minmax_direct(a, b, q, out):
    """out[z] = min over x of max(a[x], b[x ^ z]), vectors indexed by polynomial form."""
    for z in range(q):
        best = INF
        for x in range(q):
            value = a[x]
            if b[x ^ z] > value:
                value = b[x ^ z]
            if value < best:
                best = value
        out[z] = best


@njit(cache=True)
def minmax_sorted(a, a_order, b, b_order, q, out, out_order, reached, a_seen, b_seen):
    """The same convolution from the two vectors in increasing order, which
    also gives the increasing order of the result.

    Symbols join their set in increasing order of value. A symbol joining
    with value v pairs with every symbol already in the other set, and each
    of those pairs has max(a[x], b[y]) = v, so pairs are met in nondecreasing
    order of their max-min value. The first pair that reaches z = x ^ y gives
    out[z] exactly, and the merge stops once every z has been reached."""
    for z in range(q):
        reached[z] = False
    left = q
    i = 0
    j = 0
    a_count = 0
    b_count = 0
    while left > 0:
        if j == q or (i < q and a[a_order[i]] <= b[b_order[j]]):
            x = a_order[i]
            i += 1
            value = a[x]
            for t in range(b_count):
                z = x ^ b_seen[t]
                if not reached[z]:
                    reached[z] = True
                    out[z] = value
                    out_order[q - left] = z
                    left -= 1
            a_seen[a_count] = x
            a_count += 1
        else:
            y = b_order[j]
            j += 1
            value = b[y]
            for t in range(a_count):
                z = y ^ a_seen[t]
                if not reached[z]:
                    reached[z] = True
                    out[z] = value
                    out_order[q - left] = z
                    left -= 1
            b_seen[b_count] = y
            b_count += 1


@njit(cache=True)
def sort_order(v, q, order, count, key):
    """Increasing order of a vector with values of at least 0. A counting sort
    on q buckets between 0 and the largest value leaves only the order within
    each bucket to the insertion sort that ends it, which is quicker than
    np.argsort at q = 256 and still exact for any spread of values."""
    top = 0.0
    for i in range(q):
        if v[i] > top:
            top = v[i]
    scale = (q - 1) / top if top > 0.0 else 0.0

    # Count, then place by bucket
    for i in range(q + 1):
        count[i] = 0
    for i in range(q):
        key[i] = int(v[i] * scale)
        count[key[i] + 1] += 1
    for i in range(q):
        count[i + 1] += count[i]
    for i in range(q):
        order[count[key[i]]] = i
        count[key[i]] += 1

    # Finish by insertion
    for i in range(1, q):
        x = order[i]
        j = i - 1
        while j >= 0 and v[order[j]] > v[x]:
            order[j + 1] = order[j]
            j -= 1
        order[j + 1] = x


@njit(cache=True)
def check_update(a, a_order, b, b_order, q, out, out_order, reached, a_seen, b_seen, direct):
    if direct:
        minmax_direct(a, b, q, out)
    else:
        minmax_sorted(a, a_order, b, b_order, q, out, out_order, reached, a_seen, b_seen)


@njit(cache=True)
def decode_float_k(channel_llr, lay_dc, lay_col, lay_shift, lay_exp, z, p, q, max_iter, et,
                   rot, poly_of, index_of, direct):
    """channel_llr: N x q symbol LLRs (variable domain, min 0). Returns the
    decisions (power index), the number of iterations run and the APP vectors."""
    n_sym = channel_llr.shape[0]
    rows = lay_dc.shape[0]
    dc_max = lay_col.shape[1]
    app = channel_llr.copy()
    c2v_old = np.zeros((rows, z, dc_max, q))
    u = np.zeros((dc_max, q))
    u_poly = np.zeros((dc_max, q))
    forward = np.zeros((dc_max, q))
    backward = np.zeros((dc_max, q))
    u_order = np.zeros((dc_max, q), np.int64)
    forward_order = np.zeros((dc_max, q), np.int64)
    backward_order = np.zeros((dc_max, q), np.int64)
    c2v = np.zeros(q)
    c2v_order = np.zeros(q, np.int64)
    count = np.zeros(q + 1, np.int64)
    key = np.zeros(q, np.int64)
    reached = np.zeros(q, np.bool_)
    a_seen = np.zeros(q, np.int64)
    b_seen = np.zeros(q, np.int64)
    decisions = np.zeros(n_sym, np.int64)
    iterations = 0
    for it in range(max_iter):
        for layer in range(rows):
            dc = lay_dc[layer]
            for k in range(z):
                # Extrinsic vectors in the check domain, indexed by polynomial form
                for n in range(dc):
                    sym = lay_col[layer, n] * z + (k + lay_shift[layer, n]) % z
                    rot_e = rot[lay_exp[layer, n]]
                    for i in range(q):
                        u[n, i] = app[sym, i] - c2v_old[layer, k, n, i]
                    m = u[n].min()
                    for i in range(q):
                        u[n, i] -= m
                        u_poly[n, poly_of[rot_e[i]]] = u[n, i]
                    if not direct:
                        sort_order(u_poly[n], q, u_order[n], count, key)

                # Forward and backward Min-max recursions
                forward[0] = u_poly[0]
                forward_order[0] = u_order[0]
                for n in range(1, dc - 1):
                    check_update(forward[n - 1], forward_order[n - 1], u_poly[n], u_order[n], q,
                                 forward[n], forward_order[n], reached, a_seen, b_seen, direct)
                backward[dc - 1] = u_poly[dc - 1]
                backward_order[dc - 1] = u_order[dc - 1]
                for n in range(dc - 2, 0, -1):
                    check_update(backward[n + 1], backward_order[n + 1], u_poly[n], u_order[n], q,
                                 backward[n], backward_order[n], reached, a_seen, b_seen, direct)

                # Check-to-variable vectors and APP update
                for n in range(dc):
                    if n == 0:
                        c2v[:] = backward[1]
                    elif n == dc - 1:
                        c2v[:] = forward[dc - 2]
                    else:
                        check_update(forward[n - 1], forward_order[n - 1], backward[n + 1],
                                     backward_order[n + 1], q, c2v, c2v_order, reached, a_seen, b_seen, direct)
                    sym = lay_col[layer, n] * z + (k + lay_shift[layer, n]) % z
                    rot_e = rot[lay_exp[layer, n]]
                    for i in range(q):
                        c2v_old[layer, k, n, i] = c2v[poly_of[rot_e[i]]]
                        app[sym, i] = u[n, i] + c2v_old[layer, k, n, i]
                    m = app[sym].min()
                    for i in range(q):
                        app[sym, i] -= m
        iterations = it + 1

        # Stop on a zero syndrome of the hard decisions
        for s in range(n_sym):
            decisions[s] = np.argmin(app[s])
        if et:
            satisfied = True
            for layer in range(rows):
                for k in range(z):
                    total = 0
                    for n in range(lay_dc[layer]):
                        sym = lay_col[layer, n] * z + (k + lay_shift[layer, n]) % z
                        total ^= poly_of[rot[lay_exp[layer, n]][decisions[sym]]]
                    if total != 0:
                        satisfied = False
            if satisfied:
                break
    return decisions, iterations, app


def symbol_llrs(code, bit_llr):
    """Full symbol LLR vectors from real bit LLRs (N x p): sum of |L_b| over
    the bits that differ from the hard decision."""
    gf = field(code.p)
    bit_llr = np.asarray(bit_llr, np.float64).reshape(code.n, code.p)
    bits = (gf.poly_of[None, :] >> np.arange(code.p)[:, None]) & 1  # p x q
    hard = (bit_llr < 0).astype(np.int64)  # N x p
    differs = bits[None, :, :] != hard[:, :, None]  # N x p x q
    return np.einsum("nb,nbq->nq", np.abs(bit_llr), differs.astype(np.float64))


def run(code, bit_llr, max_iter=10, et=True, punct_cols=0, short_syms=0, direct=False):
    """Decode real bit LLRs; punctured symbols start as erasures and
    shortened symbols as a known zero. Returns (decisions as power indices,
    iterations, APP vectors). direct selects the direct check update in
    place of the sorted one, which gives the same numbers more slowly."""
    arrays = code_arrays(code)
    gf = arrays.gf
    llr = symbol_llrs(code, bit_llr)
    llr[: punct_cols * code.z] = 0.0
    if short_syms:
        llr[code.k - short_syms : code.k] = KNOWN
        llr[code.k - short_syms : code.k, 0] = 0.0
    decisions, iterations, app = decode_float_k(llr, arrays.dc, arrays.col, arrays.shift, arrays.exp,
                                                code.z, code.p, code.q, max_iter, 1 if et else 0,
                                                gf.rot, gf.poly_of, gf.index_of, 1 if direct else 0)
    return decisions, int(iterations), app


def decode(code, bit_llr, max_iter=10, et=True, punct_cols=0, short_syms=0, direct=False):
    """Decode real bit LLRs. Returns (decisions as power indices, iterations)."""
    decisions, iterations, _ = run(code, bit_llr, max_iter, et, punct_cols, short_syms, direct)
    return decisions, iterations
