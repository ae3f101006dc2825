#!/usr/bin/env python3
"""Write the stimulus and expected vectors of the APP memory testbench.

Every group of every shift of a Z = 63 block column is written through the
permutation's write path and read back through its read path. Expected values
come from the truncated-vector multiply of the reference model.
"""

import argparse
import random
import sys

from nblmodel.fixed import W as LLR_W
from nblmodel.fixed import TVec

Z = 63
COLUMNS = 24
LLR_MAX = 63


def random_vector(rng, p, nm):
    """A stored vector in the check domain, biased towards the corner cases."""
    q = 1 << p
    stored = min(q, nm)
    kind = rng.randrange(8)
    if q <= nm:
        indices = list(range(q))
    elif kind == 0:
        indices = list(range(nm))
    elif kind == 1:
        indices = list(range(q - nm, q))
    elif kind == 2:
        indices = [0] + list(range(q - nm + 1, q))
    else:
        pool = list(range(1, q))
        with_zero = rng.random() < 0.5
        indices = sorted(rng.sample(pool, nm - with_zero) + [0] * with_zero)
    mask = sum(1 << x for x in indices)

    if indices[0] == 0 and rng.random() < 0.3:
        dec = 0
    elif rng.random() < 0.2:
        dec = stored - 1
    else:
        dec = rng.randrange(stored)

    shape = rng.randrange(6)
    if shape == 0:
        llr = [0] * (stored - 1)
    elif shape == 1:
        llr = [LLR_MAX] * (stored - 1)
    else:
        llr = [rng.randrange(LLR_MAX + 1) for _ in range(stored - 1)]
    llr += [0] * (nm - stored)
    return TVec(q, nm, mask, dec, llr)


def with_noise(rng, vector, word):
    """Fill the unused list entries of a field stored whole with noise, which the model
    reads as 0 and every product must clear."""
    for j in range(vector.nm_eff - 1, vector.nm - 1):
        word |= rng.randrange(1, LLR_MAX + 1) << (LLR_W * j)
    return word


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pmax", type=int, required=True)
    parser.add_argument("--nm", type=int, required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    q_build = 1 << args.pmax
    groups = (Z + args.lanes - 1) // args.lanes
    records = 0

    with open(args.out, "w") as out:
        for p in range(4, args.pmax + 1):
            order = (1 << p) - 1
            out.write(f"1 {p}\n")
            for shift in range(Z):
                column = (5 * shift + p) % COLUMNS
                out.write(f"2 {shift} {column}\n")
                for group in range(groups):
                    # Cover every exponent on both paths, same and different ones
                    e_write = (shift * groups + group) % order
                    if shift % 2 == 0:
                        e_read = e_write
                    else:
                        e_read = (shift * groups + 3 * group + 1) % order
                    out.write(f"3 {group} {e_write} {e_read}\n")
                    for lane in range(args.lanes):
                        if args.lanes * group + lane >= Z:
                            continue
                        check = random_vector(rng, p, args.nm)
                        stored = check.divide(e_write)
                        read = stored.multiply(e_read)
                        words = [v.pack(q_build) for v in (check, stored, read)]
                        if rng.random() < 0.25:
                            words[0] = with_noise(rng, check, words[0])
                        out.write(f"4 {lane} " + " ".join(f"{w:x}" for w in words) + "\n")
                        records += 1
        out.write("0\n")

    print(f"app_vectors: {records} lane records for LANES={args.lanes} NM={args.nm} "
          f"GF_PMAX={args.pmax} in {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
