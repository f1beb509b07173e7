from dataclasses import dataclass, field

import numpy as np

START_DROP = 0
START_DISABLE = 1
SWAP_KEEP = 0
SWAP_DROP = 1
SWAP_DISABLE = 2


@dataclass
class Term:
    offset: int
    check: int
    start_rule: int = START_DISABLE
    swap_rule: int = SWAP_DISABLE


@dataclass
class Schedule:
    name: str
    period: int
    qubits: int
    # per phase, one row per check: x bits then z bits
    checks: list
    # per phase, one list of terms per detector
    detectors: list
    # symplectic rows of two logical operators, used for the observables
    logicals: np.ndarray = field(default=None)

    def check_count(self, phase):
        return self.checks[phase].shape[0]

    def detector_count(self, phase):
        return len(self.detectors[phase])


def pauli_row(qubits, support):
    row = np.zeros(2 * qubits, np.uint8)
    for qubit, pauli in support:
        if pauli in "XY":
            row[qubit] = 1
        if pauli in "ZY":
            row[qubits + qubit] = 1
    return row


def anticommutes(rows_a, rows_b):
    """Commutation matrix of two sets of symplectic rows, 1 where they anticommute."""
    n = rows_a.shape[-1] // 2
    a = rows_a.astype(np.int64)
    b = rows_b.astype(np.int64)
    return (a[..., :n] @ b[..., n:].T + a[..., n:] @ b[..., :n].T) % 2


def _triangular_torus(rows, cols):
    if rows % 3 or cols % 3:
        raise ValueError("torus sides must be multiples of 3")

    def plaquette(i, j):
        return (i % rows) * cols + (j % cols)

    def color(i, j):
        return (i % rows + 2 * (j % cols)) % 3

    # honeycomb vertices are the up and down triangles of the triangular lattice
    corners = []
    for i in range(rows):
        for j in range(cols):
            corners.append((plaquette(i, j), plaquette(i + 1, j), plaquette(i, j + 1)))
            corners.append((plaquette(i + 1, j), plaquette(i, j + 1), plaquette(i + 1, j + 1)))
    by_pair = {}
    for vertex, ps in enumerate(corners):
        for a in range(3):
            for b in range(a + 1, 3):
                by_pair.setdefault(frozenset((ps[a], ps[b])), []).append(vertex)

    # one edge per neighbouring plaquette pair, its pauli set by the direction
    edges = []
    for i in range(rows):
        for j in range(cols):
            for direction, (di, dj) in enumerate(((1, 0), (0, 1), (-1, 1))):
                p, q = plaquette(i, j), plaquette(i + di, j + dj)
                u, v = by_pair[frozenset((p, q))]
                edge_color = 3 - color(i, j) - color(i + di, j + dj)
                edges.append(dict(vertices=(u, v), direction=direction, color=edge_color, borders=(p, q)))
    colors = [color(i, j) for i in range(rows) for j in range(cols)]
    return corners, edges, colors


def honeycomb(rows=6, cols=6):
    """Honeycomb code on a torus of rows x cols plaquettes, checks of color r mod 3 in round r."""
    corners, edges, colors = _triangular_torus(rows, cols)
    qubits = len(corners)
    plaquettes = rows * cols
    paulis = "XYZ"

    checks_by_color = [[e for e in edges if e["color"] == c] for c in range(3)]
    checks = []
    for c in range(3):
        rows_c = [pauli_row(qubits, [(v, paulis[e["direction"]]) for v in e["vertices"]]) for e in checks_by_color[c]]
        checks.append(np.array(rows_c, np.uint8))

    # plaquette of color r + 1 is inferred from rounds r - 1 and r and compared with rounds r - 4 and r - 3
    detectors = []
    for phase in range(3):
        inferred = (phase + 1) % 3
        phase_detectors = []
        for p in range(plaquettes):
            if colors[p] != inferred:
                continue
            terms = []
            for offset in (0, 1, 3, 4):
                c = (phase - offset) % 3
                for index, e in enumerate(checks_by_color[c]):
                    if p in e["borders"]:
                        terms.append(Term(offset, index))
            phase_detectors.append(terms)
        detectors.append(phase_detectors)

    return Schedule(f"honeycomb_{rows}x{cols}", 3, qubits, checks, detectors)
