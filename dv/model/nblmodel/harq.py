# HARQ combining and write-back

from dataclasses import dataclass

import numpy as np

from . import cyclic, encoder, fixed, mlgd

LLR_MIN = -32
LLR_MAX = 31


def signed6(values):
    """Two's complement value of the low 6 bits of each byte."""
    low = np.asarray(values, np.int64) & 0x3F
    return np.where(low >= 32, low - 64, low)


def new_llrs(code, llr_bytes, punct_cols=0, short_syms=0):
    """Mother-layout bit LLRs (N x p) of a DECODE's LLR buffer, 0 at every
    symbol that is not transmitted."""
    if isinstance(code, cyclic.CyclicCode):
        mask = cyclic.transmitted_mask(code, short_syms)
    else:
        mask = encoder.transmitted_mask(code, punct_cols, short_syms)
    llr = np.zeros((code.n, code.p), np.int64)
    llr[mask] = signed6(llr_bytes).reshape(-1, code.p)
    return llr


def combine(code, llr_bytes, harq_bytes, combine_flag, punct_cols=0, short_syms=0):
    """Combined bit LLRs (N x p) that the staging RAM holds and the HARQ
    write-back carries."""
    new = new_llrs(code, llr_bytes, punct_cols, short_syms)
    if not combine_flag:
        return new
    old = signed6(harq_bytes).reshape(code.n, code.p)
    return np.clip(new + old, LLR_MIN, LLR_MAX)


def write_back(combined):
    """HARQ buffer bytes: every LLR sign-extended to 8 bits."""
    return np.asarray(combined, np.int64).reshape(-1) & 0xFF


@dataclass
class Attempt:
    staged: np.ndarray  # N x p combined bit LLRs
    harq_out: np.ndarray  # N x p bytes of the HARQ buffer after the job
    result: fixed.Result


def decode(code, llr_bytes, harq_bytes, combine_flag, punct_cols=0, short_syms=0, max_iter=10, et=True,
           nm=fixed.NM_DEFAULT, variant=0):
    """One DECODE with a HARQ buffer: combine, write back, decode. harq_bytes
    is the buffer before the job and is read only when combine_flag is set.
    A cyclic code is decoded by the majority-logic model."""
    staged = combine(code, llr_bytes, harq_bytes, combine_flag, punct_cols, short_syms)
    if isinstance(code, cyclic.CyclicCode):
        result = mlgd.decode(code, staged, max_iter, et, short_syms)
        if result.status == mlgd.STATUS_OK and not cyclic.is_codeword(code, result.decisions):
            raise AssertionError("majority-logic decoder reported OK on a word that fails H c = 0")
        return Attempt(staged, write_back(staged), result)
    result = fixed.decode(code, staged, max_iter, et, punct_cols, short_syms, nm, variant)
    if result.status == fixed.STATUS_OK and not encoder.is_codeword(code, result.decisions[-1]):
        raise AssertionError("decoder reported OK on a word that fails H c = 0")
    return Attempt(staged, write_back(staged), result)
