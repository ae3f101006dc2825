# Floating-point layered Min-max decoder on full vectors

import numpy as np
from numba import njit

from .fixed import code_arrays
from .gf import field

INF = 1.0e30
KNOWN = 1.0e6


@njit(cache=True)
def minmax_conv(a, b, q):
    """out[z] = min over x of max(a[x], b[x ^ z]), vectors indexed by polynomial form."""
    order = np.argsort(a)
    out = np.empty(q)
    for z in range(q):
        best = INF
        for j in range(q):
            x = order[j]
            if a[x] >= best:
                break
            value = b[x ^ z]
            if a[x] > value:
                value = a[x]
            if value < best:
                best = value
        out[z] = best
    return out


@njit(cache=True)
def decode_float_k(channel_llr, lay_dc, lay_col, lay_shift, lay_exp, z, p, q, max_iter, et,
                   rot, poly_of, index_of):
    """channel_llr: N x q symbol LLRs (variable domain, min 0). Returns the
    decisions (power index) and the number of iterations run."""
    n_sym = channel_llr.shape[0]
    rows = lay_dc.shape[0]
    dc_max = lay_col.shape[1]
    app = channel_llr.copy()
    c2v_old = np.zeros((rows, z, dc_max, q))
    u = np.zeros((dc_max, q))
    u_poly = np.zeros((dc_max, q))
    forward = np.zeros((dc_max, q))
    backward = np.zeros((dc_max, q))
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

                # Forward and backward Min-max recursions
                forward[0] = u_poly[0]
                for n in range(1, dc):
                    forward[n] = minmax_conv(forward[n - 1], u_poly[n], q)
                backward[dc - 1] = u_poly[dc - 1]
                for n in range(dc - 2, -1, -1):
                    backward[n] = minmax_conv(backward[n + 1], u_poly[n], q)

                # Check-to-variable vectors and APP update
                for n in range(dc):
                    if n == 0:
                        c2v = backward[1].copy()
                    elif n == dc - 1:
                        c2v = forward[dc - 2].copy()
                    else:
                        c2v = minmax_conv(forward[n - 1], backward[n + 1], q)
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
    return decisions, iterations


def symbol_llrs(code, bit_llr):
    """Full symbol LLR vectors from real bit LLRs (N x p): sum of |L_b| over
    the bits that differ from the hard decision."""
    gf = field(code.p)
    bit_llr = np.asarray(bit_llr, np.float64).reshape(code.n, code.p)
    bits = (gf.poly_of[None, :] >> np.arange(code.p)[:, None]) & 1  # p x q
    hard = (bit_llr < 0).astype(np.int64)  # N x p
    differs = bits[None, :, :] != hard[:, :, None]  # N x p x q
    return np.einsum("nb,nbq->nq", np.abs(bit_llr), differs.astype(np.float64))


def decode(code, bit_llr, max_iter=10, et=True, punct_cols=0, short_syms=0):
    """Decode real bit LLRs; punctured symbols start as erasures and
    shortened symbols as a known zero. Returns (decisions as power indices,
    iterations)."""
    arrays = code_arrays(code)
    gf = arrays.gf
    llr = symbol_llrs(code, bit_llr)
    llr[: punct_cols * code.z] = 0.0
    if short_syms:
        llr[code.k - short_syms : code.k] = KNOWN
        llr[code.k - short_syms : code.k, 0] = 0.0
    decisions, iterations = decode_float_k(llr, arrays.dc, arrays.col, arrays.shift, arrays.exp,
                                           code.z, code.p, code.q, max_iter, 1 if et else 0,
                                           gf.rot, gf.poly_of, gf.index_of)
    return decisions, int(iterations)
