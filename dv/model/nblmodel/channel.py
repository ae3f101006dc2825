# BPSK over AWGN and the 6-bit demapper

import numpy as np

from .gf import field

# Demapper scale: stored bit LLR = round(DEMAP_SCALE * 2y / sigma^2), clipped to 6 bits
DEMAP_SCALE = 1.5
LLR_MIN = -32
LLR_MAX = 31


def sigma(code, ebn0_db, punct_cols=0, short_syms=0):
    """Noise deviation for the rate of the transmitted symbols."""
    rate = (code.k - short_syms) / (code.n - punct_cols * code.z - short_syms)
    return float(np.sqrt(1.0 / (2.0 * rate * 10 ** (ebn0_db / 10.0))))


def bits_of(code, word):
    """N x p bits of a power-order codeword (bit b of the polynomial form)."""
    gf = field(code.p)
    poly = gf.poly_of[np.asarray(word, np.int64)]
    return (poly[:, None] >> np.arange(code.p)) & 1


def transmit(code, word, ebn0_db, rng, punct_cols=0, short_syms=0):
    """Real-valued bit LLRs 2y/sigma^2 (N x p) for BPSK, bit 0 sent as +1."""
    noise_sigma = sigma(code, ebn0_db, punct_cols, short_syms)
    symbols = 1.0 - 2.0 * bits_of(code, word)
    received = symbols + noise_sigma * rng.standard_normal(symbols.shape)
    return 2.0 * received / noise_sigma**2


def quantize(llr, scale=DEMAP_SCALE):
    return np.clip(np.rint(llr * scale), LLR_MIN, LLR_MAX).astype(np.int64)


def staged_llrs(code, quantized, punct_cols=0, short_syms=0):
    """Mother-layout bit LLRs as the staging RAM holds them: 0 at punctured
    and shortened symbols."""
    staged = np.array(quantized, np.int64).reshape(code.n, code.p)
    staged[: punct_cols * code.z] = 0
    if short_syms:
        staged[code.k - short_syms : code.k] = 0
    return staged
