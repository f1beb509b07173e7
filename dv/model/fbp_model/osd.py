from dataclasses import dataclass

import numpy as np

from . import gf2
from .compiler import SLOT_STRIDE

MECHS_PER_ROUND = 288
OSD_CANDIDATES = 128
OSD_ROWS = 384

OSD_FOUND = 0
OSD_UNREACHED = 1
OSD_ROWS_OVER = 2
OSD_UNSPANNED = 3
OUTCOME_NAMES = ("OSD_FOUND", "OSD_UNREACHED", "OSD_ROWS_OVER", "OSD_UNSPANNED")


@dataclass
class System:
    """One window as the pass sees it, every array indexed by window index 288 t + m."""
    posterior: np.ndarray
    candidate: np.ndarray
    # active edges of each check as window indices, a split check listed once
    checks: list
    syndrome: np.ndarray
    enable: np.ndarray


@dataclass
class Pass:
    outcome: int
    # window index of the candidate of rank k, for every kept candidate
    order: np.ndarray
    # rank of every window index, -1 where not kept
    rank: np.ndarray
    # gathered rows in check order: check number, bits by rank and syndrome bit
    row_checks: list
    row_bits: list
    row_syndromes: list
    # pivot row of each eliminated column, -1 for a column without one
    pivots: list
    columns: int
    decision_rank: np.ndarray
    decision: np.ndarray
    # columns after which every row not yet pivoted has syndrome 0, for a pass that found a solution
    span: int = None

    @property
    def found(self):
        return self.outcome == OSD_FOUND

    @property
    def kept(self):
        return len(self.order)

    @property
    def rows(self):
        return len(self.row_bits)

    @property
    def last_pivot(self):
        """Rank of the last pivot that the syndrome needed, -1 for an all-zero syndrome."""
        return self.span - 1 if self.found else None


def ranking(posterior, candidate, limit):
    """Window indices of the kept candidates, lowest posterior first and then lowest index."""
    index = np.flatnonzero(candidate)
    order = index[np.lexsort((index, np.asarray(posterior)[index]))]
    return order if limit is None else order[:limit]


def solve(system, candidates=OSD_CANDIDATES, rows=OSD_ROWS, pick=None, early=True):
    """The fixed-point pass on one system.

    candidates and rows are M and R, None for no limit. pick, when given, chooses the pivot of a
    column from the list of row numbers eligible for it, where the pass takes the first. With early
    clear the elimination runs through every kept column instead of stopping once the rows not yet
    pivoted have syndrome 0.
    """
    size = len(system.candidate)
    order = ranking(system.posterior, system.candidate, candidates)
    kept = len(order)
    rank = np.full(size, -1, np.int64)
    rank[order] = np.arange(kept)

    # rows of the enabled checks that reach a kept candidate
    row_checks, row_bits, row_syndromes = [], [], []
    unreached = False
    for number, edges in enumerate(system.checks):
        if not system.enable[number]:
            continue
        bits = 0
        reached = False
        for index in edges:
            k = int(rank[index])
            if k >= 0:
                bits ^= 1 << k
                reached = True
        syndrome = int(system.syndrome[number]) & 1
        if not reached:
            unreached |= syndrome == 1
            continue
        row_checks.append(number)
        row_bits.append(bits)
        row_syndromes.append(syndrome)

    decision_rank = np.zeros(kept, np.uint8)
    decision = np.zeros(size, np.uint8)
    result = Pass(OSD_FOUND, order, rank, row_checks, row_bits, row_syndromes, [], 0, decision_rank, decision)
    if unreached:
        result.outcome = OSD_UNREACHED
        return result
    if rows is not None and len(row_bits) > rows:
        result.outcome = OSD_ROWS_OVER
        return result

    # elimination in rank order, the syndrome carried above the candidate bits
    top = 1 << kept
    work = [bits | (top if s else 0) for bits, s in zip(row_bits, row_syndromes)]
    pivoted = [False] * len(work)
    open_ones = sum(row_syndromes)
    pivots = []
    stop = None
    for k in range(kept):
        if open_ones == 0 and stop is None:
            stop = k
            if early:
                break
        bit = 1 << k
        eligible = [r for r in range(len(work)) if not pivoted[r] and work[r] & bit]
        if not eligible:
            pivots.append(-1)
            continue
        chosen = eligible[0] if pick is None else pick(k, eligible)
        pivot = work[chosen]
        pivoted[chosen] = True
        pivots.append(chosen)
        if pivot & top:
            open_ones -= 1
        for r in range(len(work)):
            if r != chosen and work[r] & bit:
                work[r] ^= pivot
                if pivot & top and not pivoted[r]:
                    open_ones += 1 if work[r] & top else -1
    result.pivots = pivots
    result.columns = len(pivots)
    if open_ones:
        result.outcome = OSD_UNSPANNED
        return result
    result.span = len(pivots) if stop is None else stop
    for k, r in enumerate(pivots):
        if r >= 0 and work[r] & top:
            decision_rank[k] = 1
    decision[order] = decision_rank
    return result


