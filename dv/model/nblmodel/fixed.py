# Fixed-point layered relaxed Min-max decoder

from dataclasses import dataclass

import numpy as np
from numba import njit

from .gf import field

W = 6
SAT = 63
NM_DEFAULT = 16
DC_MAX = 32
EDGE_W = 5

# Experimental departures from the specification, off (0) by default
VARIANT_RENORM_SAT = 1
VARIANT_NO_NEG_SUB = 2
VARIANT_UNSTORED_SAT = 4
VARIANT_EDGE_BASIS = 16
VARIANT_EXCHANGE = 32
VARIANT_REPLACE_TOP = 128
VARIANT_REPLACE_ANY_EDGE = 256
VARIANT_BOUNDED = 512
VARIANT_OWN_MIN2 = 1024
VARIANT_UNSTORED_SUB = 2048
VARIANT_FILL_PLUS = 4096
VARIANT_FILL_DOUBLE = 8192
VARIANT_DIAG_CNU16 = 16384
VARIANT_DIAG_CNU_FULL = 32768
VARIANT_UNSTORED_FLOOR = 65536
VARIANT_DIAG_PUNCT_FULL = 131072
VARIANT_PUNCT_FILL_SAT = 262144
VARIANT_PUNCT_NM24 = 524288
VARIANT_PUNCT_NM32 = 1048576
VARIANT_ERASED_BASIS = 1 << 21
VARIANT_DIAG_PUNCT_FULL_FIRST = 1 << 22
VARIANT_PUNCT_FIRST_WHOLE = 1 << 23
VARIANT_PUNCT_FIRST_SKIP = 1 << 24
VARIANT_PUNCT_LLR2 = 1 << 25
VARIANT_PUNCT_LLR3 = 1 << 26
VARIANT_PUNCT_LLR4 = 1 << 27
VARIANT_PUNCT_STEP2 = 1 << 28
VARIANT_PUNCT_STEP4 = 1 << 29
VARIANT_PUNCT_LEVELS = 1 << 30
VARIANT_DIAG_PUNCT_LEVELS8 = 1 << 31
VARIANT_PUNCT_REGEN = 1 << 32
VARIANT_DIAG_PUNCT_EXACT = 1 << 33
VARIANT_DIAG_PUNCT_ERASED = 1 << 34
VARIANT_PUNCT_SECOND_WHOLE = 1 << 35
VARIANT_CHANNEL_HALF = 1 << 36
VARIANT_SECOND = VARIANT_REPLACE_TOP | VARIANT_REPLACE_ANY_EDGE | VARIANT_BOUNDED | VARIANT_OWN_MIN2

STATUS_OK = 0
STATUS_MAX_ITER = 1


# Kernels on expanded vectors
#
# A truncated vector is held in expanded form: stored[q] flags, val[q] with
# the LLR of every stored symbol (0 at the decision) and the decision as a
# symbol index. The list form of the specification is made by to_tvec().

@njit(cache=True)
def read_full_k(stored, val, q):
    fill = 0
    for x in range(q):
        if stored[x] and val[x] > fill:
            fill = val[x]
    full = np.empty(q, np.int64)
    unstored = np.empty(q, np.bool_)
    for x in range(q):
        if stored[x]:
            full[x] = val[x]
            unstored[x] = False
        else:
            full[x] = fill
            unstored[x] = True
    return full, unstored


@njit(cache=True)
def select_k(v, priority, nm, q):
    """Keep the nm symbols first in (v, priority) order; decision is the
    highest-priority symbol with v = 0. Returns stored flags and decision.
    v must lie in 0 to SAT and priority must be a permutation."""
    keep = nm if nm < q else q
    count = np.zeros(SAT + 1, np.int64)
    for x in range(q):
        count[v[x]] += 1
    threshold = 0
    below = 0
    while below + count[threshold] < keep:
        below += count[threshold]
        threshold += 1
    need = keep - below
    by_priority = np.empty(q, np.int64)
    for x in range(q):
        by_priority[priority[x]] = x
    stored = np.zeros(q, np.bool_)
    decision = -1
    for j in range(q):
        x = by_priority[j]
        if v[x] < threshold:
            stored[x] = True
        elif v[x] == threshold and need > 0:
            stored[x] = True
            need -= 1
        if decision < 0 and v[x] == 0:
            decision = x
    return stored, decision


@njit(cache=True)
def recover_k(syndrome, rank, coord, min1, min2, edge, y_poly, n, p, q, poly_of):
    """Check-to-variable vector of edge n, indexed by check-domain symbol."""
    # Coordinates of every delta and the value of every coordinate vector
    coord_of = np.zeros(q, np.int64)
    value_of = np.zeros(q, np.int64)
    for d in range(1, q):
        low = 0
        while not (d >> low) & 1:
            low += 1
        coord_of[d] = coord_of[d & (d - 1)] ^ coord[low]
        if (d >> rank) != 0:
            value_of[d] = SAT
        else:
            element = min2[low] if edge[low] == n else min1[low]
            value_of[d] = max(value_of[d & (d - 1)], element)
    out = np.empty(q, np.int64)
    for x in range(q):
        out[x] = value_of[coord_of[poly_of[x] ^ syndrome ^ y_poly]]
    return out


@njit(cache=True)
def trellis_k(ustored, uval, y, order, p, q, poly_of):
    """Trellis table over deltas (index = polynomial form). ustored, uval and
    y are in the check domain; edges arrive in the given order."""
    min1 = np.full(q, SAT, np.int64)
    min2 = np.full(q, SAT, np.int64)
    edge = np.full(q, -1, np.int64)
    for j in range(order.shape[0]):
        n = order[j]
        y_poly = poly_of[y[n]]
        for x in range(q):
            if ustored[n, x] and x != y[n]:
                delta = poly_of[x] ^ y_poly
                llr = uval[n, x]
                if llr < min1[delta]:
                    min2[delta] = min1[delta]
                    min1[delta] = llr
                    edge[delta] = n
                elif llr < min2[delta]:
                    min2[delta] = llr
    return min1, min2, edge


