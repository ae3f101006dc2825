#!/usr/bin/env python3
"""Check-node unit test vectors, expected values from the reference model."""

import argparse
import os
import random
import sys

import numpy as np

from nblmodel.fixed import SAT, TVec, check_node, recover
from nblmodel.gf import field

# Row modes, one bit each
MODE_GAPS = 1
MODE_BACKPRESSURE = 2
MODE_MEASURE = 4
NO_FLUSH = 63


def subspace(p, dim, rng):
    """Random subspace of GF(2)^p of the given dimension, as a set of vectors."""
    span = {0}
    while len(span) < (1 << dim):
        v = rng.randrange(1, 1 << p)
        if v not in span:
            span |= {s ^ v for s in span}
    return span


def edge_vector(gf, nm, kind, rng, space, owner=False):
    """One truncated check-domain vector of the given kind. An owner vector of
    kind "owner" holds the row's most reliable deviations."""
    q = gf.q
    keep = min(nm, q)
    y = rng.randrange(q)
    if kind == "lowrank":
        near = [gf.index_of[gf.poly_of[y] ^ v] for v in space if v != 0]
        rng.shuffle(near)
        chosen = {y} | set(near[: keep - 1])
        rest = [x for x in range(q) if x not in chosen]
        rng.shuffle(rest)
        chosen |= set(rest[: keep - len(chosen)])
    else:
        rest = [x for x in range(q) if x != y]
        rng.shuffle(rest)
        chosen = {y} | set(rest[: keep - 1])
    stored = np.zeros(q, np.bool_)
    val = np.zeros(q, np.int64)
    for x in chosen:
        stored[x] = True
        if x == y:
            continue
        delta = gf.poly_of[x] ^ gf.poly_of[y]
        if kind == "random":
            val[x] = SAT if rng.random() < 0.2 else rng.randrange(SAT + 1)
        elif kind == "ties":
            val[x] = rng.choice([0, 1, 1, 5, 5, SAT])
        elif kind == "lowrank":
            val[x] = rng.randrange(21) if delta in space else SAT
        elif kind == "zero":
            val[x] = 0
        elif kind == "sat":
            val[x] = SAT
        elif kind == "owner":
            val[x] = rng.randrange(12) if owner else rng.randrange(8, SAT + 1)
        else:
            raise ValueError(kind)
    return TVec.from_expanded(stored, val, y, nm)


