import numpy as np

from . import compiler
from .codes import Term

MAX_CHECK_LANES = 12


def check_sizes(rng, lanes, splits, smallest=4, largest=MAX_CHECK_LANES, start=0):
    """Check sizes that fill lanes start to lanes - 1 in order, splitting a check across the beat
    boundaries in splits.

    Boundary b lies between beat b and beat b + 1. Every other boundary falls between two checks.
    """
    sizes = []
    position = start
    while position < lanes:
        boundary = compiler.LANES * (position // compiler.LANES + 1)
        room = boundary - position
        size = int(rng.integers(smallest, largest + 1))
        if boundary >= lanes:
            size = min(size, lanes - position)
        elif boundary // compiler.LANES - 1 not in splits:
            size = min(size, room)
        elif size >= room:
            size = int(rng.integers(room + 1, largest + 1)) if room < largest else room - smallest
        sizes.append(size)
        position += size
    return sizes


def build_phase(rng, sizes, counts, index, fixed=None, avoid=(), backs=(0, 1, 3, 4), priors=None, masks=None):
    """Phase whose checks take sizes lanes in order, one edge per bank per beat.

    counts gives the mechanism count of every phase of the profile, index is this phase. fixed maps a
    lane position to a chosen (back, mech), and the other lanes never use a mechanism in avoid.
    Checks are numbered in lane order and a check that crosses a beat boundary is split there.
    """
    fixed = fixed or {}
    period = len(counts)
    total = sum(sizes)
    beat_count = -(-total // compiler.LANES)
    owner = np.repeat(np.arange(len(sizes)), sizes)
    edges = [None] * total
    for position, edge in fixed.items():
        edges[position] = edge

    for b in range(beat_count):
        lanes = range(compiler.LANES * b, min(total, compiler.LANES * (b + 1)))
        taken = {compiler.bank(edges[q][1], edges[q][0]) for q in lanes if edges[q]}
        free = [k for k in rng.permutation(compiler.BANKS) if k not in taken]
        for q in lanes:
            if edges[q]:
                continue
            same_check = {edges[r] for r in range(total) if owner[r] == owner[q] and edges[r]}
            for bank in list(free):
                options = []
                for back in backs:
                    source = (index - back) % period
                    base = (bank + compiler.SLOT_STRIDE * back) % compiler.BANKS
                    options += [(back, mech) for mech in range(base, counts[source], compiler.BANKS)
                                if mech not in avoid and (back, mech) not in same_check]
                if options:
                    edges[q] = options[int(rng.integers(len(options)))]
                    free.remove(bank)
                    break
            if edges[q] is None:
                raise ValueError(f"no free bank for lane {q}")

    beats = []
    continued = []
    for b in range(beat_count):
        lanes = []
        for q in range(compiler.LANES * b, min(total, compiler.LANES * (b + 1))):
            back, mech = edges[q]
            first = int(q == 0 or owner[q - 1] != owner[q])
            lanes.append(compiler.Lane(mech, back, first, 0, int(owner[q])))
        beats.append(lanes)
        end = compiler.LANES * (b + 1)
        continued.append(int(end < total and owner[end - 1] == owner[end]))

    mechanisms = counts[index]
    if priors is None:
        priors = rng.integers(4, 16, mechanisms)
    if masks is None:
        masks = rng.integers(0, 4, mechanisms)
    detectors = [[Term(0, d)] for d in range(len(sizes))]
    return compiler.Phase(len(sizes), detectors, mechanisms, beats, np.asarray(priors, np.int64),
                          np.asarray(masks, np.int64), continued)


def check_layout(phase, counts, index):
    """Faults of a phase against the bank rule and the lane layout, as a list of strings."""
    faults = []
    continued = compiler.continued_flags(phase)
    if continued and continued[-1]:
        faults.append("last beat continued")
    run = 0
    for b, lanes in enumerate(phase.beats):
        banks = [compiler.bank(lane.mech, lane.back) for lane in lanes]
        if len(set(banks)) != len(banks):
            faults.append(f"beat {b}: two edges in one bank")
        if continued[b] and len(lanes) != compiler.LANES:
            faults.append(f"beat {b}: continued but not full")
        follows = b > 0 and continued[b - 1]
        if lanes and lanes[0].first == follows:
            faults.append(f"beat {b}: lane 0 first flag")
        if follows and lanes and lanes[0].det != phase.beats[b - 1][-1].det:
            faults.append(f"beat {b}: lane 0 of another check")
        if not follows:
            run = 0
        for lane in lanes:
            if lane.first:
                run = 0
            run += 1
            if run > MAX_CHECK_LANES:
                faults.append(f"beat {b}: check of more than {MAX_CHECK_LANES} lanes")
            if lane.back > 4 or lane.mech >= counts[(index - lane.back) % len(counts)]:
                faults.append(f"beat {b}: edge out of range")
    if (sum(len(lanes) for lanes in phase.beats) > 864 or len(phase.beats) > 7 or len(phase.detectors) > 96
            or phase.checks > 288 or phase.mechanisms > 288):
        faults.append("phase above its limits")
    return faults


def profile(rng, counts, lanes, splits, alpha=12, legs=None, smallest=4, prior=None):
    """Profile of len(counts) phases, phase p taking lanes[p] lanes with splits at the boundaries splits[p].

    prior, when given, is the prior of every mechanism, which makes ties between edges common.
    """
    phases = []
    for p in range(len(counts)):
        sizes = check_sizes(rng, lanes[p], splits[p], smallest)
        priors = None if prior is None else np.full(counts[p], prior)
        phases.append(build_phase(rng, sizes, counts, p, priors=priors))
    return compiler.Profile(phases, alpha, list(legs) if legs else [(0, 0), (0, 0), (0, 0)])


def errors_syndrome(profiles, tags, errors):
    """Window syndrome of mechanism errors (slot, mech) through the window's own edges."""
    syndrome = np.zeros((len(tags), 96), np.uint8)
    hit = set(errors)
    for s, tag in enumerate(tags):
        for lanes in profiles[tag.profile].phases[tag.phase].beats:
            for lane in lanes:
                if (s - lane.back, lane.mech) in hit:
                    syndrome[s, lane.det] ^= 1
    return syndrome


def split_edges(profile, tags):
    """Window edges (slot, mech) of the lanes on either side of every split, active or not."""
    edges = []
    for s, tag in enumerate(tags):
        phase = profile.phases[tag.phase]
        for b, flag in enumerate(compiler.continued_flags(phase)):
            if flag:
                for lane in (phase.beats[b][-1], phase.beats[b + 1][0]):
                    edges.append((s - lane.back, lane.mech))
    return edges


def x3_window(rng, window=3):
    """Window whose split check c = (x | y) has syndrome 1 and, in iteration 3, reads x at P = +2 with an
    old message of +5 while every other check is satisfied.

    Every check of the core has two edges and every mechanism at most two checks. Mechanisms named d
    take one check only, so their V is their prior. The phase has 6 beats and W = 3, so an iteration
    takes 18 slots and the core, which sits in beats 0 and 1 of slot 0, reads exactly the updates of
    the iteration before. With alpha 15 the iterations run, for the check c = (x, y):

    1. c reads x = 1, y = 1 and sends x 0 and y 0. B = (x, w) sends x -5 and Y = (y, u) sends y -7.
    2. V_x = -4, V_y = -6, so c sends x +5 and y +3. B sends x -4, Y sends y 0.
    3. P_x = 1 + 5 - 4 = +2 against C_x = +5, so V_x = -3 while x's hard decision is 0. P_y = +4 and
       V_y = +1. The signs of V satisfy c, its hard decisions do not.

    Returns (profile, tags, syndrome, enable, number of c).
    """
    from .bp import SlotTag

    names = ["x", "y", "u", "d3", "w", "g", "d4"]
    mech = dict(zip(names, (int(m) for m in rng.choice(compiler.LANES, len(names), replace=False))))
    prior = dict(x=1, y=1, u=8, d3=10, w=6, g=2, d4=7)
    syndromes = dict(Y=1, G=1, c=1, U=1, B=1, H=0)
    # a beat holds a mechanism once, so the two checks of a mechanism sit in different beats
    core = [("Y", ["y", "u"]), ("G", ["w", "g"]), ("c", ["x", "y"]), ("U", ["u", "d3"]), ("B", ["x", "w"]),
            ("H", ["g", "d4"])]
    head = compiler.LANES - 5
    sizes = check_sizes(rng, head, set(), 7, 10)
    first = len(sizes)
    sizes += [2] * len(core)
    sizes += check_sizes(rng, 5 * compiler.LANES + 100, set(), 7, 12, start=head + 2 * len(core))
    lanes = [m for _, pair in core for m in pair]
    fixed = {head + k: (0, mech[m]) for k, m in enumerate(lanes)}
    priors = rng.integers(12, 25, 288)
    for name, value in prior.items():
        priors[mech[name]] = value
    phase = build_phase(rng, sizes, [288], 0, fixed=fixed, avoid=set(mech.values()), backs=(0,), priors=priors,
                        masks=np.zeros(288, np.int64))
    if phase.continued != [1, 0, 0, 0, 0, 0]:
        raise ValueError("x3 window: the split check is not the only split")
    tags = [SlotTag(0, 0, 7, 7) for _ in range(window)]
    syndrome = np.zeros((window, 96), np.uint8)
    for k, (name, _) in enumerate(core):
        syndrome[0, first + k] = syndromes[name]
    enable = np.zeros((window, 96), np.uint8)
    enable[:, :len(sizes)] = 1
    return compiler.Profile([phase], 15), tags, syndrome, enable, first + 2


def x3_iterations(profiles, tags, syndrome, enable, check, msg_width):
    """Iterations in which the split check reads an edge at P = +2 with an old message of +5, the signs
    of V satisfy it, its hard decisions do not, and every other enabled check is satisfied.
    """
    from .bp import decode, folded_syndrome, window_layout

    layout = window_layout(profiles, tags)
    history = np.zeros((1, 6, 288), np.uint8)
    folded = folded_syndrome(layout, syndrome[None], enable[None], history)[0]
    enabled = enable[layout.check_slot, layout.check_det].astype(bool)
    target = int(np.flatnonzero((layout.check_slot == 0) & (layout.check_det == check))[0])
    limit = (1 << (msg_width - 1)) - 1
    unsatisfied = {}
    candidates = set()

    def probe(iteration, j, work, old, hard):
        beat = layout.beats[j]
        for k, number in enumerate(beat.checks):
            if enabled[number] and hard[0, k] != folded[number]:
                unsatisfied.setdefault(iteration, set()).add(int(number))
            if number != target or not beat.carry:
                continue
            end = beat.starts[k + 1] if k + 1 < beat.starts.size else work.shape[1]
            first = beat.starts[k]
            v = np.clip(work[0, first:end] - old[0, first:end], -limit, limit)
            pattern = np.any((work[0, first:end] == 2) & (old[0, first:end] == 5))
            if pattern and folded[number] == 1 and hard[0, k] == 0 and int(np.sum(v < 0)) % 2 == 1:
                candidates.add(iteration)

    decode(profiles, layout, syndrome[None], enable[None], history, msg_width, 12, 12, probe=probe)
    return sorted(i for i in candidates if unsatisfied.get(i) == {target})


def sample_outcomes(profile, phases, rate, rng, fill=None):
    """Check outcomes of consecutive rounds with the given phases, each detector taking its own check.

    Mechanism errors of rate are drawn per round, and a check's outcome is the parity of the errors on
    its edges. fill "dense" draws outcomes at random instead.
    """
    rounds = len(phases)
    if fill == "dense":
        return (rng.random((rounds, 288)) < 0.5).astype(np.uint8)
    errors = np.zeros((rounds, 288), np.uint8)
    for r, p in enumerate(phases):
        errors[r, :profile.phases[p].mechanisms] = rng.random(profile.phases[p].mechanisms) < rate
    outcomes = np.zeros((rounds, 288), np.uint8)
    for r, p in enumerate(phases):
        for lanes in profile.phases[p].beats:
            for lane in lanes:
                if r - lane.back >= 0:
                    outcomes[r, lane.det] ^= errors[r - lane.back, lane.mech]
    return outcomes
