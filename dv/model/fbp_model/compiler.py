from dataclasses import dataclass, field

import numpy as np

from .codes import Term
from .noise import Mechanism

LANES = 128
BANKS = 160
MAX_BEATS = 7
TARGET_BEATS = 7
MECHS_PER_ROUND = 288
SLOT_STRIDE = 289

TABLE_SLOT_HEADER = 0
TABLE_PHASE_HEADER = 1
TABLE_DETECTORS = 2
TABLE_BEATS = 3
TABLE_PRIORS = 4
TABLE_OBSERVABLES = 5
TABLE_ACTIVATE = 7
SLOT_PHASE = 7

TABLE_WORDS = {
    TABLE_SLOT_HEADER: 1,
    TABLE_PHASE_HEADER: 1,
    TABLE_DETECTORS: 288,
    TABLE_BEATS: 512,
    TABLE_PRIORS: 24,
    TABLE_OBSERVABLES: 9,
    TABLE_ACTIVATE: 1,
}


@dataclass
class Lane:
    mech: int
    back: int
    first: int
    keep: int
    det: int


@dataclass
class Phase:
    checks: int
    detectors: list
    mechanisms: int
    beats: list
    priors: np.ndarray
    masks: np.ndarray
    # per beat, 1 where the beat's last check goes on in lane 0 of the next beat
    continued: list = field(default_factory=list)


@dataclass
class Profile:
    phases: list
    alpha: int = 12
    # restart legs 1 to 3 as (iterations, gamma)
    legs: list = field(default_factory=lambda: [(0, 0), (0, 0), (0, 0)])


def bank(mech, back, banks=BANKS):
    return (mech - SLOT_STRIDE * back) % banks


def continued_flags(phase):
    return list(phase.continued) if phase.continued else [0] * len(phase.beats)