class Writer:
    def __init__(self, pmax, nm):
        self.pmax = pmax
        self.nm = nm
        self.q_build = 1 << pmax
        self.vec_w = TVec.pack_width(nm, self.q_build)
        self.rows = []
        self.edges = []
        self.checks = []

    def row(self, p, vectors, order, kind, mode, flush_at, rng):
        """Record one row; returns the model state (None when flushed)."""
        dc = len(vectors)
        first_edge = len(self.edges)
        for position, n in enumerate(order):
            last = 1 if position == dc - 1 else 0
            word = vectors[n].pack(self.q_build)
            word |= n << self.vec_w
            word |= vectors[n].decision() << (self.vec_w + 5)
            word |= last << (self.vec_w + 13)
            self.edges.append(word)
        state = None
        state_word = 0
        if flush_at == NO_FLUSH:
            state = check_node(vectors, p, order)
            state_word = state.pack(self.pmax)
            self.add_checks(len(self.rows), p, state, vectors, rng)
        self.rows.append((p, dc, flush_at, mode, first_edge, state_word, kind, state))
        return state

    def add_checks(self, row_index, p, state, vectors, rng):
        """Recovery checks: every basis edge, one other edge, one edge outside the row."""
        gf = field(p)
        dc = len(vectors)
        edges = sorted({state.edge[k] for k in range(state.rank)})
        edges.append(rng.randrange(dc))
        picks = [(n, vectors[n].decision()) for n in edges]
        picks.append((31 if dc < 32 else rng.randrange(dc), rng.randrange(gf.q)))
        for n, y in picks:
            full = recover(state, y, n)
            word = 0
            for x, value in enumerate(full):
                word |= int(value) << (6 * x)
            word |= n << (6 * self.q_build)
            word |= y << (6 * self.q_build + 5)
            word |= row_index << (6 * self.q_build + 13)
            self.checks.append(word)

    def write(self, out):
        os.makedirs(out, exist_ok=True)
        state_w = self.pmax + self.pmax.bit_length() + self.pmax * self.pmax + self.pmax * 17
        with open(os.path.join(out, "rows.hex"), "w") as f:
            for p, dc, flush_at, mode, first_edge, state_word, _, _ in self.rows:
                word = state_word
                word |= first_edge << state_w
                word |= mode << (state_w + 16)
                word |= flush_at << (state_w + 20)
                word |= dc << (state_w + 26)
                word |= p << (state_w + 32)
                f.write(f"{word:x}\n")
        with open(os.path.join(out, "edges.hex"), "w") as f:
            for word in self.edges:
                f.write(f"{word:x}\n")
        with open(os.path.join(out, "checks.hex"), "w") as f:
            for word in self.checks:
                f.write(f"{word:x}\n")
        with open(os.path.join(out, "counts.hex"), "w") as f:
            f.write(f"{len(self.rows):x}\n{len(self.edges):x}\n{len(self.checks):x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pmax", type=int, default=6)
    parser.add_argument("--nm", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rows", type=int, default=40, help="random rows per field")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    writer = Writer(args.pmax, args.nm)
    kinds = ["random", "ties", "lowrank", "zero", "sat", "owner"]
    tally = {}

    def add(p, dc, kind, mode, flush_at=NO_FLUSH, dim=None):
        gf = field(p)
        space = subspace(p, rng.randrange(p) if dim is None else dim, rng)
        owners = set(rng.sample(range(dc), rng.randrange(1, 3))) if kind == "owner" else set()
        vectors = [edge_vector(gf, args.nm, kind, rng, space, n in owners) for n in range(dc)]
        order = list(range(dc))
        rng.shuffle(order)
        state = writer.row(p, vectors, order, kind, mode, flush_at, rng)
        key = "flush" if state is None else kind
        tally[key] = tally.get(key, 0) + 1
        if state is not None and state.rank < p:
            tally["rank below p"] = tally.get("rank below p", 0) + 1
        if state is not None:
            owned = [state.edge[k] for k in range(state.rank)]
            if any(owned.count(n) >= 2 for n in owned):
                tally["edge owning two or more elements"] = tally.get(
                    "edge owning two or more elements", 0) + 1

    for p in range(4, args.pmax + 1):
        # Random rows of every kind and degree
        for _ in range(args.rows):
            mode = rng.choice([0, MODE_GAPS, MODE_BACKPRESSURE, MODE_GAPS | MODE_BACKPRESSURE])
            add(p, rng.randrange(2, 33), rng.choice(kinds), mode)

        # Small rows back to back
        for _ in range(12):
            add(p, rng.randrange(2, 5), rng.choice(kinds), 0)

        # Edges that own two or more basis elements
        for _ in range(8):
            add(p, rng.randrange(3, 33), "owner", rng.choice([0, MODE_GAPS]))

        # Rank below p on purpose, every dimension
        for dim in range(p):
            add(p, rng.randrange(4, 20), "lowrank", 0, dim=dim)

        # Flush in mid-row, then rows that must come out clean
        for _ in range(3):
            dc = rng.randrange(3, 33)
            add(p, dc, "random", 0)
            add(p, dc, "random", rng.choice([0, MODE_GAPS]), flush_at=rng.randrange(1, dc))
            add(p, rng.randrange(2, 33), "ties", 0)

    # Throughput and latency at the largest field, and at every field of a GF(256) build, from
    # the smallest degree that must keep the rate
    measured = [args.pmax] if args.pmax <= 6 else range(4, args.pmax + 1)
    for p in measured:
        low = 12 if p <= 6 else 16
        for dc in [low] * 6 + [32] * 3 + [low + 1] * 3:
            add(p, dc, "random", MODE_MEASURE)

    writer.write(args.out)
    print(f"cnu_vectors: {len(writer.rows)} rows, {len(writer.edges)} edges, "
          f"{len(writer.checks)} recovery checks (NM={args.nm}, GF_PMAX={args.pmax})")
    print("cnu_vectors: " + ", ".join(f"{k} {v}" for k, v in sorted(tally.items())))
    return 0


if __name__ == "__main__":
    sys.exit(main())
