from dataclasses import dataclass

import numpy as np

PIPE_DEPTH = 16
MECHS_PER_ROUND = 288
HISTORY_ROUNDS = 6


@dataclass
class SlotTag:
    profile: int
    phase: int
    since_start: int
    since_swap: int


@dataclass
class BeatPlan:
    slot: int
    # active edges in lane order
    index: np.ndarray
    lane: np.ndarray
    segment: np.ndarray
    starts: np.ndarray
    # (slot, det) of each segment, that is of each check with an active edge
    check_slot: np.ndarray
    check_det: np.ndarray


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
    priors = np.zeros(window * MECHS_PER_ROUND, np.int64)
    counts = []
    for s, tag in enumerate(tags):
        phase = profiles[tag.profile].phases[tag.phase]
        priors[MECHS_PER_ROUND * s:MECHS_PER_ROUND * s + phase.mechanisms] = phase.priors[:phase.mechanisms]
        counts.append(phase.mechanisms)

    beats = []
    checks = {}
    history = []
    has_active = set()
    for s, tag in enumerate(tags):
        for lanes in profiles[tag.profile].phases[tag.phase].beats:
            index, lane_pos, segment, starts, cs, cd = [], [], [], [], [], []
            current = None
            for l, lane in enumerate(lanes):
                if lane.first:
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
                if not cs or (cs[-1], cd[-1]) != current:
                    starts.append(len(index))
                    cs.append(current[0])
                    cd.append(current[1])
                has_active.add(current)
                index.append(MECHS_PER_ROUND * t + lane.mech)
                lane_pos.append(l)
                segment.append(len(starts) - 1)
            beats.append(BeatPlan(s, np.array(index, np.int64), np.array(lane_pos, np.int64), np.array(segment, np.int64),
                                  np.array(starts, np.int64), np.array(cs, np.int64), np.array(cd, np.int64)))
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
           depth=PIPE_DEPTH, trace=False):
    """Min-sum over a window in beat order under the slot rule, for a batch of jobs with one layout.

    syndrome and enable are (batch, W, 96), history is (batch, 6, 288). With fixed set, messages
    saturate at M = 2^(w-1) - 1, posteriors at 2^(w+1) - 1 and normalisation is floor(alpha x / 16).
    Otherwise arithmetic is in floating point with alpha / 16 as the factor. priors can replace the
    profile's integer priors in floating point.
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

    base = layout.priors if priors is None else priors
    prior = np.broadcast_to(np.asarray(base, dtype), (batch, window * MECHS_PER_ROUND)).copy()
    posterior = prior.copy()

    beats = layout.beats
    beat_count = len(beats)
    period = max(beat_count, depth)
    segment_checks = []
    for beat in beats:
        ids = np.zeros(len(beat.starts), np.int64)
        for k in range(len(beat.starts)):
            ids[k] = np.flatnonzero((layout.check_slot == beat.check_slot[k]) & (layout.check_det == beat.check_det[k]))[0]
        segment_checks.append(ids)

    def mask_decision(flat):
        shaped = flat.reshape(batch, window, MECHS_PER_ROUND)
        for s, tag in enumerate(layout.tags):
            shaped[:, s, profiles[tag.profile].phases[tag.phase].mechanisms:] = 0
        return shaped

    iterations = np.zeros(batch, np.int64)
    converged = np.zeros(batch, bool)
    decision = np.zeros((batch, window * MECHS_PER_ROUND), np.uint8)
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
        pending = {}
        changed = {}
        unsatisfied = np.zeros((leg_iterations, batch), bool)
        last_slot = leg_iterations * period - 1

        for n in range(last_slot + depth + 1):
            # updates land depth slots after their beat was issued
            source = n - depth
            if source in pending:
                index, delta = pending.pop(source)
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
            if beat.index.size == 0:
                continue
            i = n // period
            read = posterior[:, beat.index]
            old = messages[j]
            checks = segment_checks[j]

            v = read - old
            if fixed:
                v = np.clip(v, -limit_m, limit_m)
            sign = (v < 0).astype(np.int64)
            magnitude = np.abs(v)
            minimum = np.minimum.reduceat(magnitude, beat.starts, axis=1)
            at_min = magnitude == minimum[:, beat.segment]
            candidate = np.where(at_min, beat.lane[None, :], 1 << 20)
            first_lane = np.minimum.reduceat(candidate, beat.starts, axis=1)
            is_idx = beat.lane[None, :] == first_lane[:, beat.segment]
            second = np.minimum.reduceat(np.where(is_idx, limit_m, magnitude), beat.starts, axis=1)
            parity = (np.add.reduceat(sign, beat.starts, axis=1) & 1) ^ folded[:, checks]
            chosen = np.where(is_idx, second[:, beat.segment], minimum[:, beat.segment])
            alpha = profiles[layout.tags[beat.slot].profile].alpha
            if fixed:
                size = (alpha * chosen) // 16
            else:
                size = alpha * chosen / 16.0
            negative = ((parity[:, beat.segment] ^ sign) == 1) & (size != 0)
            new = np.where(negative, -size, size)
            new = np.where(enabled[:, checks][:, beat.segment], new, 0)
            messages[j] = new
            pending[n] = (beat.index, new - old)

            hard = (read < 0).astype(np.int64)
            bad = ((np.add.reduceat(hard, beat.starts, axis=1) & 1) != folded[:, checks]) & enabled[:, checks]
            unsatisfied[i] |= np.any(bad, axis=1)

        reported += leg_iterations
        if done.all():
            break

    return Result(iterations, converged, mask_decision(decision), steps)
