from dataclasses import dataclass, field

import numpy as np

from . import gf2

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
    # per phase, the two observables' operators while the phase's checks are measured
    logicals: list = field(default=None)
    # per phase, the checks whose outcomes each observable takes in after the round
    record_masks: list = field(default=None)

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
    a = rows_a.astype(np.float32)
    b = rows_b.astype(np.float32)
    return ((a[..., :n] @ b[..., n:].T + a[..., n:] @ b[..., :n].T) % 2).astype(np.int64)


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


def honeycomb(rows=6, cols=6, phases=6):
    """Honeycomb code on a torus of rows x cols plaquettes, checks of color r mod 3 in round r.

    The outer logical operators return to themselves only after six rounds, so the profile has
    six phases by default. With three phases only the static logical operators repeat, and
    measurement flips never change them.
    """
    if phases not in (3, 6):
        raise ValueError("honeycomb profiles have 3 or 6 phases")
    corners, edges, colors = _triangular_torus(rows, cols)
    qubits = len(corners)
    plaquettes = rows * cols
    paulis = "XYZ"

    checks_by_color = [[e for e in edges if e["color"] == c] for c in range(3)]
    checks = []
    for c in range(phases):
        rows_c = [pauli_row(qubits, [(v, paulis[e["direction"]]) for v in e["vertices"]]) for e in checks_by_color[c % 3]]
        checks.append(np.array(rows_c, np.uint8))

    # plaquette of color r + 1 is inferred from rounds r - 1 and r and compared with rounds r - 4 and r - 3
    detectors = []
    for phase in range(phases):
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

    return attach_observables(Schedule(f"honeycomb_{rows}x{cols}", phases, qubits, checks, detectors))


def _swap_halves(rows):
    n = rows.shape[-1] // 2
    return np.concatenate([rows[..., n:], rows[..., :n]], axis=-1)


def stabilizer_group(schedule, rounds=12):
    """Instantaneous stabilizer group after the last round of the given periods, from a mixed state."""
    group = np.zeros((0, 2 * schedule.qubits), np.uint8)
    for t in range(-(-rounds // schedule.period) * schedule.period):
        for check in schedule.checks[t % schedule.period]:
            support = np.flatnonzero(_swap_halves(check))
            anti = np.flatnonzero(group[:, support].sum(axis=1) & 1)
            if len(anti):
                group[anti[1:]] ^= group[anti[0]]
                group[anti[0]] = check
            elif not gf2.in_span(group, check):
                group = np.vstack([group, check])
    return group


def _advance(schedule, operator, t):
    """Subset of round t - 1 checks that makes operator commute with round t checks."""
    previous = schedule.checks[(t - 1) % schedule.period]
    current = schedule.checks[t % schedule.period]
    taken = gf2.solve(anticommutes(previous, current).astype(np.uint8), anticommutes(operator[None, :], current)[0].astype(np.uint8))
    if taken is None:
        raise ValueError("operator cannot be carried into the next round")
    return taken


def attach_observables(schedule):
    """Two commuting logical operators that return to themselves after one period.

    An operator is carried from round t - 1 to round t by multiplying it with round t - 1 checks,
    whose outcomes then enter the observable. The operators kept are the logical ones fixed by
    one period of this map, so masks repeat with the period.
    """
    period = schedule.period
    group = stabilizer_group(schedule)
    centralizer = gf2.nullspace(_swap_halves(group))

    operators = centralizer.copy()
    for t in range(period):
        previous = schedule.checks[(t - 1) % period]
        current = schedule.checks[t % period]
        taken = gf2.solve_many(anticommutes(previous, current).astype(np.uint8), anticommutes(operators, current).astype(np.uint8))
        operators ^= (np.array(taken).astype(np.int64) @ previous % 2).astype(np.uint8)
    moved = operators ^ centralizer
    fixed = (gf2.nullspace(moved.T).astype(np.int64) @ centralizer % 2).astype(np.uint8)
    def dynamic(v):
        operator = v
        for t in range(period):
            taken = _advance(schedule, operator, t)
            if taken.any():
                return True
            operator = operator ^ (taken.astype(np.int64) @ schedule.checks[(t - 1) % period] % 2).astype(np.uint8)
        return False

    # operators that take in check outcomes first, so measurement flips reach the observables
    def candidates():
        for v in fixed:
            if dynamic(v):
                yield v
        for a in range(len(fixed)):
            for b in range(a + 1, len(fixed)):
                if dynamic(fixed[a] ^ fixed[b]):
                    yield fixed[a] ^ fixed[b]
        yield from fixed

    chosen = []
    span = group
    for v in candidates():
        if gf2.in_span(span, v):
            continue
        if chosen and anticommutes(np.array(chosen), v[None, :]).any():
            continue
        chosen.append(v)
        span = np.vstack([span, v])
        if len(chosen) == 2:
            break
    if len(chosen) < 2:
        raise ValueError(f"{schedule.name}: fewer than two periodic commuting logical operators")

    # the group above is the one after the period's last round, so phase 0 comes next
    logicals, record_masks = [], []
    operators = np.array(chosen)
    for t in range(period):
        taken = [_advance(schedule, op, t) for op in operators]
        operators = np.array([op ^ (x.astype(np.int64) @ schedule.checks[(t - 1) % period] % 2).astype(np.uint8)
                              for op, x in zip(operators, taken)])
        logicals.append(operators.copy())
        record_masks.append(np.array(taken))
    # checks taken in before round t are those of round t - 1
    schedule.logicals = logicals
    schedule.record_masks = [record_masks[(p + 1) % period] for p in range(period)]
    return schedule


def floquet_color(rows=6, cols=6):
    """Period-6 Floquet color code on the honeycomb torus: XX on red, ZZ on green, XX on blue,
    ZZ on red, XX on green, ZZ on blue.

    A plaquette operator of one type is inferred from the three border checks of one color in a
    round of that type. Its detector compares two inferences with no anticommuting round between.
    """
    corners, edges, colors = _triangular_torus(rows, cols)
    qubits = len(corners)
    period = 6
    color_of = [t % 3 for t in range(period)]
    pauli_of = ["X" if t % 2 == 0 else "Z" for t in range(period)]

    by_color = [[e for e in edges if e["color"] == c] for c in range(3)]
    checks = [np.array([pauli_row(qubits, [(v, pauli_of[t]) for v in e["vertices"]]) for e in by_color[color_of[t]]], np.uint8)
              for t in range(period)]
    members = [[] for _ in range(rows * cols)]
    for vertex, ps in enumerate(corners):
        for p in ps:
            members[p].append(vertex)

    def border(p, c):
        return [k for k, e in enumerate(by_color[c]) if p in e["borders"]]

    detectors = []
    for t in range(period):
        phase_detectors = []
        for p in range(rows * cols):
            if colors[p] == color_of[t]:
                continue
            plaquette = pauli_row(qubits, [(v, pauli_of[t]) for v in members[p]])
            for back in range(1, 7):
                earlier = (t - back) % period
                if anticommutes(checks[earlier], plaquette[None, :]).any():
                    break
                if pauli_of[earlier] == pauli_of[t] and color_of[earlier] != colors[p]:
                    terms = [Term(0, k) for k in border(p, color_of[t])]
                    terms += [Term(back, k) for k in border(p, color_of[earlier])]
                    phase_detectors.append(terms)
                    break
        detectors.append(phase_detectors)

    return attach_observables(Schedule(f"color_{rows}x{cols}", period, qubits, checks, detectors))