@njit(cache=True)
def reduce_k(vector, echelon, count):
    for j in range(count):
        pivot = echelon[j]
        top = 0
        t = pivot
        while t > 1:
            t >>= 1
            top += 1
        if (vector >> top) & 1:
            vector ^= pivot
    return vector


@njit(cache=True)
def insert_k(vector, echelon, count):
    # Keep the echelon sorted by leading bit, descending
    position = count
    while position > 0 and echelon[position - 1] < vector:
        echelon[position] = echelon[position - 1]
        position -= 1
    echelon[position] = vector
    return count + 1


@njit(cache=True)
def basis_k(min1, p, q):
    """Greedy minimum basis and completed coordinate matrix."""
    keys = np.empty(q - 1, np.int64)
    for d in range(1, q):
        keys[d - 1] = min1[d] * q + d
    order = np.argsort(keys)
    basis = np.zeros(p, np.int64)
    echelon = np.zeros(p, np.int64)
    count = 0
    rank = 0
    for j in range(q - 1):
        d = order[j] + 1
        if min1[d] >= SAT or rank == p:
            break
        reduced = reduce_k(d, echelon, count)
        if reduced != 0:
            count = insert_k(reduced, echelon, count)
            basis[rank] = d
            rank += 1

    # Complete the basis with unit vectors
    completed = np.zeros(p, np.int64)
    size = rank
    for k in range(rank):
        completed[k] = basis[k]
    for i in range(p):
        if size == p:
            break
        reduced = reduce_k(1 << i, echelon, count)
        if reduced != 0:
            count = insert_k(reduced, echelon, count)
            completed[size] = 1 << i
            size += 1

    # Express every unit vector in the completed basis
    inverse = np.zeros(q, np.int64)
    for c in range(q):
        value = 0
        for k in range(p):
            if (c >> k) & 1:
                value ^= completed[k]
        inverse[value] = c
    coord = np.zeros(p, np.int64)
    for i in range(p):
        coord[i] = inverse[1 << i]
    return rank, basis, coord


@njit(cache=True)
def second_k(rank, coord, e_edge, min1, min2, edge, p, q):
    """Second value r_k of every basis element: the smallest value over the
    table entries whose coordinates have bit k set, where an entry found on
    edge_k gives its min2 and any other entry its min1."""
    second = np.zeros(p, np.int64)
    for k in range(rank):
        second[k] = SAT
    coord_of = np.zeros(q, np.int64)
    for d in range(1, q):
        low = 0
        while not (d >> low) & 1:
            low += 1
        coord_of[d] = coord_of[d & (d - 1)] ^ coord[low]
        for k in range(rank):
            if (coord_of[d] >> k) & 1:
                value = min2[d] if edge[d] == e_edge[k] else min1[d]
                if value < second[k]:
                    second[k] = value
    return second


@njit(cache=True)
def check_node_k(ustored, uval, y, order, p, q, poly_of):
    min1, min2, edge = trellis_k(ustored, uval, y, order, p, q, poly_of)
    rank, basis, coord = basis_k(min1, p, q)
    syndrome = 0
    for n in range(y.shape[0]):
        syndrome ^= poly_of[y[n]]
    e_min1 = np.zeros(p, np.int64)
    e_edge = np.zeros(p, np.int64)
    for k in range(rank):
        e_min1[k] = min1[basis[k]]
        e_edge[k] = edge[basis[k]]
    e_second = second_k(rank, coord, e_edge, min1, min2, edge, p, q)
    return syndrome, rank, coord, e_min1, e_second, e_edge, basis, min1, min2, edge


@njit(cache=True)
def erased_state_k(ustored, uval, y, order, erased, p, q, poly_of):
    """Experimental check node for a row with uniform v-to-c vectors. The
    basis is built from the other edges only. Every element gets min1 0 and
    the first uniform edge as its owner, with the element's min1 among the
    other edges as second value (SAT for the unit vectors that complete the
    basis). That edge thus reads the message of the other edges and every
    other edge reads 0. With two or more uniform edges every message is 0."""
    others = np.empty(order.shape[0], np.int64)
    count = 0
    first = -1
    for j in range(order.shape[0]):
        n = order[j]
        if erased[n]:
            if first < 0:
                first = n
        else:
            others[count] = n
            count += 1
    syn, rank, coord, m1, m2, eg, basis, t1, t2, te = check_node_k(
        ustored, uval, y, others[:count], p, q, poly_of)
    several = count < order.shape[0] - 1
    for k in range(p):
        if several:
            m2[k] = 0
        elif k >= rank:
            m2[k] = SAT
        else:
            m2[k] = m1[k]
        m1[k] = 0
        eg[k] = first
    return syn, p, coord, m1, m2, eg, basis, t1, t2, te


@njit(cache=True)
def levels_k(app, q, count):
    """Experimental: a full vector with every nonzero entry moved to the
    nearest of count levels, chosen for the least squared error over the
    nonzero entries of this vector."""
    ordered = np.sort(app)
    nonzero = ordered[ordered > 0]
    m = nonzero.shape[0]
    out = app.copy()
    if m == 0:
        return out
    groups = min(count, m)
    prefix = np.zeros(m + 1, np.float64)
    squares = np.zeros(m + 1, np.float64)
    for i in range(m):
        prefix[i + 1] = prefix[i] + nonzero[i]
        squares[i + 1] = squares[i] + nonzero[i] * nonzero[i]
    cost = np.full((groups + 1, m + 1), np.inf)
    back = np.zeros((groups + 1, m + 1), np.int64)
    cost[0, 0] = 0.0
    for g in range(1, groups + 1):
        for end in range(1, m + 1):
            for start in range(g - 1, end):
                if cost[g - 1, start] == np.inf:
                    continue
                total = prefix[end] - prefix[start]
                spread = squares[end] - squares[start] - total * total / (end - start)
                if cost[g - 1, start] + spread < cost[g, end]:
                    cost[g, end] = cost[g - 1, start] + spread
                    back[g, end] = start
    levels = np.zeros(groups, np.int64)
    end = m
    for g in range(groups, 0, -1):
        start = back[g, end]
        levels[g - 1] = int(np.rint((prefix[end] - prefix[start]) / (end - start)))
        end = start
    for i in range(q):
        if app[i] > 0:
            best = levels[0]
            for level in levels:
                if abs(level - app[i]) < abs(best - app[i]):
                    best = level
            out[i] = best
    return out


