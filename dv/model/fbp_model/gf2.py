import numpy as np


def row_reduce(matrix):
    """Reduced row echelon form over GF(2), returns (rows, pivot columns)."""
    m = (np.asarray(matrix, np.uint8) & 1).copy()
    pivots = []
    row = 0
    for col in range(m.shape[1]):
        if row == m.shape[0]:
            break
        hits = np.flatnonzero(m[row:, col]) + row
        if hits.size == 0:
            continue
        m[[row, hits[0]]] = m[[hits[0], row]]
        others = np.flatnonzero(m[:, col])
        others = others[others != row]
        m[others] ^= m[row]
        pivots.append(col)
        row += 1
    return m[:row], pivots


def rank(matrix):
    return len(row_reduce(matrix)[1])


def nullspace(matrix):
    """Basis of {x : matrix x = 0} as rows."""
    m = np.asarray(matrix, np.uint8)
    reduced, pivots = row_reduce(m)
    free = [c for c in range(m.shape[1]) if c not in set(pivots)]
    basis = np.zeros((len(free), m.shape[1]), np.uint8)
    for k, f in enumerate(free):
        basis[k, f] = 1
        for r, p in enumerate(pivots):
            basis[k, p] = reduced[r, f]
    return basis


def solve_many(matrix, targets):
    """Rows x with x matrix = target for each target row, None where there is no solution."""
    m = np.asarray(matrix, np.uint8)
    targets = np.atleast_2d(np.asarray(targets, np.uint8))
    k = m.shape[0]
    augmented = np.concatenate([m.T, targets.T], axis=1)
    reduced, pivots = row_reduce(augmented)
    solutions = np.zeros((targets.shape[0], k), np.uint8)
    for r, p in enumerate(pivots):
        if p < k:
            solutions[:, p] = reduced[r, k:]

    # an inconsistent target leaves a solution that does not reproduce it
    check = (solutions.astype(np.float32) @ m.astype(np.float32)) % 2
    solvable = np.all(check == targets, axis=1)
    return [s if ok else None for s, ok in zip(solutions, solvable)]


def solve(matrix, target):
    """One x with x matrix = target (row vector form), or None."""
    return solve_many(matrix, target)[0]


def _packed(rows):
    """Each row of a 0/1 matrix as one integer, column 0 in the lowest bit."""
    data = np.packbits(np.asarray(rows, np.uint8) & 1, axis=-1, bitorder="little")
    return [int.from_bytes(row.tobytes(), "little") for row in np.atleast_2d(data)]


def in_span(rows, vector):
    """Whether vector is a sum of rows, by elimination on rows packed into integers."""
    basis = {}
    for row in _packed(rows):
        while row:
            top = row.bit_length() - 1
            if top not in basis:
                basis[top] = row
                break
            row ^= basis[top]
    rest = _packed(vector)[0]
    while rest:
        top = rest.bit_length() - 1
        if top not in basis:
            return False
        rest ^= basis[top]
    return True
