# Systematic QC encoder

import numpy as np

from .gf import field


def encode_full(code, info):
    """Codeword (power-order indices, N symbols) from K information symbols
    given as power-order indices."""
    gf = field(code.p)
    info = np.asarray(info, np.int64)
    if info.shape != (code.k,):
        raise ValueError(f"expected {code.k} information symbols")
    word = np.zeros(code.n, np.int64)
    word[: code.k] = info
    z = code.z
    rows = np.arange(z)

    # Solve block row i for the parity of column info_cols + i
    for i in range(code.rows):
        parity_col = code.info_cols + i
        total = np.zeros(z, np.int64)
        diagonal_exp = None
        for entry in code.layer(i):
            if entry.col == parity_col:
                diagonal_exp = entry.exp
                continue
            symbols = word[entry.col * z + (rows + entry.shift) % z]
            total ^= gf.poly_of[gf.rot[entry.exp][symbols]]
        word[parity_col * z : (parity_col + 1) * z] = gf.div_exp(gf.index_of[total], diagonal_exp)
    return word


def transmitted_mask(code, punct_cols=0, short_syms=0):
    """True for every symbol that an ENCODE writes and a DECODE reads."""
    mask = np.ones(code.n, bool)
    mask[: punct_cols * code.z] = False
    if short_syms:
        mask[code.k - short_syms : code.k] = False
    return mask


def encode(code, info_poly, punct_cols=0, short_syms=0):
    """ENCODE job: K - short_syms information bytes (polynomial form) in,
    transmitted codeword bytes (polynomial form) out, and the full codeword."""
    gf = field(code.p)
    info_poly = np.asarray(info_poly, np.int64)
    if info_poly.shape != (code.k - short_syms,):
        raise ValueError(f"expected {code.k - short_syms} information symbols")
    info = np.zeros(code.k, np.int64)
    info[: code.k - short_syms] = gf.index_of[info_poly & (code.q - 1)]
    word = encode_full(code, info)
    sent = gf.poly_of[word[transmitted_mask(code, punct_cols, short_syms)]]
    return sent, word


def syndrome_galois(code, word):
    """H c^T computed with galois, in polynomial form (independent of gf.py)."""
    galois_field = field(code.p).galois()
    alpha = galois_field(2)
    powers = [int(alpha**i) for i in range(code.q - 1)]
    word = np.asarray(word, np.int64)
    poly = np.where(word == 0, 0, np.asarray(powers)[(word - 1) % (code.q - 1)])
    c = galois_field(poly)
    z = code.z
    rows = np.arange(z)
    syndrome = galois_field(np.zeros(code.rows * z, np.int64))
    for entry in code.entries:
        products = alpha**entry.exp * c[entry.col * z + (rows + entry.shift) % z]
        syndrome[entry.row * z : (entry.row + 1) * z] += products
    return np.asarray(syndrome, dtype=np.int64)


def is_codeword(code, word):
    return not np.any(syndrome_galois(code, word))
