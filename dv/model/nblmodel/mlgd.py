# Majority-logic decoder of cyclic codes

from dataclasses import dataclass, replace

import numpy as np
from numba import njit

from . import channel
from .gf import field

ML_NM = 3
WIDTH = 4
INIT_MUL = 3
INIT_SHIFT = 3
INIT_ROUND = 0
UNLISTED_OFFSET = 2
UNBOUNDED = 1 << 40

STATUS_OK = 0
STATUS_MAX_ITER = 1

KIND_CHANNEL = 0
KIND_SHORTENED = 2


@dataclass
class Params:
    """Choices of the decoder. The defaults are the specification."""

    nm: int = ML_NM
    width: int = WIDTH  # 0 gives unbounded deficits
    init_mul: int = INIT_MUL
    init_shift: int = INIT_SHIFT
    init_round: int = INIT_ROUND  # 1 adds half of 2^shift before the shift
    unlisted: int = UNLISTED_OFFSET  # an unlisted candidate starts at the list's fill plus this
    displace: bool = True
    ties: int = 0  # other tie rules, for accuracy runs only (see flags)
    real: bool = False  # deficits from the unquantized bit LLRs, for the reference only

    def dmax(self):
        return UNBOUNDED if self.width == 0 else (1 << self.width) - 1

    def list_length(self, q):
        return min(self.nm, q)

    def flags(self):
        """Bit 0 displacement, then the tie rules that differ from the
        specification: bit 1 displace on an equal deficit, bit 2 victim in
        the lowest slot, bit 3 candidate of the largest value, bit 4
        decision in the highest slot."""
        return int(self.displace) | (self.ties << 1)


def full_params(params=None):
    """The reference: every symbol listed and unbounded deficits, the same init."""
    params = params or Params()
    return replace(params, nm=1 << 8, width=0)


def parse(name):
    """'mlgd' (the specification), 'mlgd_full' (every symbol listed, unbounded
    deficits), 'mlgd_real' (the same from unquantized LLRs), each optionally
    followed by ':' and options joined by ',': nm=8, width=6, mul=3, shift=3,
    unlisted=4, displace=0, ties=<bits of flags() from bit 1> (mlgd:nm=8,width=6)."""
    base, _, options = name.partition(":")
    params = Params()
    for option in filter(None, options.split(",")):
        key, _, value = option.partition("=")
        fields = {"nm": "nm", "width": "width", "mul": "init_mul", "shift": "init_shift", "round": "init_round",
                  "unlisted": "unlisted", "displace": "displace", "ties": "ties"}
        if key not in fields:
            raise ValueError(f"unknown option {key} in model {name}")
        setattr(params, fields[key], int(value) if key != "displace" else bool(int(value)))
    if base == "mlgd_full":
        return full_params(params)
    if base == "mlgd_real":
        return replace(full_params(params), real=True)
    if base != "mlgd":
        raise ValueError(f"unknown model {name}")
    return params


# Init

@njit(cache=True)
def init_list_k(bit_deficits, hard, p, q, m, dmax, symbols, deficits):
    """List of one symbol: the m flip masks f first in (D(f), f) order, where
    D(f) is the saturated sum of the bit deficits of the bits set in f."""
    totals = np.empty(q, bit_deficits.dtype)
    for f in range(q):
        total = bit_deficits[0] * 0
        for b in range(p):
            if (f >> b) & 1:
                total += bit_deficits[b]
        totals[f] = min(total, dmax)

    # A stable sort keeps equal deficits in mask order
    order = np.argsort(totals, kind="mergesort")
    for slot in range(m):
        symbols[slot] = hard ^ order[slot]
        deficits[slot] = totals[order[slot]]


@njit(cache=True)
def init_fixed_k(staged, kinds, p, q, m, dmax, mul, shift, rounding, z, symbols, deficits):
    bit_deficits = np.zeros(p, np.int64)
    half = (1 << shift) >> 1 if rounding else 0
    for j in range(staged.shape[0]):
        if kinds[j] == KIND_SHORTENED:
            z[j] = 0
            for slot in range(m):
                symbols[j, slot] = slot
                deficits[j, slot] = 0 if slot == 0 else dmax
            continue
        hard = 0
        for b in range(p):
            if staged[j, b] < 0:
                hard |= 1 << b
            bit_deficits[b] = min((abs(staged[j, b]) * mul + half) >> shift, dmax)
        z[j] = hard
        init_list_k(bit_deficits, hard, p, q, m, dmax, symbols[j], deficits[j])


@njit(cache=True)
def init_real_k(llr, kinds, p, q, m, factor, z, symbols, deficits):
    dmax = np.inf
    bit_deficits = np.zeros(p, np.float64)
    for j in range(llr.shape[0]):
        if kinds[j] == KIND_SHORTENED:
            z[j] = 0
            for slot in range(m):
                symbols[j, slot] = slot
                deficits[j, slot] = 0.0 if slot == 0 else dmax
            continue
        hard = 0
        for b in range(p):
            if llr[j, b] < 0:
                hard |= 1 << b
            bit_deficits[b] = abs(llr[j, b]) * factor
        z[j] = hard
        init_list_k(bit_deficits, hard, p, q, m, dmax, symbols[j], deficits[j])


