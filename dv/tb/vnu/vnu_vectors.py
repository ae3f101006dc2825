#!/usr/bin/env python3
"""Stimulus and expected results for the variable-node and select testbenches.

Expected values come from the fixed-point reference model (nblmodel.fixed).
Every record is one line of hex for $readmemh, laid out as the packed
structs of the testbenches (first struct member in the most significant bits).
"""

import argparse
import os
import random

import numpy as np

from nblmodel import fixed
from nblmodel.gf import field

W = fixed.W
SAT = fixed.SAT
EDGE_W = fixed.EDGE_W
DC_MAX = fixed.DC_MAX


class Layout:
    """Widths of one build."""

    def __init__(self, nm, pmax):
        self.nm = nm
        self.pmax = pmax
        self.q_build = 1 << pmax
        self.vec_w = fixed.TVec.pack_width(nm, self.q_build)
        self.state_w = fixed.State.pack_width(pmax)
        self.full_w = W * self.q_build
        self.field_w = 4 if pmax >= 8 else 3
        self.sym_w = max(6, pmax)


def pack_fields(fields):
    """Concatenate (value, width) pairs, first pair in the most significant bits."""
    word = 0
    total = 0
    for value, width in fields:
        value = int(value)
        assert 0 <= value < (1 << width), (value, width)
        word = (word << width) | value
        total += width
    return word, total


