from dataclasses import dataclass

import numpy as np

from .compiler import BANKS, LANES, SLOT_STRIDE, continued_flags

PIPE_DEPTH = 17
MECHS_PER_ROUND = 288
HISTORY_ROUNDS = 6


def posterior_index(slot, mech):
    """Linear index of a mechanism in the engine's posterior banks."""
    return SLOT_STRIDE * slot + mech


def posterior_address(slot, mech):
    """(bank, entry) of a mechanism's posterior."""
    index = posterior_index(slot, mech)
    return index % BANKS, index // BANKS


@dataclass
class SlotTag:
    profile: int
    phase: int
    since_start: int
    since_swap: int


@dataclass
class BeatPlan:
    slot: int
    # active edges of the beat in lane order
    index: np.ndarray
    lane: np.ndarray
    owner: np.ndarray
    # trailing active edges of a check that goes on in the next beat, decoded with that beat
    tail: int
    # edges decoded at this beat's slot: the previous beat's tail, then this beat's edges up to its own tail
    carry: int
    order: np.ndarray
    segment: np.ndarray
    starts: np.ndarray
    # window check of each segment
    checks: np.ndarray


@dataclass
class Layout:
    """Edge classes and beat order of one window, shared by every job with the same tags."""
    tags: list
    beats: list
    priors: np.ndarray
    # checks of the window as (slot, det), history edges as (check, h, mech)
    check_slot: np.ndarray
    check_det: np.ndarray
    history: list
    # checks without active edges
    empty: np.ndarray


def window_layout(profiles, tags):
    window = len(tags)
    priors = np.zeros(window * SLOT_STRIDE, np.int64)
    counts = []
    for s, tag in enumerate(tags):
        phase = profiles[tag.profile].phases[tag.phase]
        start = posterior_index(s, 0)
        priors[start:start + phase.mechanisms] = phase.priors[:phase.mechanisms]
        counts.append(phase.mechanisms)

    beats = []
    checks = {}
    history = []
    has_active = set()
    for s, tag in enumerate(tags):
        phase = profiles[tag.profile].phases[tag.phase]
        continued = continued_flags(phase)
        current = None
        for b, lanes in enumerate(phase.beats):
            if not (b and continued[b - 1]):
                current = None
            index, lane_pos, owner = [], [], []
            for l, lane in enumerate(lanes):
                if lane.first or current is None:
                    current = (s, lane.det)
                    checks.setdefault(current, len(checks))
                t = s - lane.back
                masked = (lane.back > tag.since_start
                          or (lane.back > tag.since_swap and not lane.keep)
                          or (t >= 0 and lane.mech >= counts[t]))
                if masked:
                    continue
                if t < 0:
                    history.append((checks[current], t + HISTORY_ROUNDS, lane.mech))
                    continue
                has_active.add(current)
                index.append(posterior_index(t, lane.mech))
                lane_pos.append(l)
                owner.append(checks[current])

            tail = 0
            if continued[b]:
                while tail < len(owner) and owner[len(owner) - 1 - tail] == checks[current]:
                    tail += 1
            carry = beats[-1].tail if b and continued[b - 1] else 0
            kept = len(index) - tail
            work_owner = owner[:kept]
            order = lane_pos[:kept]
            if carry:
                previous = beats[-1]
                work_owner = previous.owner[-carry:].tolist() + work_owner
                order = previous.lane[-carry:].tolist() + [LANES + x for x in order]
            segment, starts, ids = [], [], []
            for k, check in enumerate(work_owner):
                if not ids or ids[-1] != check:
                    starts.append(k)
                    ids.append(check)
                segment.append(len(starts) - 1)
            beats.append(BeatPlan(s, np.array(index, np.int64), np.array(lane_pos, np.int64), np.array(owner, np.int64),
                                  tail, carry,
                                  np.array(order, np.int64), np.array(segment, np.int64), np.array(starts, np.int64),
                                  np.array(ids, np.int64)))
    keys = sorted(checks, key=checks.get)
    check_slot = np.array([k[0] for k in keys], np.int64)
    check_det = np.array([k[1] for k in keys], np.int64)
    empty = np.array([checks[k] for k in keys if k not in has_active], np.int64)
    return Layout(list(tags), beats, priors, check_slot, check_det, history, empty)