# Passes

@njit(cache=True)
def mul_poly(a, e, poly_of, index_of, order):
    if a == 0:
        return 0
    return poly_of[(index_of[a] - 1 + e) % order + 1]


@njit(cache=True)
def syndrome_k(z, cols, exps, n, rho, poly_of, index_of, order, syndrome):
    zero = True
    for i in range(n):
        total = 0
        for k in range(rho):
            total ^= mul_poly(z[cols[i, k]], exps[i, k], poly_of, index_of, order)
        syndrome[i] = total
        if total != 0:
            zero = False
    return zero


@njit(cache=True)
def update_k(votes, rho, symbols, deficits, where, m, dmax, unlisted, flags, counts, t):
    """Apply the rho votes of one symbol to its list at once. Slot 0 holds the
    decision. `where` maps a symbol to its slot or -1 and is kept up to date."""

    # Count votes per slot, and find the unlisted symbol with the most votes
    for slot in range(m):
        counts[slot] = 0
    candidate = -1
    candidate_votes = 0
    for k in range(rho):
        slot = where[votes[k]]
        if slot >= 0:
            counts[slot] += 1
            continue
        same = 0
        for other in range(rho):
            if votes[other] == votes[k]:
                same += 1
        if same > candidate_votes or (same == candidate_votes and
                                      (votes[k] > candidate if flags & 8 else votes[k] < candidate)):
            candidate_votes = same
            candidate = votes[k]

    # Deficits after the votes, against the present decision
    decision_votes = counts[0]
    fill = deficits[0]
    t[0] = deficits[0]
    for slot in range(1, m):
        t[slot] = deficits[slot] + decision_votes - counts[slot]
        if deficits[slot] > fill:
            fill = deficits[slot]

    # Displace the entry of largest deficit, the highest slot on a tie
    if candidate >= 0 and flags & 1 and m > 1:
        victim = 1
        for slot in range(2, m):
            if t[slot] > t[victim] or (t[slot] == t[victim] and not flags & 4):
                victim = slot
        start = min(fill + unlisted, dmax)
        t_candidate = start + decision_votes - candidate_votes
        if t_candidate < t[victim] or (t_candidate == t[victim] and flags & 2):
            where[symbols[victim]] = -1
            symbols[victim] = candidate
            where[candidate] = victim
            t[victim] = t_candidate

    # New decision at the lowest deficit below 0, the lowest slot on a tie
    low = t[0]
    best = 0
    for slot in range(1, m):
        if t[slot] < low or (t[slot] == low and low < 0 and flags & 16):
            low = t[slot]
            best = slot
    for slot in range(m):
        deficits[slot] = min(t[slot] - low, dmax)
    if best != 0:
        symbol = symbols[best]
        symbols[best] = symbols[0]
        symbols[0] = symbol
        where[symbols[best]] = best
        where[symbol] = 0
        value = deficits[best]
        deficits[best] = deficits[0]
        deficits[0] = value


@njit(cache=True)
def vote_pass_k(z, syndrome, kinds, cols, exps, n, rho, poly_of, index_of, order, symbols, deficits, where,
                m, dmax, unlisted, flags, votes, counts, t):
    for j in range(n):
        if kinds[j] == KIND_SHORTENED:
            continue
        for k in range(rho):
            i = (j - cols[0, k]) % n
            s = syndrome[i]
            votes[k] = z[j] if s == 0 else z[j] ^ mul_poly(s, order - exps[i, k], poly_of, index_of, order)
        update_k(votes, rho, symbols[j], deficits[j], where[j], m, dmax, unlisted, flags, counts, t)
        z[j] = symbols[j, 0]


@njit(cache=True)
def run_k(z, symbols, deficits, kinds, cols, exps, n, rho, q, poly_of, index_of, m, dmax, unlisted, flags,
          max_iter, et, trace, tr_synd, tr_dec, tr_sym, tr_def):
    """Iterations from an initialized state. Returns status and vote passes run."""
    order = q - 1
    where = -np.ones((n, q), np.int64)
    for j in range(n):
        for slot in range(m):
            where[j, symbols[j, slot]] = slot
    if trace:
        tr_dec[0] = z
        tr_sym[0] = symbols
        tr_def[0] = deficits
    syndrome = np.zeros(n, np.int64)
    votes = np.zeros(rho, np.int64)
    counts = np.zeros(m, np.int64)
    t = np.zeros(m, deficits.dtype)
    for it in range(max_iter):
        zero = syndrome_k(z, cols, exps, n, rho, poly_of, index_of, order, syndrome)
        if trace:
            tr_synd[it] = syndrome
        if et and zero:
            return STATUS_OK, it
        vote_pass_k(z, syndrome, kinds, cols, exps, n, rho, poly_of, index_of, order, symbols, deficits,
                    where, m, dmax, unlisted, flags, votes, counts, t)
        if trace:
            tr_dec[it + 1] = z
            tr_sym[it + 1] = symbols
            tr_def[it + 1] = deficits

    # Verdict
    zero = syndrome_k(z, cols, exps, n, rho, poly_of, index_of, order, syndrome)
    if trace:
        tr_synd[max_iter] = syndrome
    return (STATUS_OK if zero else STATUS_MAX_ITER), max_iter