def hex_line(word, width):
    return format(word, "0{}x".format((width + 3) // 4))


# Reliability vectors

def app_vector(rng, gf, nm, kind):
    """A stored APP vector in the variable domain."""
    q, p = gf.q, gf.p
    if kind == "channel":
        llr = [rng.choice([0, rng.randint(-32, 31)]) if rng.random() < 0.2 else rng.randint(-32, 31)
               for _ in range(p)]
        return fixed.channel_vector(llr, p, 0, nm)
    if kind == "punctured":
        return fixed.channel_vector([0] * p, p, 1, nm)
    if kind == "shortened":
        return fixed.channel_vector([0] * p, p, 2, nm)
    values = np.zeros(q, np.int64)
    if kind == "saturated":
        values[:] = SAT
        for x in rng.sample(range(q), rng.randint(0, 4)):
            values[x] = rng.randint(55, SAT)
    elif kind == "ties":
        level = rng.randint(1, SAT)
        values[:] = [rng.choice([level, level, rng.randint(0, SAT)]) for _ in range(q)]
    elif kind == "small":
        values[:] = [rng.randint(0, 3) for _ in range(q)]
    elif kind == "high":
        values[:] = [rng.randint(40, SAT) for _ in range(q)]
    else:
        values[:] = [rng.randint(0, SAT) for _ in range(q)]
    values[rng.randrange(q)] = 0
    values -= values.min()
    return fixed.select(values, 0, nm)


APP_KINDS = ["channel", "channel", "random", "saturated", "ties", "small", "high", "punctured",
             "shortened"]


def check_vectors(rng, gf, nm, dc):
    """Truncated check-domain vectors for a check node."""
    vectors = []
    for _ in range(dc):
        app = app_vector(rng, gf, nm, rng.choice(APP_KINDS))
        vectors.append(app.multiply(rng.randrange(gf.order)))
    return vectors


def check_state(rng, gf, nm, kind="cnu"):
    """A check state as the check node builds it, optionally pushed towards SAT."""
    dc = rng.randint(2, 10)
    state = fixed.check_node(check_vectors(rng, gf, nm, dc), gf.p)
    if kind == "saturated":
        for k in range(state.rank):
            low = rng.randint(55, SAT)
            state.min1[k] = low
            state.min2[k] = rng.randint(low, SAT)
    return state, dc


def garbage_state(rng, gf):
    """Random bits in every field, for inputs that must be ignored."""
    p = gf.p
    return fixed.State(p, rng.randrange(gf.q), rng.randint(0, p), [rng.randrange(gf.q) for _ in range(p)],
                       [rng.randint(0, SAT) for _ in range(p)], [rng.randint(0, SAT) for _ in range(p)],
                       [rng.randrange(DC_MAX) for _ in range(p)])


# Records

class Writer:
    def __init__(self, layout):
        self.layout = layout
        self.corners = {name: 0 for name in CORNERS}
        self.p1_in = []
        self.p1_out = []
        self.p2_in = []
        self.p2_out = []
        self.sel_in = []
        self.sel_out = []
        self.init_in = []
        self.init_out = []

    def add_p1(self, p, e, n, y_old, first, state, app_check, u, y, app_dec):
        lay = self.layout
        word, width = pack_fields([(p, lay.field_w), (e, lay.sym_w), (n, EDGE_W), (y_old, lay.sym_w),
                                   (first, 1), (state.pack(lay.pmax), lay.state_w),
                                   (app_check.pack(lay.q_build), lay.vec_w)])
        self.p1_in.append(hex_line(word, width))
        word, width = pack_fields([(u.pack(lay.q_build), lay.vec_w), (y, lay.sym_w),
                                   (app_dec, lay.sym_w)])
        self.p1_out.append(hex_line(word, width))

    def add_p2(self, p, e, n, y_old, first, state_old, state_new, app_check, app_new, y_new, flip):
        lay = self.layout
        word, width = pack_fields([(p, lay.field_w), (e, lay.sym_w), (n, EDGE_W), (y_old, lay.sym_w),
                                   (first, 1), (state_old.pack(lay.pmax), lay.state_w),
                                   (state_new.pack(lay.pmax), lay.state_w),
                                   (app_check.pack(lay.q_build), lay.vec_w)])
        self.p2_in.append(hex_line(word, width))
        word, width = pack_fields([(app_new.pack(lay.q_build), lay.vec_w), (y_new, lay.sym_w), (flip, 1)])
        self.p2_out.append(hex_line(word, width))

    def add_select(self, p, e, values, truncated):
        lay = self.layout
        full = list(values) + [0] * (lay.q_build - len(values))
        word, width = pack_fields([(p, lay.field_w), (e, lay.sym_w), (fixed.pack_full(full), lay.full_w)])
        self.sel_in.append(hex_line(word, width))
        word, width = pack_fields([(truncated.mask, lay.q_build), (truncated.decision(), lay.sym_w),
                                   (truncated.pack(lay.q_build), lay.vec_w)])
        self.sel_out.append(hex_line(word, width))

    def add_init(self, p, values, truncated, junk):
        lay = self.layout
        full = list(values) + list(junk)
        word, width = pack_fields([(p, lay.field_w), (fixed.pack_full(full), lay.full_w)])
        self.init_in.append(hex_line(word, width))
        word, width = pack_fields([(truncated.pack(lay.q_build), lay.vec_w), (truncated.decision(), lay.sym_w)])
        self.init_out.append(hex_line(word, width))

    def write(self, out_dir):
        for name in ["p1_in", "p1_out", "p2_in", "p2_out", "sel_in", "sel_out", "init_in", "init_out"]:
            lines = getattr(self, name)
            with open(os.path.join(out_dir, name + ".hex"), "w") as f:
                f.write("\n".join(lines) + ("\n" if lines else ""))
        with open(os.path.join(out_dir, "counts.hex"), "w") as f:
            for count in [len(self.p1_in), len(self.p2_in), len(self.sel_in), len(self.init_in)]:
                f.write(format(count, "08x") + "\n")


CORNERS = ["first iteration", "saturated APP entry with old message", "unstored symbol selected",
           "tie cut at the truncation boundary", "all symbols tied at zero",
           "own edge holds a basis element", "decision flipped", "untruncated field"]


def count_corners(writer, gf, nm, app_check, e, n, first, old_state, y_old, u_full, u, flip):
    """Tally the corner cases that one edge exercises."""
    corners = writer.corners
    full, unstored = app_check.read()
    if first:
        corners["first iteration"] += 1
    else:
        old = fixed.recover(old_state, y_old, n)
        if any(full[x] == SAT and not unstored[x] and old[x] > 0 for x in range(gf.q)):
            corners["saturated APP entry with old message"] += 1
        if any(old_state.edge[k] == n for k in range(old_state.rank)):
            corners["own edge holds a basis element"] += 1
    stored = [x for x in range(gf.q) if (u.mask >> x) & 1]
    if any(unstored[x] for x in stored):
        corners["unstored symbol selected"] += 1
    if gf.q > nm:
        threshold = max(u_full[x] for x in stored)
        tied = sum(1 for x in range(gf.q) if u_full[x] == threshold)
        taken = sum(1 for x in stored if u_full[x] == threshold)
        if tied > taken:
            corners["tie cut at the truncation boundary"] += 1
    else:
        corners["untruncated field"] += 1
    if all(v == 0 for v in u_full):
        corners["all symbols tied at zero"] += 1
    if flip:
        corners["decision flipped"] += 1


def add_edge(writer, rng, gf, nm, app, e, n, first, old_state, y_old, new_state=None):
    """Phase 1 and phase 2 of one edge. Without new_state only phase 1 is recorded
    and the truncated u is returned for a check node."""
    p = gf.p
    u_full, u, y = fixed.vnu_phase1(app, e, None if first else old_state, y_old, n)
    app_check = app.multiply(e)
    flip = False
    drive_state = garbage_state(rng, gf) if first else old_state
    writer.add_p1(p, e, n, y_old, int(first), drive_state, app_check, u, y, app_check.decision())
    if new_state is not None:
        new_app, _, flip = fixed.vnu_phase2(app, e, None if first else old_state, y_old, n, new_state, y)
        writer.add_p2(p, e, n, y_old, int(first), drive_state, new_state, app_check,
                      new_app.multiply(e), y, int(flip))
    count_corners(writer, gf, nm, app_check, e, n, first, old_state, y_old, u_full, u, flip)
    return u, y


def add_row(writer, rng, gf, nm, dc, first, app_kinds=None, state_kind="cnu", exponents=None):
    """One check row: phase 1 on every edge, the check node, phase 2 on every edge."""
    old_state, _ = check_state(rng, gf, nm, state_kind)
    apps = [app_vector(rng, gf, nm, rng.choice(app_kinds or APP_KINDS)) for _ in range(dc)]
    es = exponents or [rng.randrange(gf.order) for _ in range(dc)]
    y_olds = [rng.randrange(gf.q) for _ in range(dc)]
    us = []
    ys = []
    for n in range(dc):
        _, u, y = fixed.vnu_phase1(apps[n], es[n], None if first else old_state, y_olds[n], n)
        us.append(u)
        ys.append(y)
    new_state = fixed.check_node(us, gf.p)
    for n in range(dc):
        add_edge(writer, rng, gf, nm, apps[n], es[n], n, first, old_state, y_olds[n], new_state)


def generate(layout, seed, rows):
    rng = random.Random(seed)
    writer = Writer(layout)
    nm = layout.nm
    fields = [p for p in (4, 5, 6, 7, 8) if p <= layout.pmax]
    for p in fields:
        gf = field(p)
        q = gf.q
        print(f"vnu_vectors: GF({q}) NM={nm}", flush=True)

        # Every rotation with realistic rows
        exponents = list(range(gf.order))
        while exponents:
            chunk, exponents = exponents[:8], exponents[8:]
            add_row(writer, rng, gf, nm, len(chunk), rng.random() < 0.3, exponents=chunk)

        # First iteration, erased and known symbols
        add_row(writer, rng, gf, nm, 6, True, app_kinds=["punctured"])
        add_row(writer, rng, gf, nm, 6, True, app_kinds=["punctured", "shortened", "channel"])
        add_row(writer, rng, gf, nm, 5, False, app_kinds=["punctured"])

        # Saturated APP entries and old messages near SAT
        add_row(writer, rng, gf, nm, 6, False, app_kinds=["saturated"], state_kind="saturated")
        add_row(writer, rng, gf, nm, 6, False, app_kinds=["saturated", "high"], state_kind="saturated")
        add_row(writer, rng, gf, nm, 6, False, app_kinds=["high"], state_kind="saturated")

        # Ties at the truncation boundary and fill values
        add_row(writer, rng, gf, nm, 8, False, app_kinds=["ties", "small"])
        add_row(writer, rng, gf, nm, 8, rng.random() < 0.5, app_kinds=["ties", "small", "high"])

        # Rows of the largest degree, so edge positions reach DC_MAX - 1
        add_row(writer, rng, gf, nm, DC_MAX, False)
        add_row(writer, rng, gf, nm, DC_MAX, True)

        # Random rows
        for _ in range(rows):
            add_row(writer, rng, gf, nm, rng.randint(2, 12), rng.random() < 0.2)

        # Own edge equal to a basis element edge, so min2 is substituted
        for _ in range(rows):
            state, _ = check_state(rng, gf, nm, rng.choice(["cnu", "saturated"]))
            if state.rank == 0:
                continue
            n = state.edge[rng.randrange(state.rank)]
            app = app_vector(rng, gf, nm, rng.choice(APP_KINDS))
            e = rng.randrange(gf.order)
            new_state, _ = check_state(rng, gf, nm)
            add_edge(writer, rng, gf, nm, app, e, n, False, state, rng.randrange(q), new_state)

        # Channel vectors of the APP init, the expected vectors from the stand-alone converter
        for index in range(8 * rows):
            kind = 0 if index % 8 < 6 else index % 8 - 5
            if kind == 0:
                llr = [rng.choice([0, rng.randint(-32, 31)]) if rng.random() < 0.3
                       else rng.randint(-32, 31) for _ in range(p)]
                if index % 8 == 5:
                    llr = [rng.choice([-1, 0, 1]) for _ in range(p)]
                values = fixed.channel_full(llr, p)
            elif kind == 1:
                llr = [rng.randint(-32, 31) for _ in range(p)]
                values = np.zeros(q, np.int64)
            else:
                llr = [rng.randint(-32, 31) for _ in range(p)]
                values = np.full(q, SAT, np.int64)
                values[0] = 0
            truncated = fixed.channel_vector(llr, p, kind, nm)
            junk = [rng.randint(0, SAT) for _ in range(layout.q_build - q)]
            writer.add_init(p, values, truncated, junk)

        # Select alone, one vector per cycle
        for e in range(gf.order):
            for kind in ["random", "ties", "zeros", "one", "small"]:
                if kind == "zeros":
                    values = np.zeros(q, np.int64)
                elif kind == "one":
                    values = np.full(q, SAT, np.int64)
                    values[rng.randrange(q)] = 0
                elif kind == "small":
                    values = np.array([rng.randint(0, 2) for _ in range(q)], np.int64)
                    values[rng.randrange(q)] = 0
                elif kind == "ties":
                    level = rng.randint(0, SAT)
                    values = np.array([rng.choice([level, rng.randint(0, SAT)]) for _ in range(q)],
                                      np.int64)
                    values[rng.randrange(q)] = 0
                else:
                    values = np.array([rng.randint(0, SAT) for _ in range(q)], np.int64)
                    values[rng.randrange(q)] = 0
                truncated = fixed.select(values, e, nm)
                junk = [rng.randint(0, SAT) for _ in range(layout.q_build - q)]
                writer.add_select(p, e, list(values) + junk, truncated)
    return writer


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--nm", type=int, default=16)
    parser.add_argument("--pmax", type=int, default=6)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rows", type=int, default=12)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    layout = Layout(args.nm, args.pmax)
    writer = generate(layout, args.seed, args.rows)
    for name, count in writer.corners.items():
        print(f"vnu_vectors: {count:5d} edges with {name}", flush=True)
        if count == 0 and not (name == "untruncated field" and args.nm < 16):
            raise SystemExit(f"vnu_vectors: no edge exercises '{name}'")
    writer.write(args.out)
    print(f"vnu_vectors: {len(writer.p1_in)} phase-1, {len(writer.p2_in)} phase-2, "
          f"{len(writer.init_in)} channel-vector and {len(writer.sel_in)} select records in {args.out}",
          flush=True)


if __name__ == "__main__":
    main()
