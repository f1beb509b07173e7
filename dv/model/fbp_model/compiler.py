from dataclasses import dataclass, field

import numpy as np

from .codes import Term

LANES = 128
MAX_BEATS = 8
TARGET_BEATS = 7
BANK_SHIFT = 32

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


@dataclass
class Profile:
    phases: list
    alpha: int = 12
    # restart legs 1 to 3 as (iterations, gamma)
    legs: list = field(default_factory=lambda: [(0, 0), (0, 0), (0, 0)])


def bank(mech, back):
    return (mech - BANK_SHIFT * back) % LANES


def _allocate(phase_edges, counts, beats, rng, steps):
    """Mechanism numbering and check-to-beat assignment with no two edges of a beat in one bank.

    phase_edges[p] lists the edges (back, mech) of each check of phase p. Annealing swaps the
    numbers of two mechanisms of one phase, or the beats of two checks of one phase, and counts
    bank collisions incrementally. Returns (numbering per phase, beat per check) or None.
    """
    period = len(phase_edges)
    checks = [(p, c) for p in range(period) for c in range(len(phase_edges[p]))]
    edges = [[(back, (p - back) % period, mech) for back, mech in phase_edges[p][c]] for p, c in checks]
    beat_of = []
    placed = [0] * period
    for p, c in checks:
        beat_of.append(placed[p] % beats)
        placed[p] += 1
    users = {}
    for k, e in enumerate(edges):
        for back, source, mech in e:
            users.setdefault((source, mech), []).append((k, back))
    by_phase = [[k for k in range(len(checks)) if checks[k][0] == p] for p in range(period)]
    occupancy = np.zeros((period, beats, LANES), np.int64)

    # greedy start: each mechanism takes the free number that adds the fewest collisions
    number = [np.zeros(counts[p], np.int64) for p in range(period)]
    lanes = np.arange(LANES)
    for p in range(period):
        free = np.ones(counts[p], bool)
        for mech in rng.permutation(counts[p]):
            cost = np.zeros(LANES, np.int64)
            for k, back in users.get((p, mech), []):
                cost += occupancy[checks[k][0], beat_of[k]][(lanes - BANK_SHIFT * back) % LANES] > 0
            candidates = np.flatnonzero(free)
            costs = cost[candidates % LANES]
            best = rng.choice(candidates[costs == costs.min()])
            number[p][mech] = best
            free[best] = False
            for k, back in users.get((p, mech), []):
                occupancy[checks[k][0], beat_of[k], (best - BANK_SHIFT * back) % LANES] += 1
    occupancy[:] = 0
    users = {key: {k for k, _ in value} for key, value in users.items()}

    def place(ks, sign):
        cost = 0
        for k in ks:
            row = occupancy[checks[k][0], beat_of[k]]
            for back, source, mech in edges[k]:
                b = (number[source][mech] - BANK_SHIFT * back) % LANES
                if sign > 0:
                    cost += row[b] >= 1
                    row[b] += 1
                else:
                    row[b] -= 1
                    cost -= row[b] >= 1
        return cost

    def swap(kind, p, a, b):
        if kind == 0:
            number[p][[a, b]] = number[p][[b, a]]
        else:
            beat_of[a], beat_of[b] = beat_of[b], beat_of[a]

    total = place(range(len(checks)), 1)
    temperature = 0.5
    best, since_best = total, 0
    for _ in range(steps):
        if total == 0:
            return number, beat_of
        if total < best:
            best, since_best = total, 0
        since_best += 1
        if since_best > steps // 4:
            break
        p = int(rng.integers(period))
        focus = rng.random() < 0.5
        if focus:
            # move a mechanism that sits on a collision
            hot = np.argwhere(occupancy > 1)
            p, beat, slot = hot[rng.integers(len(hot))]
            on_bank = [(source, mech) for k in by_phase[p] if beat_of[k] == beat
                       for back, source, mech in edges[k] if (number[source][mech] - BANK_SHIFT * back) % LANES == slot]
            p, a = on_bank[rng.integers(len(on_bank))]
            b = int(rng.integers(counts[p]))
            kind = 0
            touched = users.get((p, a), set()) | users.get((p, b), set())
        elif rng.random() < 0.7:
            kind = 0
            a, b = (int(x) for x in rng.integers(counts[p], size=2))
            touched = users.get((p, a), set()) | users.get((p, b), set())
        else:
            kind = 1
            if len(by_phase[p]) < 2:
                continue
            a, b = (int(x) for x in rng.choice(by_phase[p], 2, replace=False))
            if beat_of[a] == beat_of[b]:
                continue
            touched = {a, b}
        delta = place(touched, -1)
        swap(kind, p, a, b)
        delta += place(touched, 1)
        if delta <= 0 or rng.random() < np.exp(-delta / temperature):
            total += delta
        else:
            place(touched, -1)
            swap(kind, p, a, b)
            place(touched, 1)
        temperature = max(0.05, temperature * 0.9999)
    return (number, beat_of) if total == 0 else None