@dataclass
class Result:
    iterations: np.ndarray
    converged: np.ndarray
    # hard decisions of every window slot, (batch, W, 288)
    decision: np.ndarray
    # with trace: iteration number, hard decisions (batch, W, 288) and converged flags of every iteration
    steps: list = None
    # posteriors of the reported iteration in the engine's layout, (batch, W * 289)
    posterior: np.ndarray = None


def folded_syndrome(layout, syndrome, enable, history):
    """Folded syndrome of every window check, (batch, checks)."""
    s = syndrome[:, layout.check_slot, layout.check_det] & enable[:, layout.check_slot, layout.check_det]
    s = s.astype(np.int64)
    for check, h, mech in layout.history:
        s[:, check] ^= history[:, h, mech]
    return s


def leg_plan(profile_legs, guaranteed, total):
    """Iterations per leg as (iterations, gamma), leg 0 first."""
    plan = [[min(guaranteed, total), 0]]
    remaining = total - plan[0][0]
    for iterations, gamma in profile_legs:
        if remaining <= 0 or iterations == 0:
            break
        step = min(iterations, remaining)
        plan.append([step, gamma])
        remaining -= step
    plan[-1][0] += max(remaining, 0)
    return [tuple(p) for p in plan]


def decode(profiles, layout, syndrome, enable, history, msg_width=6, guaranteed=12, total=None, fixed=True, priors=None,
           depth=PIPE_DEPTH, trace=False, probe=None):
    """Min-sum over a window in beat order under the slot rule, for a batch of jobs with one layout.

    syndrome and enable are (batch, W, 96), history is (batch, 6, 288). With fixed set, messages
    saturate at M = 2^(w-1) - 1, posteriors at 2^(w+1) - 1 and normalisation is floor(alpha x / 16).
    Otherwise arithmetic is in floating point with alpha / 16 as the factor. priors, 288 per window
    slot, can replace the profile's integer priors in floating point. probe, when given, is called at
    every issued beat with the iteration, the beat's position, the posteriors and old messages of the
    edges decoded at that slot, and the hard-decision parities of their checks.
    """
    total = guaranteed if total is None else total
    batch = syndrome.shape[0]
    window = len(layout.tags)
    # restart legs come from the profile of the window's first slot
    profile = profiles[layout.tags[0].profile]
    limit_m = (1 << (msg_width - 1)) - 1
    limit_q = (1 << (msg_width + 1)) - 1
    dtype = np.int64 if fixed else np.float64

    folded = folded_syndrome(layout, syndrome, enable, history)
    enabled = enable[:, layout.check_slot, layout.check_det].astype(bool)
    stuck = np.zeros(batch, bool)
    if layout.empty.size:
        stuck = np.any(enabled[:, layout.empty] & (folded[:, layout.empty] == 1), axis=1)

    base = layout.priors
    if priors is not None:
        base = np.zeros((window, SLOT_STRIDE), np.float64)
        base[:, :MECHS_PER_ROUND] = np.asarray(priors, np.float64).reshape(window, MECHS_PER_ROUND)
        base = base.reshape(-1)
    prior = np.broadcast_to(np.asarray(base, dtype), (batch, window * SLOT_STRIDE)).copy()
    posterior = prior.copy()

    beats = layout.beats
    beat_count = len(beats)
    period = max(beat_count, depth)
    alphas = [profiles[layout.tags[beat.slot].profile].alpha for beat in beats]

    def mask_decision(flat):
        shaped = flat.reshape(batch, window, SLOT_STRIDE)[:, :, :MECHS_PER_ROUND].copy()
        for s, tag in enumerate(layout.tags):
            shaped[:, s, profiles[tag.profile].phases[tag.phase].mechanisms:] = 0
        return shaped

    iterations = np.zeros(batch, np.int64)
    converged = np.zeros(batch, bool)
    decision = np.zeros((batch, window * SLOT_STRIDE), np.uint8)
    final = np.zeros((batch, window * SLOT_STRIDE), dtype)
    done = np.zeros(batch, bool)
    reported = 0
    steps = [] if trace else None

    for leg, (leg_iterations, gamma) in enumerate(leg_plan(profile.legs, guaranteed, total)):
        if leg > 0:
            if fixed:
                posterior = np.clip(prior + (gamma * (posterior - prior)) // 16, -limit_q, limit_q)
            else:
                posterior = prior + gamma * (posterior - prior) / 16
        messages = [np.zeros((batch, beat.index.size), dtype) for beat in beats]
        reads = [None] * beat_count
        pending = {}
        changed = {}
        unsatisfied = np.zeros((leg_iterations, batch), bool)
        last_slot = leg_iterations * period - 1

        for n in range(last_slot + depth + 1):
            # updates land depth slots after their beat was issued
            source = n - depth
            parts = pending.pop(source, None)
            if parts:
                index = np.concatenate([p[0] for p in parts])
                delta = np.concatenate([p[1] for p in parts], axis=1)
                before = posterior[:, index] < 0
                value = posterior[:, index] + delta
                if fixed:
                    value = np.clip(value, -limit_q, limit_q)
                posterior[:, index] = value
                changed[source] = np.any(before != (value < 0), axis=1)

            # iteration whose last slot has just landed
            if source >= 0 and source % period == period - 1:
                i = source // period
                first = i * period
                moved = np.zeros(batch, bool)
                for k in range(first - depth + 1, first + period):
                    if k in changed:
                        moved |= changed[k]
                ok = ~unsatisfied[i] & ~moved & ~stuck
                take = ~done
                decision[take] = (posterior[take] < 0).astype(np.uint8)
                final[take] = posterior[take]
                iterations[take] = reported + i + 1
                newly = take & ok
                if trace:
                    steps.append((reported + i + 1, mask_decision((posterior < 0).astype(np.uint8)), newly.copy()))
                converged |= newly
                done |= newly
                if done.all():
                    break

            if n > last_slot or n % period >= beat_count:
                continue
            j = n % period
            beat = beats[j]
            i = n // period
            read = posterior[:, beat.index]
            reads[j] = read
            kept = beat.index.size - beat.tail
            pending[n] = []
            if beat.starts.size == 0:
                continue

            # a split check's earlier part was read at the previous slot
            work = read[:, :kept]
            old = messages[j][:, :kept]
            if beat.carry:
                work = np.concatenate([reads[j - 1][:, -beat.carry:], work], axis=1)
                old = np.concatenate([messages[j - 1][:, -beat.carry:], old], axis=1)

            v = work - old
            if fixed:
                v = np.clip(v, -limit_m, limit_m)
            sign = (v < 0).astype(np.int64)
            magnitude = np.abs(v)
            minimum = np.minimum.reduceat(magnitude, beat.starts, axis=1)
            at_min = magnitude == minimum[:, beat.segment]
            candidate = np.where(at_min, beat.order[None, :], 1 << 20)
            first_edge = np.minimum.reduceat(candidate, beat.starts, axis=1)
            is_idx = beat.order[None, :] == first_edge[:, beat.segment]
            second = np.minimum.reduceat(np.where(is_idx, limit_m, magnitude), beat.starts, axis=1)
            parity = (np.add.reduceat(sign, beat.starts, axis=1) & 1) ^ folded[:, beat.checks]
            chosen = np.where(is_idx, second[:, beat.segment], minimum[:, beat.segment])
            if fixed:
                size = (alphas[j] * chosen) // 16
            else:
                size = alphas[j] * chosen / 16.0
            negative = ((parity[:, beat.segment] ^ sign) == 1) & (size != 0)
            new = np.where(negative, -size, size)
            new = np.where(enabled[:, beat.checks][:, beat.segment], new, 0)

            # each part's messages and deltas go with the beat that read it
            if beat.carry:
                carried = new[:, :beat.carry]
                delta = carried - messages[j - 1][:, -beat.carry:]
                messages[j - 1][:, -beat.carry:] = carried
                pending[n - 1].append((beats[j - 1].index[-beat.carry:], delta))
                new = new[:, beat.carry:]
            pending[n] = [(beat.index[:kept], new - messages[j][:, :kept])]
            messages[j][:, :kept] = new

            hard = (work < 0).astype(np.int64)
            hard_parity = np.add.reduceat(hard, beat.starts, axis=1) & 1
            bad = (hard_parity != folded[:, beat.checks]) & enabled[:, beat.checks]
            if probe:
                probe(reported + i + 1, j, work, old, hard_parity)
            unsatisfied[i] |= np.any(bad, axis=1)

        reported += leg_iterations
        if done.all():
            break

    return Result(iterations, converged, mask_decision(decision), steps, final)