@dataclass
class Result:
    status: int
    iterations: int
    changed: int
    output: np.ndarray  # polynomial form, the information symbols that are not shortened
    decisions: np.ndarray  # power order, every symbol after the last pass
    channel_decisions: np.ndarray  # power order
    list_symbols: np.ndarray = None  # polynomial form, n x ML_NM after the last pass
    list_deficits: np.ndarray = None
    syndromes: np.ndarray = None  # traced: polynomial form, one row per syndrome pass
    pass_decisions: np.ndarray = None  # traced: polynomial form, row 0 the init, then one row per vote pass
    pass_symbols: np.ndarray = None  # traced: the lists, same rows
    pass_deficits: np.ndarray = None


def symbol_kinds(code, short_syms=0):
    kinds = np.full(code.n, KIND_CHANNEL, np.int64)
    if short_syms:
        kinds[code.n - short_syms :] = KIND_SHORTENED
    return kinds


def decode(code, staged, max_iter=10, et=True, short_syms=0, params=None, trace=False, real_llr=None):
    """Decode one frame from its staged bit LLRs (n x p, 6-bit signed, 0 at
    shortened symbols). A model with real-valued init takes real_llr instead."""
    params = params or Params()
    gf = field(code.p)
    n, m = code.n, params.list_length(code.q)
    kinds = symbol_kinds(code, short_syms)
    z = np.zeros(n, np.int64)
    symbols = np.zeros((n, m), np.int64)
    if params.real:
        deficits = np.zeros((n, m), np.float64)
        dmax = np.inf
        factor = channel.DEMAP_SCALE * params.init_mul / (1 << params.init_shift)
        init_real_k(np.asarray(real_llr, np.float64).reshape(n, code.p), kinds, code.p, code.q, m, factor, z,
                    symbols, deficits)
    else:
        deficits = np.zeros((n, m), np.int64)
        dmax = params.dmax()
        init_fixed_k(np.asarray(staged, np.int64).reshape(n, code.p), kinds, code.p, code.q, m, dmax,
                     params.init_mul, params.init_shift, params.init_round, z, symbols, deficits)
    channel_decisions = z.copy()
    cols, exps = code.rows()
    rows = max_iter + 1 if trace else 1
    tr_synd = np.zeros((rows, n), np.int64)
    tr_dec = np.zeros((rows, n), np.int64)
    tr_sym = np.zeros((rows, n, m if trace else 1), np.int64)
    tr_def = np.zeros((rows, n, m if trace else 1), deficits.dtype)
    status, iterations = run_k(z, symbols, deficits, kinds, cols, exps, n, code.rho, code.q, gf.poly_of,
                               gf.index_of, m, dmax, params.unlisted, params.flags(), max_iter,
                               1 if et else 0, trace, tr_synd, tr_dec, tr_sym, tr_def)
    first, last = n - code.k, n - short_syms
    result = Result(int(status), int(iterations),
                    int(np.count_nonzero(z[first:last] != channel_decisions[first:last])),
                    z[first:last].copy(), gf.index_of[z], gf.index_of[channel_decisions], symbols, deficits)
    if trace:
        passes = result.iterations + 1
        result.syndromes = tr_synd[:passes]
        result.pass_decisions = tr_dec[:passes]
        result.pass_symbols = tr_sym[:passes]
        result.pass_deficits = tr_def[:passes]
    return result


# Floating-point Min-max on the same H

_FLOAT_ROWS = {}


def float_rows(code):
    """The layered float kernel's tables with one layer per check row (Z = 1)."""
    if code.name not in _FLOAT_ROWS:
        cols, exps = code.rows()
        _FLOAT_ROWS[code.name] = (np.full(code.n, code.rho, np.int64), cols.copy(),
                                  np.zeros_like(cols), exps.copy())
    return _FLOAT_ROWS[code.name]


def float_decode(code, bit_llr, max_iter=10, et=True, short_syms=0):
    """Full-vector floating-point Min-max from real bit LLRs (n x p). Returns
    (decisions in power order, iterations)."""
    from . import floatmm

    gf = field(code.p)
    llr = floatmm.symbol_llrs(code, bit_llr)
    if short_syms:
        llr[code.n - short_syms :] = floatmm.KNOWN
        llr[code.n - short_syms :, 0] = 0.0
    dc, cols, shifts, exps = float_rows(code)
    decisions, iterations, _ = floatmm.decode_float_k(llr, dc, cols, shifts, exps, 1, code.p, code.q, max_iter,
                                                      1 if et else 0, gf.rot, gf.poly_of, gf.index_of, 0)
    return decisions, int(iterations)