def allocate(phase_edges, counts, seed=0, steps=20000):
    """Fewest beats, from the lane bound up to 8, for which an allocation is found.

    Returns the numbering per phase (new index of each mechanism) and the beats per phase as
    lists of check indices in lane order.
    """
    rng = np.random.default_rng(seed)
    period = len(phase_edges)

    # phases that repeat with a shorter period share one numbering and packing
    for base in range(1, period + 1):
        if period % base == 0 and all(phase_edges[p] == phase_edges[p % base] and counts[p] == counts[p % base]
                                      for p in range(period)):
            break
    if base < period:
        number, layout = allocate(phase_edges[:base], counts[:base], seed, steps)
        return [number[p % base] for p in range(period)], [layout[p % base] for p in range(period)]

    lanes = max(sum(len(e) for e in edges) for edges in phase_edges)
    for beats in range(max(1, -(-lanes // LANES)), MAX_BEATS + 1):
        # the last chance gets a longer search, dense profiles need a few hundred thousand steps
        for attempt in range(3 if beats == MAX_BEATS else 1):
            found = _allocate(phase_edges, counts, beats, rng, steps * (5 if beats == MAX_BEATS else 1))
            if found:
                break
        if found:
            number, beat_of = found
            layout = []
            k = 0
            for p in range(period):
                groups = [[] for _ in range(beats)]
                for c in range(len(phase_edges[p])):
                    groups[beat_of[k]].append(c)
                    k += 1
                layout.append([g for g in groups if g])
            return number, layout
    raise ValueError(f"no allocation in {MAX_BEATS} beats")


def compile_profile(model, prior_scale=2.0, alpha=12, legs=None, swap_keep=False, seed=0, steps=20000):
    """Profile of an error model: detector definitions, beats, priors and observable masks per phase.

    The model's mechanisms are renumbered in place so that sampled errors keep matching the profile.
    """
    schedule = model.schedule
    period = schedule.period
    checks = []
    phase_edges = []
    for phase in range(period):
        edges = model.edges(phase)
        checks.append([d for d in range(len(edges)) if edges[d]])
        phase_edges.append([edges[d] for d in checks[-1]])
    number, layout = allocate(phase_edges, [model.count(p) for p in range(period)], seed, steps)
    model.renumber(number)

    phases = []
    for phase in range(period):
        edges = model.edges(phase)
        beats = []
        for group in layout[phase]:
            lanes = []
            for c in group:
                d = checks[phase][c]
                for k, (back, mech) in enumerate(sorted(edges[d])):
                    lanes.append(Lane(mech, back, int(k == 0), int(swap_keep), d))
            beats.append(lanes)
        detectors = [[Term(t.offset, t.check, t.start_rule, t.swap_rule) for t in terms] for terms in schedule.detectors[phase]]
        phases.append(Phase(schedule.check_count(phase), detectors, model.count(phase), beats,
                            model.priors(phase, prior_scale), model.masks(phase)))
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
            phases.append(Phase(checks, detectors, mechs, beats, priors, masks))
        profiles[slot] = Profile(phases, (header >> 8) & 0xF, legs)
    return profiles
