import numpy as np
import galois

GF2 = galois.GF(2)


# CLASSICAL CODES

def repetition(length, cyclic=False):
    rows = length if cyclic else length - 1
    h = np.zeros((rows, length), dtype=np.uint8)
    for i in range(rows):
        h[i, i] = 1
        h[i, (i + 1) % length] = 1
    return h


def hamming(order=3):
    length = 2 ** order - 1
    h = np.zeros((order, length), dtype=np.uint8)
    for j in range(length):
        for i in range(order):
            h[i, j] = ((j + 1) >> i) & 1
    return h


# QUANTUM CODES

def hypergraph_product(h1, h2):
    m1, n1 = h1.shape
    m2, n2 = h2.shape
    hx = np.hstack([np.kron(h1, np.eye(n2, dtype=np.uint8)),
                    np.kron(np.eye(m1, dtype=np.uint8), h2.T)])
    hz = np.hstack([np.kron(np.eye(n1, dtype=np.uint8), h2),
                    np.kron(h1.T, np.eye(m2, dtype=np.uint8))])
    return hx % 2, hz % 2


def shift(size):
    return np.roll(np.eye(size, dtype=np.uint8), 1, axis=1)


def bivariate_bicycle(l, m, a_terms, b_terms):
    x = np.kron(shift(l), np.eye(m, dtype=np.uint8))
    y = np.kron(np.eye(l, dtype=np.uint8), shift(m))

    def poly(terms):
        total = np.zeros((l * m, l * m), dtype=np.int64)
        for var, power in terms:
            base = x if var == "x" else y
            total += np.linalg.matrix_power(base.astype(np.int64), power)
        return (total % 2).astype(np.uint8)

    a = poly(a_terms)
    b = poly(b_terms)
    hx = np.hstack([a, b])
    hz = np.hstack([b.T, a.T])
    return hx, hz


# GF(2) HELPERS

def rank(matrix):
    if matrix.shape[0] == 0:
        return 0
    return int(np.linalg.matrix_rank(GF2(matrix.astype(np.uint8))))


def independent_rows(candidates, span):
    """Rows of candidates that extend the row space of span, greedily."""
    basis = {}

    def reduce(row):
        row = row.copy()
        for pivot, vector in basis.items():
            if row[pivot]:
                row ^= vector
        return row

    def insert(row):
        nonzero = np.flatnonzero(row)
        if len(nonzero) == 0:
            return False
        pivot = int(nonzero[0])
        for other in basis:
            if basis[other][pivot]:
                basis[other] ^= row
        basis[pivot] = row
        return True

    for row in span:
        insert(reduce(row.astype(np.uint8)))
    chosen = [row for row in candidates if insert(reduce(row.astype(np.uint8)))]
    return np.array(chosen, dtype=np.uint8).reshape(-1, span.shape[1])


def logicals(hx, hz):
    """X logicals (commute with Z checks, not X stabilizers) and paired Z logicals."""
    kernel_z = np.array(GF2(hz).null_space(), dtype=np.uint8)
    kernel_x = np.array(GF2(hx).null_space(), dtype=np.uint8)
    lx = independent_rows(kernel_z, hx)
    lz = independent_rows(kernel_x, hz)
    pairing = GF2(lx) @ GF2(lz).T
    lz = np.array(np.linalg.inv(pairing).T @ GF2(lz), dtype=np.uint8)
    return lx, lz


# NAMED CODES

class Code:
    def __init__(self, name, hx, hz, k_expected):
        self.name = name
        self.hx = hx.astype(np.uint8)
        self.hz = hz.astype(np.uint8)
        self.n = hx.shape[1]
        self.k_expected = k_expected
        self.lx, self.lz = logicals(self.hx, self.hz)
        self.k = self.n - rank(self.hx) - rank(self.hz)

    def check(self):
        """List of failed checks, empty when the code is sound."""
        failures = []
        if np.any((GF2(self.hx) @ GF2(self.hz).T) != 0):
            failures.append(f"{self.name}: Hx Hz^T is not zero")
        if self.k != self.k_expected:
            failures.append(f"{self.name}: k = {self.k}, expected {self.k_expected}")
        if self.lx.shape[0] != self.k or self.lz.shape[0] != self.k:
            failures.append(f"{self.name}: {self.lx.shape[0]} X and {self.lz.shape[0]} Z logicals for k = {self.k}")
            return failures
        if np.any((GF2(self.lx) @ GF2(self.hz).T) != 0):
            failures.append(f"{self.name}: X logicals fail a Z check")
        if np.any((GF2(self.lz) @ GF2(self.hx).T) != 0):
            failures.append(f"{self.name}: Z logicals fail an X check")
        if rank(np.vstack([self.hx, self.lx])) != rank(self.hx) + self.k:
            failures.append(f"{self.name}: X logicals lie in the stabilizer space")
        if np.any((GF2(self.lx) @ GF2(self.lz).T) != GF2(np.eye(self.k, dtype=np.uint8))):
            failures.append(f"{self.name}: logical pairing is not the identity")
        return failures


def build(name):
    if name == "hp_hamming7":
        hx, hz = hypergraph_product(hamming(3), hamming(3))
        return Code(name, hx, hz, 16)
    if name == "surface5":
        hx, hz = hypergraph_product(repetition(5), repetition(5))
        return Code(name, hx, hz, 1)
    if name == "toric4":
        hx, hz = hypergraph_product(repetition(4, cyclic=True), repetition(4, cyclic=True))
        return Code(name, hx, hz, 2)
    if name == "bb72":
        hx, hz = bivariate_bicycle(6, 6, [("x", 3), ("y", 1), ("y", 2)], [("y", 3), ("x", 1), ("x", 2)])
        return Code(name, hx, hz, 12)
    if name == "bb144":
        hx, hz = bivariate_bicycle(12, 6, [("x", 3), ("y", 1), ("y", 2)], [("y", 3), ("x", 1), ("x", 2)])
        return Code(name, hx, hz, 12)
    raise ValueError(f"unknown code {name}")


NAMES = ["hp_hamming7", "surface5", "toric4", "bb72", "bb144"]

if __name__ == "__main__":
    for code_name in NAMES:
        code = build(code_name)
        failures = code.check()
        row_weights = sorted(set(code.hx.sum(axis=1).tolist()))
        print(f"{code_name}: n={code.n} k={code.k} X checks={code.hx.shape[0]} "
              f"row weights={row_weights} {'ok' if not failures else failures}")