def beat_sizes(lengths, beats):
    """Lanes of each beat for checks of the given lengths in order, or None when they do not fit.

    Whole checks are spread evenly when they fit. Otherwise beats are filled, and a check is split
    over a beat boundary only where closing the beat short would use more than the slack.
    """
    total = sum(lengths)
    if total > beats * LANES:
        return None

    sizes, fill, left = [], 0, total
    for n in lengths:
        target = -(-left // (beats - len(sizes))) if len(sizes) < beats else LANES
        if fill and (fill >= target or fill + n > LANES):
            sizes.append(fill)
            left -= fill
            fill = 0
        fill += n
    sizes.append(fill)
    if len(sizes) <= beats:
        return sizes

    sizes, fill, slack = [], 0, beats * LANES - total
    for n in lengths:
        if fill + n > LANES:
            room = LANES - fill
            if room <= slack:
                slack -= room
                sizes.append(fill)
                fill = 0
            else:
                sizes.append(LANES)
                n -= room
                fill = 0
        fill += n
    sizes.append(fill)
    return sizes


def _index_counts(terms, counts, ranges, beats, rng, steps=20000, banks=BANKS):
    """Mechanisms per bank and phase that keep the estimated bank loads of every slice within beats.

    terms lists (slice, back, source phase, edges per mechanism). Returns the counts and the
    largest estimated load.
    """
    period = len(counts)
    shift = SLOT_STRIDE % banks
    capacity = [np.bincount(np.arange(r) % banks, minlength=banks) for r in ranges]
    x = []
    for q in range(period):
        row = np.zeros(banks, np.int64)
        for _ in range(counts[q]):
            free = np.flatnonzero(row < capacity[q])
            low = free[row[free] == row[free].min()]
            row[rng.choice(low)] += 1
        x.append([int(v) for v in row])
    capacity = [[int(v) for v in c] for c in capacity]

    load = [[0.0] * banks for _ in range(period)]
    for p, back, q, weight in terms:
        for k in range(banks):
            load[p][k] += weight * x[q][(k + shift * back) % banks]

    def cost(value):
        return 1000.0 * max(value - beats, 0.0) + value * value

    # a unit of x[q] at index bank i adds weight to load[p][i - shift back] for every term reading q
    reads = [[(p, back, weight) for p, back, source, weight in terms if source == q] for q in range(period)]
    free = [q for q in range(period) if counts[q] < ranges[q]]
    temperature = 30.0
    for _ in range(steps if free else 0):
        q = free[int(rng.integers(len(free)))]
        source, target = (int(v) for v in rng.integers(banks, size=2))
        if source == target or x[q][source] == 0 or x[q][target] == capacity[q][target]:
            continue
        change = {}
        for p, back, weight in reads[q]:
            for bank_index, sign in ((source, -1), (target, 1)):
                key = (p, (bank_index - shift * back) % banks)
                change[key] = change.get(key, 0.0) + sign * weight
        delta = sum(cost(load[p][k] + d) - cost(load[p][k]) for (p, k), d in change.items())
        if delta <= 1e-9 or rng.random() < np.exp(-delta / temperature):
            x[q][source] -= 1
            x[q][target] += 1
            for (p, k), d in change.items():
                load[p][k] += d
        temperature = max(0.1, temperature * 0.9997)
    return [np.array(row, np.int64) for row in x], max(max(row) for row in load)


class _Packing:
    """Mechanism numbering, check order and lane order of every slice, with bank collisions per beat.

    Each slice's check slots keep their lengths, so the beat boundaries found from them stay fixed
    while checks of equal length trade slots.
    """

    def __init__(self, phase_edges, ranges, number, sizes, rng, banks=BANKS):
        self.period = len(phase_edges)
        self.banks = banks
        self.shift = SLOT_STRIDE % banks
        self.ranges = ranges
        self.rng = rng
        self.index = [list(map(int, n)) for n in number]
        self.holder = []
        for q, r in enumerate(ranges):
            holder = [-1] * r
            for m, i in enumerate(self.index[q]):
                holder[i] = m
            self.holder.append(holder)

        self.source, self.mech, self.back, self.check, self.beat = [], [], [], [], []
        self.slots, self.slot_at, self.split = [], [], []
        self.lanes_of = [[[] for _ in n] for n in number]
        self.stride = max(len(s) for s in sizes)
        for p, edges in enumerate(phase_edges):
            source, mech, back, check_of, slots, slot_at = [], [], [], [], [], []
            for c, check in enumerate(edges):
                slots.append((len(source), len(check)))
                for b, m in check:
                    source.append((p - b) % self.period)
                    mech.append(m)
                    back.append(b)
                    check_of.append(c)
                    slot_at.append(c)
            beat = []
            for b, n in enumerate(sizes[p]):
                beat += [b] * n
            self.source.append(source)
            self.mech.append(mech)
            self.back.append(back)
            self.check.append(check_of)
            self.beat.append(beat)
            self.slots.append(slots)
            self.slot_at.append(slot_at)
            self.split.append([j for j, (s, n) in enumerate(slots) if beat[s] != beat[s + n - 1]])
            for o in range(len(source)):
                self.lanes_of[source[o]][mech[o]].append((p, o))
        self.by_length = []
        for p, slots in enumerate(self.slots):
            groups = {}
            for j, (_, n) in enumerate(slots):
                groups.setdefault(n, []).append(j)
            self.by_length.append(groups)

        self.beat_start = [[sum(n[:b]) for b in range(len(n) + 1)] for n in sizes]
        self.number_greedily()
        self.order_checks()
        self.occupancy = [0] * (self.period * self.stride * banks)
        self.cells = [[0] * len(source) for source in self.source]
        self.hot = set()
        self.cost = self.touch([(p, o) for p in range(self.period) for o in range(len(self.source[p]))], 1)

    def number_greedily(self):
        """Give each mechanism in turn the index of its phase's pool that adds the fewest collisions."""
        occupancy = np.zeros((self.period, self.stride, self.banks), np.int64)
        for q in range(self.period):
            pool = np.array(sorted(self.index[q]), np.int64)
            free = np.ones(pool.size, bool)
            for m in self.rng.permutation(len(self.index[q])):
                lanes = self.lanes_of[q][m]
                cost = np.zeros(pool.size, np.int64)
                for p, o in lanes:
                    cost += occupancy[p, self.beat[p][o], (pool - self.shift * self.back[p][o]) % self.banks] > 0
                cost[~free] = 1 << 20
                best = np.flatnonzero(cost == cost.min())
                k = int(best[self.rng.integers(best.size)])
                free[k] = False
                self.index[q][m] = int(pool[k])
                for p, o in lanes:
                    occupancy[p, self.beat[p][o], (pool[k] - self.shift * self.back[p][o]) % self.banks] += 1
            self.holder[q] = [-1] * self.ranges[q]
            for m, i in enumerate(self.index[q]):
                self.holder[q][i] = m

    def order_checks(self):
        """Fill the slots in order, each with the check of its length that adds the fewest collisions."""
        for p in range(self.period):
            lanes = {}
            for start, n in self.slots[p]:
                lanes[self.check[p][start]] = [(self.source[p][o], self.mech[p][o], self.back[p][o])
                                               for o in range(start, start + n)]
            used = [set() for _ in range(len(self.beat_start[p]))]
            left = list(lanes)
            arrays = ([], [], [], [])
            for start, n in self.slots[p]:
                beats = self.beat[p][start:start + n]
                best, choice = None, []
                for c in left:
                    if len(lanes[c]) != n:
                        continue
                    cost = sum((self.index[q][m] - self.shift * b) % self.banks in used[beat]
                               for (q, m, b), beat in zip(lanes[c], beats))
                    if best is None or cost < best:
                        best, choice = cost, [c]
                    elif cost == best:
                        choice.append(c)
                c = choice[int(self.rng.integers(len(choice)))]
                left.remove(c)
                for (q, m, b), beat in zip(lanes[c], beats):
                    used[beat].add((self.index[q][m] - self.shift * b) % self.banks)
                    for array, value in zip(arrays, (q, m, b, c)):
                        array.append(value)
            self.source[p], self.mech[p], self.back[p], self.check[p] = (list(a) for a in arrays)
        self.lanes_of = [[[] for _ in index] for index in self.index]
        for p in range(self.period):
            for o in range(len(self.source[p])):
                self.lanes_of[self.source[p][o]][self.mech[p][o]].append((p, o))

    def cell(self, p, o):
        index = self.index[self.source[p][o]][self.mech[p][o]]
        return (p * self.stride + self.beat[p][o]) * self.banks + (index - self.shift * self.back[p][o]) % self.banks

    def touch(self, lanes, sign):
        occupancy, hot, cost = self.occupancy, self.hot, 0
        for p, o in lanes:
            if sign > 0:
                k = self.cell(p, o)
                self.cells[p][o] = k
                cost += occupancy[k] >= 1
                occupancy[k] += 1
                if occupancy[k] == 2:
                    hot.add(k)
            else:
                k = self.cells[p][o]
                occupancy[k] -= 1
                cost -= occupancy[k] >= 1
                if occupancy[k] == 1:
                    hot.discard(k)
        return cost

    def swap_indices(self, q, a, b):
        ma, mb = self.holder[q][a], self.holder[q][b]
        self.holder[q][a], self.holder[q][b] = mb, ma
        if ma >= 0:
            self.index[q][ma] = b
        if mb >= 0:
            self.index[q][mb] = a

    def swap_lanes(self, p, pairs):
        for x, y in pairs:
            for array in (self.source[p], self.mech[p], self.back[p], self.check[p]):
                array[x], array[y] = array[y], array[x]
        # a mechanism can have a second lane in this slice that stays where it is
        positions = {o for pair in pairs for o in pair}
        moved = {(self.source[p][o], self.mech[p][o]) for o in positions}
        for q, m in moved:
            self.lanes_of[q][m] = [(pp, o) for pp, o in self.lanes_of[q][m] if pp != p or o not in positions]
        for x, y in pairs:
            for o in (x, y):
                self.lanes_of[self.source[p][o]][self.mech[p][o]].append((p, o))

    def lanes_of_index(self, q, i):
        m = self.holder[q][i]
        return self.lanes_of[q][m] if m >= 0 else []

    def propose(self):
        """A random move as (lanes touched, apply, undo)."""
        rng = self.rng
        if self.hot and rng.random() < 0.7:
            k = list(self.hot)[int(rng.integers(len(self.hot)))]
            p, rest = divmod(k, self.stride * self.banks)
            beat, slot_bank = divmod(rest, self.banks)
            cells = self.cells[p]
            on = [o for o in range(self.beat_start[p][beat], self.beat_start[p][beat + 1]) if cells[o] == k]
            o = on[int(rng.integers(len(on)))]
        else:
            p = int(rng.integers(self.period))
            o = int(rng.integers(len(self.source[p])))
        kind = rng.random()
        if kind < 0.5:
            q = self.source[p][o]
            a = self.index[q][self.mech[p][o]]
            b = int(rng.integers(self.ranges[q]))
            if a == b:
                return None
            lanes = list(set(self.lanes_of_index(q, a) + self.lanes_of_index(q, b)))
            return lanes, lambda: self.swap_indices(q, a, b), lambda: self.swap_indices(q, a, b)
        j = self.slot_at[p][o]
        start, n = self.slots[p][j]
        if kind < 0.85 or j not in self.split[p]:
            group = self.by_length[p][n]
            other = group[int(rng.integers(len(group)))]
            s2 = self.slots[p][other][0]
            if other == j or self.beat[p][start] == self.beat[p][s2] and j not in self.split[p]:
                return None
            pairs = [(start + t, s2 + t) for t in range(n)]
        else:
            t = start + int(rng.integers(n))
            if self.beat[p][t] == self.beat[p][o]:
                return None
            pairs = [(o, t)]
        lanes = [(p, x) for pair in pairs for x in pair]
        return lanes, lambda: self.swap_lanes(p, pairs), lambda: self.swap_lanes(p, pairs)

    def anneal(self, steps, temperature=0.6):
        rng = self.rng
        for step in range(steps):
            self.steps = step
            if self.cost == 0:
                return True
            move = self.propose()
            if move is None:
                continue
            lanes, apply, undo = move
            delta = self.touch(lanes, -1)
            apply()
            delta += self.touch(lanes, 1)
            if delta <= 0 or rng.random() < np.exp(-delta / temperature):
                self.cost += delta
            else:
                self.touch(lanes, -1)
                undo()
                self.touch(lanes, 1)
            temperature = max(0.05, temperature * 0.99995)
        self.steps = steps
        return self.cost == 0

    def recount(self):
        cells = {}
        for p in range(self.period):
            for o in range(len(self.source[p])):
                k = self.cell(p, o)
                cells[k] = cells.get(k, 0) + 1
        return sum(n - 1 for n in cells.values() if n > 1)

    def order(self):
        """Per slice the checks in lane order, each as (check, edges (back, mech) in lane order)."""
        result = []
        for p in range(self.period):
            result.append([(self.check[p][start], [(self.back[p][o], self.mech[p][o]) for o in range(start, start + n)])
                           for start, n in self.slots[p]])
        return result


def _repeat(phase_edges, counts):
    period = len(phase_edges)
    for base in range(1, period + 1):
        if period % base == 0 and all(phase_edges[p] == phase_edges[p % base] and counts[p] == counts[p % base]
                                      for p in range(period)):
            return base
    return period


def allocate(phase_edges, counts, seed=0, steps=40000, limit=MAX_BEATS, share=True, banks=BANKS, log=None):
    """Fewest beats, from the lane bound up to limit, for which a packing is found.

    phase_edges[p] lists the edges (back, mech) of each check of slice p, counts[p] the mechanisms
    of phase p. Returns the new index of every mechanism per phase, and per slice the checks in
    lane order, each as (check, edges in lane order), with the lanes of each beat. log, when given,
    is called with a line on every annealing run.
    """
    rng = np.random.default_rng(seed)
    period = len(phase_edges)
    base = _repeat(phase_edges, counts) if share else period
    if base < period:
        number, order, sizes = allocate(phase_edges[:base], counts[:base], seed, steps, limit, share, banks, log)
        return ([number[p % base] for p in range(period)], [order[p % base] for p in range(period)],
                [sizes[p % base] for p in range(period)])

    # bank counts are found on the repeating part, which is much easier, and copied to every repeat
    ranges = [counts[q] if counts[q] <= banks else MECHS_PER_ROUND for q in range(period)]
    repeat = _repeat(phase_edges, counts)
    weight = {}
    for p, checks in enumerate(phase_edges[:repeat]):
        for check in checks:
            for back, _ in check:
                weight[(p, back)] = weight.get((p, back), 0) + 1
    terms = [(p, back, (p - back) % repeat, n / counts[(p - back) % repeat]) for (p, back), n in weight.items()]
    lanes = max(sum(len(e) for e in checks) for checks in phase_edges)

    for beats in range(max(1, -(-lanes // LANES)), limit + 1):
        sizes = [beat_sizes([len(e) for e in checks], beats) for checks in phase_edges]
        if any(s is None for s in sizes):
            continue
        x, load = _index_counts(terms, counts[:repeat], ranges[:repeat], beats, rng, 20000 * repeat, banks)
        if load > beats:
            x, load = _index_counts(terms, counts[:repeat], ranges[:repeat], beats, rng, 200000, banks)
        if load > beats:
            continue
        x = [x[q % repeat] for q in range(period)]
        for attempt in range(2 if beats == limit else 1):
            number = []
            for q in range(period):
                slots = [k + banks * t for k in range(banks) for t in range(x[q][k])]
                number.append(rng.permutation(slots))
            packing = _Packing(phase_edges, ranges, number, sizes, rng, banks)
            packed = packing.anneal(steps * (5 if beats == limit else 1))
            if log:
                log(f"{beats} beats a slice, {banks} banks, estimated bank load {load:.2f}: "
                    f"{packing.cost} collisions after {packing.steps} annealing steps")
            if packed:
                if packing.recount():
                    raise RuntimeError("the packing's collision count drifted from its lanes")
                return [np.array(n, np.int64) for n in packing.index], packing.order(), sizes
    raise ValueError(f"no packing in {limit} beats")


_packings = {}


def _placeholders(model, number):
    """Pad every phase of the model with mechanisms that nothing reaches, so its new indices may leave gaps."""
    full = []
    for q, n in enumerate(number):
        used = set(int(i) for i in n)
        top = max(used) + 1
        spare = [i for i in range(top) if i not in used]
        model.mechanisms[q] = model.mechanisms[q] + [Mechanism(0.5, (), 0) for _ in spare]
        full.append(list(map(int, n)) + spare)
    return full


def compile_profile(model, prior_scale=2.0, alpha=12, legs=None, swap_keep=False, seed=0, steps=40000,
                    limit=MAX_BEATS, share=True, banks=BANKS, log=None):
    """Profile of an error model: detector definitions, beats, priors and observable masks per phase.

    The model's mechanisms are renumbered in place so that sampled errors keep matching the profile.
    Indices left free by the numbering are filled with mechanisms that no check reaches.
    """
    schedule = model.schedule
    period = schedule.period
    checks = []
    phase_edges = []
    for phase in range(period):
        edges = model.edges(phase)
        checks.append([d for d in range(len(edges)) if edges[d]])
        phase_edges.append([edges[d] for d in checks[-1]])
    counts = [model.count(p) for p in range(period)]
    # profiles of one code at other error rates have the same edges, so they reuse the packing
    key = (repr(phase_edges), tuple(counts), seed, steps, limit, share, banks)
    if key not in _packings:
        _packings[key] = allocate(phase_edges, counts, seed, steps, limit, share, banks, log)
    number, order, sizes = _packings[key]

    model.renumber(_placeholders(model, number))

    phases = []
    for p in range(period):
        lanes = []
        for c, edges in order[p]:
            lanes += [Lane(int(number[(p - back) % period][mech]), back, int(k == 0), int(swap_keep), checks[p][c])
                      for k, (back, mech) in enumerate(edges)]
        beats, continued, start = [], [], 0
        for n in sizes[p]:
            beats.append(lanes[start:start + n])
            start += n
        for b in range(len(beats) - 1):
            continued.append(int(beats[b + 1][0].first == 0))
        continued.append(0)
        detectors = [[Term(t.offset, t.check, t.start_rule, t.swap_rule) for t in terms] for terms in schedule.detectors[p]]
        phases.append(Phase(schedule.check_count(p), detectors, model.count(p), beats,
                            model.priors(p, prior_scale), model.masks(p), continued))
    return Profile(phases, alpha, list(legs) if legs else [(0, 0), (0, 0), (0, 0)])


def address(slot, phase, table, index):
    return (slot << 20) | (phase << 17) | (table << 14) | (index << 3)


def term_bits(term):
    return term.check | (term.offset << 9) | (term.start_rule << 12) | (term.swap_rule << 13) | (1 << 15)


def lane_bits(lane):
    return lane.mech | (lane.back << 9) | (lane.first << 12) | (lane.keep << 13) | (1 << 14) | (lane.det << 16)


def slot_header(profile):
    word = len(profile.phases) | (profile.alpha << 8)
    for k, (iterations, gamma) in enumerate(profile.legs, start=1):
        word |= (iterations | (gamma << 8)) << (16 * k)
    return word


def phase_tables(phase):
    """Word lists of the phase tables, full length so stale contents of a reused slot are cleared."""
    header = phase.checks | (len(phase.detectors) << 16) | (phase.mechanisms << 32) | (len(phase.beats) << 48)
    for b, flag in enumerate(continued_flags(phase)):
        header |= flag << (56 + b)

    detectors = [0] * TABLE_WORDS[TABLE_DETECTORS]
    for d, terms in enumerate(phase.detectors):
        for t, term in enumerate(terms):
            detectors[3 * d + t // 4] |= term_bits(term) << (16 * (t % 4))

    beats = [0] * TABLE_WORDS[TABLE_BEATS]
    for b, lanes in enumerate(phase.beats):
        for l, lane in enumerate(lanes):
            beats[64 * b + l // 2] |= lane_bits(lane) << (32 * (l % 2))

    priors = [0] * TABLE_WORDS[TABLE_PRIORS]
    for m, prior in enumerate(phase.priors):
        priors[m // 12] |= int(prior) << (5 * (m % 12))

    masks = [0] * TABLE_WORDS[TABLE_OBSERVABLES]
    for m, mask in enumerate(phase.masks):
        masks[m // 32] |= int(mask) << (2 * (m % 32))

    return {TABLE_PHASE_HEADER: [header], TABLE_DETECTORS: detectors, TABLE_BEATS: beats,
            TABLE_PRIORS: priors, TABLE_OBSERVABLES: masks}


def image_words(profile, slot):
    """(byte address, data) pairs of a whole slot image, activate word last."""
    words = [(address(slot, SLOT_PHASE, TABLE_SLOT_HEADER, 0), slot_header(profile))]
    for p, phase in enumerate(profile.phases):
        for table, data in phase_tables(phase).items():
            words += [(address(slot, p, table, i), value) for i, value in enumerate(data)]
    words.append((address(slot, SLOT_PHASE, TABLE_ACTIVATE, 0), 1))
    return words


def read_image(words):
    """Profiles per slot rebuilt from image words, the inverse of image_words."""
    tables = {}
    for addr, data in words:
        slot, phase, table, index = (addr >> 20) & 3, (addr >> 17) & 7, (addr >> 14) & 7, (addr >> 3) & 0x7FF
        tables.setdefault(slot, {})[(phase, table, index)] = data
    profiles = {}
    for slot, t in tables.items():
        header = t.get((SLOT_PHASE, TABLE_SLOT_HEADER, 0), 0)
        count = header & 0xF
        legs = [(((header >> (16 * k)) & 0x3F), (header >> (16 * k + 8)) & 0xF) for k in (1, 2, 3)]
        phases = []
        for p in range(count):
            ph = t.get((p, TABLE_PHASE_HEADER, 0), 0)
            checks, dets, mechs, nbeats = ph & 0xFFFF, (ph >> 16) & 0xFFFF, (ph >> 32) & 0xFFFF, (ph >> 48) & 0xFF
            continued = [(ph >> (56 + b)) & 1 for b in range(nbeats)]
            detectors = []
            for d in range(dets):
                terms = []
                for k in range(12):
                    bits = (t.get((p, TABLE_DETECTORS, 3 * d + k // 4), 0) >> (16 * (k % 4))) & 0xFFFF
                    if bits >> 15:
                        terms.append(Term((bits >> 9) & 7, bits & 0x1FF, (bits >> 12) & 1, (bits >> 13) & 3))
                detectors.append(terms)
            beats = []
            for b in range(nbeats):
                lanes = []
                for l in range(LANES):
                    bits = (t.get((p, TABLE_BEATS, 64 * b + l // 2), 0) >> (32 * (l % 2))) & 0xFFFFFFFF
                    if not (bits >> 14) & 1:
                        break
                    lanes.append(Lane(bits & 0x1FF, (bits >> 9) & 7, (bits >> 12) & 1, (bits >> 13) & 1, (bits >> 16) & 0x7F))
                beats.append(lanes)
            priors = np.array([(t.get((p, TABLE_PRIORS, m // 12), 0) >> (5 * (m % 12))) & 0x1F for m in range(mechs)], np.int64)
            masks = np.array([(t.get((p, TABLE_OBSERVABLES, m // 32), 0) >> (2 * (m % 32))) & 3 for m in range(mechs)], np.int64)
            phases.append(Phase(checks, detectors, mechs, beats, priors, masks, continued))
        profiles[slot] = Profile(phases, (header >> 8) & 0xF, legs)
    return profiles