@njit(cache=True)
def position_bits_k(largest):
    bits = 1
    while (largest >> bits) != 0:
        bits += 1
    return bits


@njit(cache=True)
def narrow_k(app, q, bits, step, nm_build):
    """Experimental: the most entries of bits-wide LLRs in steps of step that
    fit in the vec_t width of a GF(64) build with NM = nm_build. The stored
    entries of app are rounded to the step and clipped in place. Returns
    stored flags and decision."""
    width = 64 + position_bits_k(nm_build - 1) + W * (nm_build - 1)
    nm = 2
    while nm < q and 64 + position_bits_k(nm) + bits * nm <= width:
        nm += 1
    stored, decision = select_k(app, np.arange(q), nm, q)
    top = (1 << bits) - 1
    for i in range(q):
        if stored[i]:
            app[i] = min(top, (app[i] + step // 2) // step) * step
    return stored, decision


@njit(cache=True)
def vnu_u_k(app_stored, app_val, c2v_old, rot_e, q, variant=0):
    """Phase 1 steps 1 and 2 in the variable domain: returns full u.
    c2v_old is indexed by check-domain symbol."""
    a, unstored = read_full_k(app_stored, app_val, q)
    if variant & (VARIANT_FILL_PLUS | VARIANT_FILL_DOUBLE):
        for i in range(q):
            if unstored[i]:
                if variant & VARIANT_FILL_PLUS:
                    a[i] = min(SAT, a[i] + 1)
                else:
                    a[i] = min(SAT, 2 * a[i])
    if variant & VARIANT_UNSTORED_SAT:
        for i in range(q):
            if unstored[i] and a[i] > 0:
                a[i] = SAT
    u_raw = np.empty(q, np.int64)
    for i in range(q):
        old = c2v_old[rot_e[i]]
        if (unstored[i] and not (variant & VARIANT_UNSTORED_SUB)) or a[i] == SAT:
            u_raw[i] = a[i]
        elif (variant & VARIANT_NO_NEG_SUB) and a[i] < old:
            u_raw[i] = a[i]
        else:
            u_raw[i] = a[i] - old
    if variant & VARIANT_UNSTORED_FLOOR:
        floor = -SAT
        for i in range(q):
            if not unstored[i] and u_raw[i] > floor:
                floor = u_raw[i]
        for i in range(q):
            if unstored[i] and a[i] < SAT:
                u_raw[i] = max(a[i] - c2v_old[rot_e[i]], floor)
    m = u_raw.min()
    u = np.empty(q, np.int64)
    for i in range(q):
        u[i] = min(SAT, u_raw[i] - m)
    return u


@njit(cache=True)
def vnu_app_k(u, c2v_new, rot_e, q, variant=0):
    """Phase 2 steps 2 and 3 in the variable domain: returns full app."""
    w = np.empty(q, np.int64)
    for i in range(q):
        w[i] = u[i] + c2v_new[rot_e[i]]
    m = w.min()
    app = np.empty(q, np.int64)
    for i in range(q):
        if not (variant & VARIANT_RENORM_SAT) and w[i] >= SAT and w[i] > m:
            app[i] = SAT
        else:
            app[i] = min(SAT, w[i] - m)
    return app


@njit(cache=True)
def recover_edge_basis_k(table_min1, table_min2, table_edge, syndrome, y_poly, n, p, q, poly_of):
    """Experimental recovery: the basis is rebuilt for edge n from the
    trellis with edge n excluded (min2 where edge n holds min1)."""
    extrinsic = np.empty(q, np.int64)
    for d in range(q):
        extrinsic[d] = table_min2[d] if table_edge[d] == n else table_min1[d]
    rank, basis, coord = basis_k(extrinsic, p, q)
    value = np.full(q, SAT, np.int64)
    value[0] = 0
    size = 1
    combos = np.zeros(q, np.int64)
    for k in range(rank):
        for j in range(size):
            combos[size + j] = combos[j] ^ basis[k]
            value[combos[size + j]] = max(value[combos[j]], extrinsic[basis[k]])
        size *= 2
    out = np.empty(q, np.int64)
    for x in range(q):
        out[x] = value[poly_of[x] ^ syndrome ^ y_poly]
    return out


@njit(cache=True)
def exchange_k(rank, coord, edge, table_min1, table_min2, table_edge, p, q):
    """Experimental: for every basis element k, the cheapest delta that can
    replace it when its own edge is excluded, as (coordinates, value)."""
    rep_coord = np.zeros(p, np.int64)
    rep_value = np.full(p, SAT, np.int64)
    for k in range(rank):
        owner = edge[k]
        for d in range(1, q):
            c = 0
            for i in range(p):
                if (d >> i) & 1:
                    c ^= coord[i]
            if not (c >> k) & 1:
                continue
            value = table_min2[d] if table_edge[d] == owner else table_min1[d]
            if value < rep_value[k]:
                rep_value[k] = value
                rep_coord[k] = c
    return rep_coord, rep_value


@njit(cache=True)
def second_value_k(variant, rank, basis, coord, min1, second_spec, edge, table_min1, table_min2,
                   table_edge, p, q):
    """Experimental: another second value for every basis element in place of
    the one that second_k gives. Recovery is unchanged and reads it when edge n
    owns the element.
    VARIANT_OWN_MIN2: min2 of the element's own delta, the rule that the
    specification first gave.
    VARIANT_REPLACE_TOP: as second_k, over the entries whose highest
    coordinate bit is k (the entries that element k brings into the span).
    VARIANT_REPLACE_ANY_EDGE: as second_k, but only the element's own delta
    reads min2 and every other entry reads min1.
    VARIANT_BOUNDED: min(min2_k, largest min1 of the basis), with min2_k that
    of the element's own delta."""
    min2 = np.zeros(p, np.int64)
    for k in range(rank):
        min2[k] = table_min2[basis[k]]
    second = second_spec.copy()
    if variant & VARIANT_OWN_MIN2:
        return min2
    if variant & VARIANT_BOUNDED:
        largest = 0
        for k in range(rank):
            if min1[k] > largest:
                largest = min1[k]
        for k in range(rank):
            second[k] = min(min2[k], largest)
        return second
    for k in range(rank):
        best = SAT
        for d in range(1, q):
            c = 0
            for i in range(p):
                if (d >> i) & 1:
                    c ^= coord[i]
            if not (c >> k) & 1:
                continue
            if (variant & VARIANT_REPLACE_TOP) and (c >> (k + 1)) != 0:
                continue
            if variant & VARIANT_REPLACE_ANY_EDGE:
                value = table_min2[d] if d == basis[k] else table_min1[d]
            else:
                value = table_min2[d] if table_edge[d] == edge[k] else table_min1[d]
            if value < best:
                best = value
        second[k] = best
    return second


@njit(cache=True)
def recover_exchange_k(syndrome, rank, coord, min1, edge, rep_coord, rep_value, y_poly, n,
                       p, q, poly_of):
    out = np.empty(q, np.int64)
    for x in range(q):
        delta = poly_of[x] ^ syndrome ^ y_poly
        if delta == 0:
            out[x] = 0
            continue
        c = 0
        for i in range(p):
            if (delta >> i) & 1:
                c ^= coord[i]
        if (c >> rank) != 0:
            out[x] = SAT
            continue
        value = 0
        for _ in range(p):
            changed = False
            for k in range(rank):
                if edge[k] == n and (c >> k) & 1:
                    c ^= rep_coord[k]
                    if rep_value[k] > value:
                        value = rep_value[k]
                    if rep_value[k] >= SAT:
                        c = 0
                    changed = True
                    break
            if not changed:
                break
        for k in range(rank):
            if (c >> k) & 1:
                element = rep_value[k] if edge[k] == n else min1[k]
                if element > value:
                    value = element
        out[x] = value
    return out


@njit(cache=True)
def recover_row_k(variant, syndrome, rank, coord, min1, min2, edge, t1, t2, te, rep_coord,
                  rep_value, y_poly, n, p, q, poly_of):
    if variant & VARIANT_EXCHANGE:
        return recover_exchange_k(syndrome, rank, coord, min1, edge, rep_coord, rep_value, y_poly,
                                  n, p, q, poly_of)
    if variant & VARIANT_EDGE_BASIS:
        owner = False
        for k in range(rank):
            if edge[k] == n:
                owner = True
        if owner:
            return recover_edge_basis_k(t1, t2, te, syndrome, y_poly, n, p, q, poly_of)
    return recover_k(syndrome, rank, coord, min1, min2, edge, y_poly, n, p, q, poly_of)


@njit(cache=True)
def regen_u_k(messages, layer, q):
    """Experimental: u of a punctured symbol as the renormalized sum of the
    latest messages of every other layer (variable domain)."""
    total = np.zeros(q, np.int64)
    for other in range(messages.shape[0]):
        if other != layer:
            for i in range(q):
                total[i] += messages[other, i]
    low = total.min()
    u = np.empty(q, np.int64)
    for i in range(q):
        u[i] = min(SAT, total[i] - low)
    return u


@njit(cache=True)
def channel_k(llr_bits, kind, nm, p, q, poly_of, identity, shift=0):
    """Channel vector of one symbol. kind: 0 normal, 1 punctured, 2 shortened.
    The bit-LLR sum is shifted right by `shift` before it saturates."""
    stored = np.zeros(q, np.bool_)
    val = np.zeros(q, np.int64)
    if kind == 2:
        keep = nm if nm < q else q
        for x in range(keep):
            stored[x] = True
            val[x] = SAT
        val[0] = 0
        return stored, val, 0
    c = np.zeros(q, np.int64)
    if kind == 0:
        hard = 0
        for b in range(p):
            if llr_bits[b] < 0:
                hard |= 1 << b
        for x in range(q):
            diff = poly_of[x] ^ hard
            total = 0
            for b in range(p):
                if (diff >> b) & 1:
                    total += abs(llr_bits[b])
            c[x] = min(SAT, total >> shift)
    stored, decision = select_k(c, identity, nm, q)
    for x in range(q):
        if stored[x]:
            val[x] = c[x]
    return stored, val, decision


@njit(cache=True)
def decode_k(app_stored, app_val, app_dec, lay_dc, lay_col, lay_shift, lay_exp,
             z, p, q, nm, max_iter, et, rot, poly_of, variant, punct_syms=0):
    """Run the layered decoder in place on the APP arrays.
    Returns status, iterations and per-iteration decisions."""
    rows = lay_dc.shape[0]
    identity = np.arange(q)
    st_syn = np.zeros((rows, z), np.int64)
    st_rank = np.zeros((rows, z), np.int64)
    st_coord = np.zeros((rows, z, p), np.int64)
    st_min1 = np.zeros((rows, z, p), np.int64)
    st_min2 = np.zeros((rows, z, p), np.int64)
    st_edge = np.zeros((rows, z, p), np.int64)
    keep_table = (variant & (VARIANT_EDGE_BASIS | VARIANT_EXCHANGE)) != 0
    table_rows = rows if keep_table else 1
    table_z = z if keep_table else 1
    st_t1 = np.zeros((table_rows, table_z, q), np.int64)
    st_t2 = np.zeros((table_rows, table_z, q), np.int64)
    st_te = np.zeros((table_rows, table_z, q), np.int64)
    st_rc = np.zeros((table_rows, table_z, p), np.int64)
    st_rv = np.zeros((table_rows, table_z, p), np.int64)
    zero_c2v = np.zeros(q, np.int64)
    y_edge = np.zeros((rows, z, DC_MAX), np.int64)
    decisions = np.zeros((max_iter, app_dec.shape[0]), np.int64)
    status = STATUS_MAX_ITER
    iterations = 0
    clean = False
    ustored = np.zeros((DC_MAX, q), np.bool_)
    uval = np.zeros((DC_MAX, q), np.int64)
    ufull = np.zeros((DC_MAX, q), np.int64)
    ycheck = np.zeros(DC_MAX, np.int64)
    erased = np.zeros(DC_MAX, np.bool_)
    message_syms = punct_syms if variant & VARIANT_PUNCT_REGEN else 1
    messages = np.zeros((message_syms, rows, q), np.int64)
    first_layer = np.full(DC_MAX, -1, np.int64)
    second_layer = np.full(DC_MAX, -1, np.int64)
    for layer in range(rows - 1, -1, -1):
        for n in range(lay_dc[layer]):
            second_layer[lay_col[layer, n]] = first_layer[lay_col[layer, n]]
            first_layer[lay_col[layer, n]] = layer
    narrow_bits = 0
    if variant & VARIANT_PUNCT_LLR2:
        narrow_bits = 2
    elif variant & VARIANT_PUNCT_LLR3:
        narrow_bits = 3
    elif variant & VARIANT_PUNCT_LLR4:
        narrow_bits = 4
    narrow_step = 4 if variant & VARIANT_PUNCT_STEP4 else (2 if variant & VARIANT_PUNCT_STEP2 else 1)
    for it in range(max_iter):
        has_old = it > 0
        clean = True
        for layer in range(rows):
            dc = lay_dc[layer]
            order = np.arange(dc)
            for k in range(z):
                # Phase 1: v-to-c vectors and syndrome on the read decisions
                row_syndrome = 0
                for n in range(dc):
                    sym = lay_col[layer, n] * z + (k + lay_shift[layer, n]) % z
                    e = lay_exp[layer, n]
                    rot_e = rot[e]
                    row_syndrome ^= poly_of[rot_e[app_dec[sym]]]
                    if has_old:
                        tl = layer if keep_table else 0
                        tk = k if keep_table else 0
                        c2v_old = recover_row_k(variant, st_syn[layer, k], st_rank[layer, k],
                                                st_coord[layer, k], st_min1[layer, k],
                                                st_min2[layer, k], st_edge[layer, k], st_t1[tl, tk],
                                                st_t2[tl, tk], st_te[tl, tk], st_rc[tl, tk],
                                                st_rv[tl, tk], poly_of[y_edge[layer, k, n]], n,
                                                p, q, poly_of)
                    else:
                        c2v_old = zero_c2v
                    punct = sym < punct_syms
                    skipped = punct and (variant & VARIANT_PUNCT_FIRST_SKIP) and it == 1 and \
                        layer == first_layer[lay_col[layer, n]]
                    if skipped:
                        c2v_old = zero_c2v
                    sym_variant = variant
                    if sym >= punct_syms:
                        sym_variant &= ~VARIANT_PUNCT_FILL_SAT
                    elif variant & VARIANT_PUNCT_FILL_SAT:
                        sym_variant |= VARIANT_UNSTORED_SAT
                    if punct and variant & VARIANT_PUNCT_REGEN:
                        u = regen_u_k(messages[sym], layer, q)
                    else:
                        u = vnu_u_k(app_stored[sym], app_val[sym], c2v_old, rot_e, q, sym_variant)
                    nm_cnu = nm
                    if variant & VARIANT_DIAG_CNU16:
                        nm_cnu = 16
                    if variant & VARIANT_DIAG_CNU_FULL:
                        nm_cnu = q
                    stored, y_var = select_k(u, identity, nm_cnu, q)
                    ufull[n] = u
                    for i in range(q):
                        ustored[n, rot_e[i]] = stored[i]
                        uval[n, rot_e[i]] = u[i]
                    ycheck[n] = rot_e[y_var]
                if row_syndrome != 0:
                    clean = False

                # Check node
                any_erased = False
                if variant & (VARIANT_ERASED_BASIS | VARIANT_DIAG_PUNCT_ERASED):
                    for n in range(dc):
                        sym = lay_col[layer, n] * z + (k + lay_shift[layer, n]) % z
                        erased[n] = sym < punct_syms and (variant & VARIANT_DIAG_PUNCT_ERASED) != 0
                        if variant & VARIANT_ERASED_BASIS:
                            uniform = True
                            for x in range(q):
                                if ustored[n, x] and uval[n, x] != 0:
                                    uniform = False
                            erased[n] = erased[n] or uniform
                        any_erased = any_erased or erased[n]
                if any_erased:
                    syn, rank, coord, m1, m2, eg, basis, t1, t2, te = erased_state_k(
                        ustored[:dc], uval[:dc], ycheck[:dc], order, erased[:dc], p, q, poly_of)
                else:
                    syn, rank, coord, m1, m2, eg, basis, t1, t2, te = check_node_k(
                        ustored[:dc], uval[:dc], ycheck[:dc], order, p, q, poly_of)
                if variant & VARIANT_EXCHANGE:
                    rc, rv = exchange_k(rank, coord, eg, t1, t2, te, p, q)
                else:
                    rc = zero_c2v[:p]
                    rv = zero_c2v[:p]
                if (variant & VARIANT_SECOND) and not any_erased:
                    m2 = second_value_k(variant, rank, basis, coord, m1, m2, eg, t1, t2, te, p, q)

                # Phase 2: APP update
                for n in range(dc):
                    sym = lay_col[layer, n] * z + (k + lay_shift[layer, n]) % z
                    e = lay_exp[layer, n]
                    rot_e = rot[e]
                    punct = sym < punct_syms
                    first = it == 0 and layer == first_layer[lay_col[layer, n]]
                    c2v_new = recover_row_k(variant, syn, rank, coord, m1, m2, eg, t1, t2, te, rc,
                                            rv, poly_of[ycheck[n]], n, p, q, poly_of)
                    if punct and variant & VARIANT_DIAG_PUNCT_EXACT:
                        c2v_new = recover_edge_basis_k(t1, t2, te, syn, poly_of[ycheck[n]], n, p, q,
                                                       poly_of)
                    app = vnu_app_k(ufull[n], c2v_new, rot_e, q, variant)
                    if punct and variant & VARIANT_PUNCT_REGEN:
                        for i in range(q):
                            messages[sym, layer, i] = c2v_new[rot_e[i]]
                    if punct and first and variant & VARIANT_PUNCT_FIRST_SKIP:
                        y_edge[layer, k, n] = ycheck[n]
                        continue
                    nm_app = nm
                    if punct:
                        if variant & VARIANT_DIAG_PUNCT_FULL:
                            nm_app = q
                        elif variant & VARIANT_PUNCT_NM32:
                            nm_app = min(32, q)
                        elif variant & VARIANT_PUNCT_NM24:
                            nm_app = min(24, q)
                        if (variant & VARIANT_DIAG_PUNCT_FULL_FIRST) and it == 0:
                            nm_app = q
                        if (variant & VARIANT_PUNCT_FIRST_WHOLE) and first:
                            nm_app = q
                        if (variant & VARIANT_PUNCT_SECOND_WHOLE) and it == 0 and \
                                layer == second_layer[lay_col[layer, n]]:
                            nm_app = q
                        if variant & VARIANT_PUNCT_LEVELS:
                            app = levels_k(app, q, 3)
                            nm_app = q
                        elif variant & VARIANT_DIAG_PUNCT_LEVELS8:
                            app = levels_k(app, q, 7)
                            nm_app = q
                    if punct and narrow_bits and nm_app < q:
                        stored, dec = narrow_k(app, q, narrow_bits, narrow_step, nm)
                    else:
                        stored, dec = select_k(app, identity, nm_app, q)
                    if dec != app_dec[sym]:
                        clean = False
                    app_dec[sym] = dec
                    for i in range(q):
                        app_stored[sym, i] = stored[i]
                        app_val[sym, i] = app[i] if stored[i] else 0
                    y_edge[layer, k, n] = ycheck[n]

                # Store the new check state
                st_syn[layer, k] = syn
                st_rank[layer, k] = rank
                st_coord[layer, k] = coord
                st_min1[layer, k] = m1
                st_min2[layer, k] = m2
                st_edge[layer, k] = eg
                if keep_table:
                    st_t1[layer, k] = t1
                    st_t2[layer, k] = t2
                    st_te[layer, k] = te
                    st_rc[layer, k] = rc
                    st_rv[layer, k] = rv
        iterations = it + 1
        decisions[it] = app_dec
        if et and clean:
            break
    if clean:
        status = STATUS_OK
    return status, iterations, decisions[:iterations]


# Code tables for the kernels

class CodeArrays:
    def __init__(self, code):
        self.code = code
        self.gf = field(code.p)
        rows = code.rows
        self.dc = np.zeros(rows, np.int64)
        self.col = np.zeros((rows, DC_MAX), np.int64)
        self.shift = np.zeros((rows, DC_MAX), np.int64)
        self.exp = np.zeros((rows, DC_MAX), np.int64)
        for row in range(rows):
            for n, entry in enumerate(code.layer(row)):
                self.col[row, n] = entry.col
                self.shift[row, n] = entry.shift
                self.exp[row, n] = entry.exp
            self.dc[row] = len(code.layer(row))


_ARRAYS = {}


def code_arrays(code):
    key = id(code)
    if key not in _ARRAYS:
        _ARRAYS[key] = CodeArrays(code)
    return _ARRAYS[key]


# Symbol kinds in a job

def symbol_kinds(code, punct_cols=0, short_syms=0):
    """0 transmitted, 1 punctured, 2 shortened, per symbol."""
    kinds = np.zeros(code.n, np.int64)
    kinds[: punct_cols * code.z] = 1
    if short_syms:
        kinds[code.k - short_syms : code.k] = 2
    return kinds


@dataclass
class Result:
    status: int
    iterations: int
    changed: int
    output: np.ndarray  # polynomial form of unshortened information symbols
    decisions: np.ndarray  # power index of every symbol after each iteration
    channel_decisions: np.ndarray
    app0: tuple  # expanded channel vectors (stored, val, dec)


def channel_vectors(code, staged, punct_cols=0, short_syms=0, nm=NM_DEFAULT, variant=0):
    """APP init from the staged bit LLRs (array N x p of signed ints).
    VARIANT_CHANNEL_HALF (experimental) halves the bit-LLR sum at p >= 7."""
    gf = field(code.p)
    kinds = symbol_kinds(code, punct_cols, short_syms)
    stored = np.zeros((code.n, code.q), np.bool_)
    val = np.zeros((code.n, code.q), np.int64)
    dec = np.zeros(code.n, np.int64)
    identity = np.arange(code.q)
    staged = np.asarray(staged, np.int64).reshape(code.n, code.p)
    shift = 1 if (variant & VARIANT_CHANNEL_HALF) and code.p >= 7 else 0
    for sym in range(code.n):
        s, v, d = channel_k(staged[sym], kinds[sym], nm, code.p, code.q, gf.poly_of, identity, shift)
        stored[sym], val[sym], dec[sym] = s, v, d
    return stored, val, dec


def decode(code, staged, max_iter=10, et=True, punct_cols=0, short_syms=0, nm=NM_DEFAULT,
           variant=0):
    """Decode one frame from staged bit LLRs (N x p, mother layout)."""
    arrays = code_arrays(code)
    gf = arrays.gf
    stored, val, dec = channel_vectors(code, staged, punct_cols, short_syms, nm, variant)
    app0 = (stored.copy(), val.copy(), dec.copy())
    channel_dec = dec.copy()
    status, iterations, decisions = decode_k(
        stored, val, dec, arrays.dc, arrays.col, arrays.shift, arrays.exp,
        code.z, code.p, code.q, nm, max_iter, 1 if et else 0, gf.rot, gf.poly_of, variant,
        punct_cols * code.z)
    unshortened = code.k - short_syms
    output = gf.poly_of[dec[:unshortened]]
    changed = int(np.count_nonzero(dec[:unshortened] != channel_dec[:unshortened]))
    return Result(int(status), int(iterations), changed, output, decisions, channel_dec, app0)


# Per-function interface for unit testbenches

@dataclass
class TVec:
    """Truncated vector in the form of the specification."""

    q: int
    nm: int
    mask: int
    dec: int  # position among the set mask bits
    llr: list  # NM-1 values in increasing index order, decision skipped, unused entries 0

    @property
    def nm_eff(self):
        return min(self.nm, self.q)

    @staticmethod
    def from_expanded(stored, val, decision, nm=NM_DEFAULT):
        q = len(stored)
        indices = [x for x in range(q) if stored[x]]
        mask = sum(1 << x for x in indices)
        position = indices.index(int(decision))
        llr = [int(val[x]) for x in indices if x != decision]
        llr += [0] * (nm - 1 - len(llr))
        return TVec(q, nm, mask, position, llr)

    def indices(self):
        return [x for x in range(self.q) if (self.mask >> x) & 1]

    def decision(self):
        return self.indices()[self.dec]

    def expanded(self):
        stored = np.zeros(self.q, np.bool_)
        val = np.zeros(self.q, np.int64)
        indices = self.indices()
        decision = indices[self.dec]
        values = iter(self.llr)
        for x in indices:
            stored[x] = True
            val[x] = 0 if x == decision else next(values)
        return stored, val, decision

    def read(self):
        """Full vector and unstored flags."""
        stored, val, _ = self.expanded()
        full, unstored = read_full_k(stored, val, self.q)
        return full, unstored

    def fill(self):
        return max(self.llr[: self.nm_eff - 1], default=0)

    def multiply(self, e):
        """Multiply by alpha^e (rotate the nonzero symbols)."""
        gf = field(self.q.bit_length() - 1)
        stored, val, decision = self.expanded()
        rot = gf.rot[e % gf.order]
        new_stored = np.zeros_like(stored)
        new_val = np.zeros_like(val)
        new_stored[rot] = stored
        new_val[rot] = val
        return TVec.from_expanded(new_stored, new_val, rot[decision], self.nm)

    def divide(self, e):
        return self.multiply(-e)

    def pack(self, q_build=64):
        """Bits of vec_t {mask, dec, llr[NM-2:0]} at a build with Q = q_build.
        List entries from NM_eff - 1 up are written as 0."""
        if self.q > q_build:
            raise ValueError(f"GF({self.q}) vector on a build with Q = {q_build}")
        dec_w = max(1, (self.nm - 1).bit_length())
        word = 0
        for j, value in enumerate(self.llr[: self.nm_eff - 1]):
            word |= (value & 0x3F) << (W * j)
        word |= self.dec << (W * (self.nm - 1))
        word |= self.mask << (W * (self.nm - 1) + dec_w)
        return word

    @staticmethod
    def pack_width(nm=NM_DEFAULT, q_build=64):
        return q_build + max(1, (nm - 1).bit_length()) + W * (nm - 1)

    @staticmethod
    def unpack(word, q, nm=NM_DEFAULT):
        """Vector of a vec_t word. List entries from NM_eff - 1 up are read
        as 0, whatever the word holds there."""
        dec_w = max(1, (nm - 1).bit_length())
        used = min(nm, q) - 1
        llr = [(word >> (W * j)) & 0x3F if j < used else 0 for j in range(nm - 1)]
        dec = (word >> (W * (nm - 1))) & ((1 << dec_w) - 1)
        mask = (word >> (W * (nm - 1) + dec_w)) & ((1 << q) - 1)
        return TVec(q, nm, mask, dec, llr)


def pack_full(values, q_build=64):
    """Bits of full_t, value x at bits [6x+5:6x]."""
    word = 0
    for x, value in enumerate(values):
        word |= (int(value) & 0x3F) << (W * x)
    return word


def select(values, e=0, nm=NM_DEFAULT):
    """Radix select on a full check-domain vector of an edge with coefficient
    alpha^e. Returns the truncated vector (check domain)."""
    values = np.asarray(values, np.int64)
    q = len(values)
    gf = field(q.bit_length() - 1)
    priority = gf.rot[(-e) % gf.order]
    stored, decision = select_k(values, priority, nm, q)
    val = np.where(stored, values, 0)
    return TVec.from_expanded(stored, val, decision, nm)


def channel_vector(llr_bits, p, kind=0, nm=NM_DEFAULT):
    """Channel vector of one symbol from p signed bit LLRs.
    kind: 0 transmitted, 1 punctured, 2 shortened."""
    gf = field(p)
    bits = np.asarray([((int(v) + 32) & 0x3F) - 32 for v in llr_bits], np.int64)
    stored, val, decision = channel_k(bits, kind, nm, p, gf.q, gf.poly_of, np.arange(gf.q))
    return TVec.from_expanded(stored, val, decision, nm)


def channel_full(llr_bits, p):
    """Full channel vector c(x) before selection."""
    gf = field(p)
    hard = sum(1 << b for b, v in enumerate(llr_bits) if v < 0)
    return np.array([min(SAT, sum(abs(int(llr_bits[b])) for b in range(p)
                                  if ((gf.poly_of[x] ^ hard) >> b) & 1)) for x in range(gf.q)])


@dataclass
class State:
    """Compressed check state of one row."""

    p: int
    syndrome: int
    rank: int
    coord: list  # coord[i]: p-bit coordinates of unit vector e_i
    min1: list  # per basis element, zero for k >= rank
    min2: list
    edge: list
    basis: list = None  # deltas of the basis (not stored in hardware)
    table_min1: list = None  # trellis per delta, index 0 unused
    table_min2: list = None
    table_edge: list = None

    def pack(self, pmax=6):
        """Bits of state_t {syndrome, rank, coord, min1, min2, edge_pos}."""
        rank_w = (pmax).bit_length()
        word = 0
        shift = 0

        def put(value, width):
            nonlocal word, shift
            word |= (int(value) & ((1 << width) - 1)) << shift
            shift += width

        for k in range(pmax):
            put(self.edge[k] if k < self.p else 0, EDGE_W)
        for k in range(pmax):
            put(self.min2[k] if k < self.p else 0, W)
        for k in range(pmax):
            put(self.min1[k] if k < self.p else 0, W)
        for i in range(pmax):
            put(self.coord[i] if i < self.p else 0, pmax)
        put(self.rank, rank_w)
        put(self.syndrome, pmax)
        return word

    @staticmethod
    def pack_width(pmax=6):
        return pmax + pmax.bit_length() + pmax * pmax + pmax * (W + W + EDGE_W)


def check_node(vectors, p, order=None, variant=0):
    """Check node on truncated check-domain vectors u_0..u_{dc-1} (TVec).
    order: arrival order of the edge positions (table order by default).
    variant: experimental second-value rule (VARIANT_SECOND bits) or
    VARIANT_ERASED_BASIS, 0 for the specification."""
    gf = field(p)
    dc = len(vectors)
    ustored = np.zeros((dc, gf.q), np.bool_)
    uval = np.zeros((dc, gf.q), np.int64)
    y = np.zeros(dc, np.int64)
    for n, vector in enumerate(vectors):
        ustored[n], uval[n], y[n] = vector.expanded()
    order = np.arange(dc) if order is None else np.asarray(order, np.int64)
    erased = np.array([not vector.read()[0].any() for vector in vectors], np.bool_)
    if variant & VARIANT_ERASED_BASIS and erased.any():
        syn, rank, coord, m1, m2, eg, basis, t1, t2, te = erased_state_k(
            ustored, uval, y, order, erased, p, gf.q, gf.poly_of)
    else:
        syn, rank, coord, m1, m2, eg, basis, t1, t2, te = check_node_k(
            ustored, uval, y, order, p, gf.q, gf.poly_of)
    if variant & VARIANT_SECOND and not (variant & VARIANT_ERASED_BASIS and erased.any()):
        m2 = second_value_k(variant, rank, basis, coord, m1, m2, eg, t1, t2, te, p, gf.q)
    eg = np.where(np.arange(p) < rank, eg, 0)
    return State(p, int(syn), int(rank), [int(c) for c in coord], [int(v) for v in m1],
                 [int(v) for v in m2], [int(v) for v in eg], [int(b) for b in basis[:rank]],
                 [int(v) for v in t1], [int(v) for v in t2], [int(v) for v in te])


def recover(state, y_n, n):
    """Full c2v vector (check domain) of edge n whose decision was y_n."""
    gf = field(state.p)
    return recover_k(state.syndrome, state.rank, np.asarray(state.coord, np.int64),
                     np.asarray(state.min1, np.int64), np.asarray(state.min2, np.int64),
                     np.asarray(state.edge, np.int64), gf.poly_of[y_n], n, state.p, gf.q,
                     gf.poly_of)


def vnu_phase1(app, e, old_state=None, y_old=0, n=0):
    """Phase 1 on one edge. app: APP TVec (variable domain); old_state None in
    the first iteration. Returns (u full check domain, truncated u in the check
    domain, y_n check domain)."""
    p = app.q.bit_length() - 1
    gf = field(p)
    stored, val, _ = app.expanded()
    rot_e = gf.rot[e % gf.order]
    c2v_old = np.zeros(gf.q, np.int64) if old_state is None else recover(old_state, y_old, n)
    u = vnu_u_k(stored, val, c2v_old, rot_e, gf.q)
    u_check = np.zeros(gf.q, np.int64)
    u_check[rot_e] = u
    truncated = select(u_check, e, app.nm)
    return u_check, truncated, truncated.decision()


def vnu_phase2(app, e, old_state, y_old, n, new_state, y_new):
    """Phase 2 on one edge. Returns (new APP TVec in the variable domain,
    full app vector in the variable domain, flip flag)."""
    p = app.q.bit_length() - 1
    gf = field(p)
    stored, val, decision = app.expanded()
    rot_e = gf.rot[e % gf.order]
    c2v_old = np.zeros(gf.q, np.int64) if old_state is None else recover(old_state, y_old, n)
    u = vnu_u_k(stored, val, c2v_old, rot_e, gf.q)
    full = vnu_app_k(u, recover(new_state, y_new, n), rot_e, gf.q)
    new_stored, new_dec = select_k(full, np.arange(gf.q), app.nm, gf.q)
    new_app = TVec.from_expanded(new_stored, np.where(new_stored, full, 0), new_dec, app.nm)
    return new_app, full, bool(new_dec != decision)
