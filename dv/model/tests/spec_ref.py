# Plain-Python decoder written again from the algorithm chapter

import galois

SAT = 63
POLYS = {3: 0b1011, 4: 0b10011, 5: 0b100101, 6: 0b1000011, 7: 0b10000011, 8: 0b100011101}


class Gf:
    def __init__(self, p):
        self.p = p
        self.q = 1 << p
        field = galois.GF(self.q, irreducible_poly=galois.Poly.Int(POLYS[p]))
        alpha = field(2)
        self.poly = [0] + [int(alpha**i) for i in range(self.q - 1)]

    def times(self, index, e):
        if index == 0:
            return 0
        return (index - 1 + e) % (self.q - 1) + 1


def select(values, priority, nm):
    q = len(values)
    kept = sorted(range(q), key=lambda x: (values[x], priority[x]))[: min(nm, q)]
    decision = min((x for x in range(q) if values[x] == 0), key=lambda x: priority[x])
    return {x: values[x] for x in kept}, decision


def read(vector, q):
    stored, decision = vector
    fill = max(stored.values())
    return [stored.get(x, fill) for x in range(q)], [x not in stored for x in range(q)]


def rotate(vector, gf, e):
    stored, decision = vector
    return {gf.times(x, e): v for x, v in stored.items()}, gf.times(decision, e)


def span(vectors):
    result = {0}
    for v in vectors:
        result |= {s ^ v for s in result}
    return result


def check_node(gf, us):
    table = {}
    for n, (stored, y) in enumerate(us):
        for x, llr in stored.items():
            if x == y:
                continue
            delta = gf.poly[x] ^ gf.poly[y]
            min1, edge, min2 = table.get(delta, (SAT, None, SAT))
            if llr < min1:
                min1, edge, min2 = llr, n, min1
            elif llr < min2:
                min2 = llr
            table[delta] = (min1, edge, min2)
    syndrome = 0
    for _, y in us:
        syndrome ^= gf.poly[y]
    basis = []
    for delta in sorted((d for d in table if table[d][0] < SAT), key=lambda d: (table[d][0], d)):
        if len(basis) == gf.p:
            break
        if delta not in span(basis):
            basis.append(delta)
    completed = list(basis)
    for i in range(gf.p):
        if len(completed) < gf.p and (1 << i) not in span(completed):
            completed.append(1 << i)
    coord = []
    for i in range(gf.p):
        for c in range(gf.q):
            value = 0
            for k in range(gf.p):
                if (c >> k) & 1:
                    value ^= completed[k]
            if value == 1 << i:
                coord.append(c)
                break
    elements = []
    for k, b in enumerate(basis):
        min1, edge, _ = table[b]
        second = SAT
        for delta in range(1, gf.q):
            c = 0
            for i in range(gf.p):
                if (delta >> i) & 1:
                    c ^= coord[i]
            if (c >> k) & 1:
                d_min1, d_edge, d_min2 = table.get(delta, (SAT, None, SAT))
                second = min(second, d_min2 if d_edge == edge else d_min1)
        elements.append((min1, edge, second))
    return {"syndrome": syndrome, "rank": len(basis), "coord": coord, "elements": elements}


def recover(gf, state, y_n, n):
    out = []
    for x in range(gf.q):
        delta = gf.poly[x] ^ state["syndrome"] ^ gf.poly[y_n]
        if delta == 0:
            out.append(0)
            continue
        c = 0
        for i in range(gf.p):
            if (delta >> i) & 1:
                c ^= state["coord"][i]
        if c >> state["rank"]:
            out.append(SAT)
            continue
        value = 0
        for k in range(state["rank"]):
            if (c >> k) & 1:
                min1, edge, second = state["elements"][k]
                value = max(value, second if edge == n else min1)
        out.append(value)
    return out


def channel(gf, bits, kind, nm):
    if kind == 2:
        return {x: (0 if x == 0 else SAT) for x in range(min(nm, gf.q))}, 0
    if kind == 1:
        bits = [0] * gf.p
    hard = sum(1 << b for b in range(gf.p) if bits[b] < 0)
    values = []
    for x in range(gf.q):
        diff = gf.poly[x] ^ hard
        values.append(min(SAT, sum(abs(bits[b]) for b in range(gf.p) if (diff >> b) & 1)))
    return select(values, list(range(gf.q)), nm)


def decode(code, staged, max_iter, et, punct_cols=0, short_syms=0, nm=16):
    """code: object with p, z, rows, cols, k, n and layer(row) entries."""
    gf = Gf(code.p)
    q = gf.q
    kinds = [0] * code.n
    for s in range(punct_cols * code.z):
        kinds[s] = 1
    for s in range(code.k - short_syms, code.k):
        kinds[s] = 2
    app = [channel(gf, list(staged[s]), kinds[s], nm) for s in range(code.n)]
    channel_dec = [a[1] for a in app]
    states = {}
    edge_y = {}
    clean = False
    iterations = 0
    history = []
    for it in range(max_iter):
        clean = True
        for layer in range(code.rows):
            entries = code.layer(layer)
            for k in range(code.z):
                symbols = [e.col * code.z + (k + e.shift) % code.z for e in entries]
                old = states.get((layer, k))
                us, full_us = [], []
                syndrome = 0
                for n, (entry, s) in enumerate(zip(entries, symbols)):
                    rotated = rotate(app[s], gf, entry.exp)
                    syndrome ^= gf.poly[rotated[1]]
                    a, unstored = read(rotated, q)
                    c2v_old = recover(gf, old, edge_y[(layer, k, n)], n) if old else [0] * q
                    raw = [a[x] if (unstored[x] or a[x] == SAT) else a[x] - c2v_old[x] for x in range(q)]
                    m = min(raw)
                    u = [min(SAT, r - m) for r in raw]
                    priority = [gf.times(x, -entry.exp) for x in range(q)]
                    us.append(select(u, priority, nm))
                    full_us.append((u, priority))
                if syndrome:
                    clean = False
                state = check_node(gf, us)
                for n, (entry, s) in enumerate(zip(entries, symbols)):
                    u, priority = full_us[n]
                    y_new = us[n][1]
                    c2v_new = recover(gf, state, y_new, n)
                    w = [u[x] + c2v_new[x] for x in range(q)]
                    m2 = min(w)
                    vector = select([SAT if (v >= SAT and v > m2) else min(SAT, v - m2) for v in w], priority, nm)
                    vector = rotate(vector, gf, -entry.exp)
                    if vector[1] != app[s][1]:
                        clean = False
                    app[s] = vector
                    edge_y[(layer, k, n)] = y_new
                states[(layer, k)] = state
        iterations = it + 1
        history.append([a[1] for a in app])
        if et and clean:
            break
    status = 0 if clean else 1
    output = [gf.poly[app[s][1]] for s in range(code.k - short_syms)]
    changed = sum(1 for s in range(code.k - short_syms) if app[s][1] != channel_dec[s])
    return status, iterations, changed, output, history