@dataclass
class Reference:
    # decision by window index, None without a solution
    decision: np.ndarray
    # enabled checks that reach a candidate
    rows: int
    # candidates the syndrome needs, the highest rank used plus one
    needed: int

    @property
    def found(self):
        return self.decision is not None


def reference(system):
    """Unlimited OSD-0 on a floating-point system: every candidate and no row limit.

    The columns are ordered by posterior and the matrix is reduced densely with the syndrome
    appended, so this shares no code with solve.
    """
    index = np.flatnonzero(system.candidate)
    order = index[np.lexsort((index, np.asarray(system.posterior, np.float64)[index]))]
    column = np.full(len(system.candidate), -1, np.int64)
    column[order] = np.arange(len(order))
    enabled = [c for c in range(len(system.checks)) if system.enable[c]]
    matrix = np.zeros((len(enabled), len(order) + 1), np.uint8)
    for r, c in enumerate(enabled):
        for e in system.checks[c]:
            if column[e] >= 0:
                matrix[r, column[e]] ^= 1
        matrix[r, -1] = system.syndrome[c] & 1
    rows = int(np.count_nonzero(matrix[:, :-1].any(axis=1)))
    reduced, pivots = gf2.row_reduce(matrix)

    # a pivot in the syndrome column leaves it outside the span
    if pivots and pivots[-1] == len(order):
        return Reference(None, rows, None)
    x = np.zeros(len(order), np.uint8)
    for r, p in enumerate(pivots):
        x[p] = reduced[r, -1]
    used = np.flatnonzero(x)
    decision = np.zeros(len(system.candidate), np.uint8)
    decision[order] = x
    return Reference(decision, rows, int(used[-1]) + 1 if used.size else 0)


def window_checks(layout):
    """Active edges of every window check as window indices, in the layout's check order."""
    checks = [[] for _ in range(len(layout.check_slot))]
    for beat in layout.beats:
        for index, owner in zip(beat.index.tolist(), beat.owner.tolist()):
            slot, mech = divmod(index, SLOT_STRIDE)
            checks[owner].append(MECHS_PER_ROUND * slot + mech)
    return checks


def window_system(profiles, layout, posterior, folded, enabled, checks=None):
    """System of one job from its final posteriors (engine layout), folded syndrome and check enables."""
    window = len(layout.tags)
    shaped = np.asarray(posterior).reshape(window, SLOT_STRIDE)[:, :MECHS_PER_ROUND]
    candidate = np.zeros((window, MECHS_PER_ROUND), bool)
    for s, tag in enumerate(layout.tags):
        candidate[s, :profiles[tag.profile].phases[tag.phase].mechanisms] = True
    return System(shaped.reshape(-1).copy(), candidate.reshape(-1), window_checks(layout) if checks is None else checks,
                  np.asarray(folded), np.asarray(enabled))


def reproduces(system, decision):
    """Whether a decision satisfies the folded syndrome of every enabled check."""
    for number, edges in enumerate(system.checks):
        if system.enable[number] and (int(np.sum(decision[edges])) & 1) != (system.syndrome[number] & 1):
            return False
    return True
