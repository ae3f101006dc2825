# Galois fields in power order

import numpy as np

PRIMITIVE = {
    3: 0b1011,
    4: 0b10011,
    5: 0b100101,
    6: 0b1000011,
    7: 0b10000011,
    8: 0b100011101,
}


class Field:
    """GF(2^p) with symbols as power-order indices (0 is zero, i is alpha^(i-1))."""

    def __init__(self, p):
        if p not in PRIMITIVE:
            raise ValueError(f"unsupported field size p={p}")
        self.p = p
        self.q = 1 << p
        self.order = self.q - 1
        self.poly_of = np.zeros(self.q, dtype=np.int64)
        self.index_of = np.zeros(self.q, dtype=np.int64)

        # Build the antilog and log tables
        element = 1
        for i in range(1, self.q):
            self.poly_of[i] = element
            self.index_of[element] = i
            element <<= 1
            if element & self.q:
                element ^= PRIMITIVE[p]

        # Precompute the rotation table rot[e][i] = index of alpha^e * symbol i
        self.rot = np.zeros((self.order, self.q), dtype=np.int64)
        for e in range(self.order):
            self.rot[e, 1:] = (np.arange(self.order) + e) % self.order + 1

    def poly(self, index):
        return self.poly_of[index]

    def index(self, poly):
        return self.index_of[poly]

    def mul_exp(self, index, e):
        """Multiply power-order symbol(s) by alpha^e."""
        return self.rot[e % self.order][index]

    def div_exp(self, index, e):
        return self.rot[(-e) % self.order][index]

    def mul(self, a, b):
        """Product of two power-order symbols."""
        a = np.asarray(a)
        b = np.asarray(b)
        result = (a - 1 + b - 1) % self.order + 1
        return np.where((a == 0) | (b == 0), 0, result)

    def add(self, a, b):
        return self.index_of[self.poly_of[a] ^ self.poly_of[b]]

    def galois(self):
        """The galois.GF class of the same field, for independent checks."""
        import galois

        return galois.GF(2**self.p, irreducible_poly=galois.Poly.Int(PRIMITIVE[self.p]))


_FIELDS = {}


def field(p):
    if p not in _FIELDS:
        _FIELDS[p] = Field(p)
    return _FIELDS[p]
