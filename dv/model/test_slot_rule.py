import pathlib
import sys
import unittest

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from fbp_model import bp, compiler, synthetic  # noqa: E402
from test_model import MECHS, enables, shared, syndrome_of  # noqa: E402

DEPTH = 17


def scalar_decode(profiles, tags, syndrome, enable, history, width, guaranteed, total):
    """Edge-by-edge reading of the decoding algorithm, kept free of the batch code's shortcuts."""
    limit_m = (1 << (width - 1)) - 1
    limit_q = (1 << (width + 1)) - 1
    window = len(tags)
    counts = [profiles[t.profile].phases[t.phase].mechanisms for t in tags]

    prior = [0] * (window * MECHS)
    for s, tag in enumerate(tags):
        for m in range(counts[s]):
            prior[MECHS * s + m] = int(profiles[tag.profile].phases[tag.phase].priors[m])

    # checks of every beat in window order: [slot, det, active (position, index), folded syndrome, enable].
    # A split check is one entry, listed at its closing beat, whose positions carry the beat they were read at.
    beats = []
    for s, tag in enumerate(tags):
        phase = profiles[tag.profile].phases[tag.phase]
        continued = compiler.continued_flags(phase)
        for b, lanes in enumerate(phase.beats):
            checks = []
            if b and continued[b - 1]:
                checks.append(beats[-1][1].pop())
            for lane_index, lane in enumerate(lanes):
                if lane.first:
                    on = bool(enable[s][lane.det])
                    checks.append([s, lane.det, [], int(syndrome[s][lane.det]) if on else 0, on])
                t = s - lane.back
                if lane.back > tag.since_start or (lane.back > tag.since_swap and not lane.keep):
                    continue
                if t >= 0 and lane.mech >= counts[t]:
                    continue
                if t < 0:
                    checks[-1][3] ^= int(history[t + 6][lane.mech])
                else:
                    checks[-1][2].append(((len(beats), lane_index), MECHS * t + lane.mech))
            beats.append((s, checks))

    legs = [(guaranteed, 0)]
    left = total - guaranteed
    for iterations, gamma in profiles[tags[0].profile].legs:
        if left <= 0 or iterations == 0:
            break
        legs.append((min(iterations, left), gamma))
        left -= legs[-1][0]
    legs[-1] = (legs[-1][0] + max(left, 0), legs[-1][1])

    posterior = list(prior)
    done = 0
    decision = None
    for leg, (count, gamma) in enumerate(legs):
        if leg:
            posterior = [max(-limit_q, min(limit_q, p0 + (gamma * (p - p0)) // 16)) for p, p0 in zip(posterior, prior)]
        period = max(len(beats), DEPTH)
        message = {}
        seen = {}
        landing = {}
        flips = {}
        satisfied = [True] * count
        for n in range(count * period + DEPTH):
            if n - DEPTH in landing:
                moved = False
                for g, delta in landing.pop(n - DEPTH):
                    before = posterior[g] < 0
                    posterior[g] = max(-limit_q, min(limit_q, posterior[g] + delta))
                    moved |= before != (posterior[g] < 0)
                flips[n - DEPTH] = moved
            last = n - DEPTH
            if last >= 0 and last % period == period - 1:
                i = last // period
                quiet = not any(flips.get(k, False) for k in range(i * period - DEPTH + 1, i * period + period))
                decision = [int(p < 0) for p in posterior]
                if satisfied[i] and quiet:
                    return done + i + 1, True, decision
            if n >= count * period or n % period >= len(beats):
                continue
            j = n % period
            i = n // period
            s, checks = beats[j]
            updates = []
            for c, (slot, det, active, folded, on) in enumerate(checks):
                if not active:
                    satisfied[i] &= not (on and folded)
                    continue
                # each part reads at its own beat's slot, one slot apart
                read = [posterior[g] if beat == j else seen[(j - 1, g)] for (beat, _), g in active]
                old = [message.get((key, g), 0) for key, g in active]
                hard = 0
                for p in read:
                    hard ^= int(p < 0)
                if on and hard != folded:
                    satisfied[i] = False
                v = [max(-limit_m, min(limit_m, p - o)) for p, o in zip(read, old)]
                signs = [int(x < 0) for x in v]
                sizes = [abs(x) for x in v]
                min1 = min(sizes)
                idx = min(k for k in range(len(v)) if sizes[k] == min1)
                others = [sizes[k] for k in range(len(v)) if k != idx]
                min2 = min(others) if others else limit_m
                parity = folded
                for x in signs:
                    parity ^= x
                for k, (key, g) in enumerate(active):
                    size = (profiles[tags[slot].profile].alpha * (min2 if k == idx else min1)) // 16
                    new = -size if (parity ^ signs[k]) and size else size
                    if not on:
                        new = 0
                    message[(key, g)] = new
                    if key[0] == j:
                        updates.append((g, new - old[k]))
                    else:
                        landing[n - 1].append((g, new - old[k]))
            # reads of a check that closes in the next beat
            if j + 1 < len(beats):
                for (beat, _), g in (beats[j + 1][1][0][2] if beats[j + 1][1] else []):
                    if beat == j:
                        seen[(j, g)] = posterior[g]
            landing[n] = updates
        done += count
    return done, False, decision


class SlotRuleTest(unittest.TestCase):
    def test_batch_decoder_matches_scalar_reading(self):
        _, model, profiles, _ = shared()
        legs = dict(profiles)
        legs[1] = compiler.Profile(profiles[1].phases, 11, [(3, 9), (2, 4), (0, 0)])
        rng = np.random.default_rng(4)
        cases = [
            ([bp.SlotTag(1, (2 + s) % 6, 7, 7) for s in range(8)], 0.04, 6, 12, 12),
            ([bp.SlotTag(1, (5 + s) % 6, min(s + 1, 7), 7) for s in range(5)], 0.08, 5, 6, 6),
            ([bp.SlotTag(1, s % 6, 7, min(s, 7)) for s in range(8)], 0.3, 8, 4, 9),
            ([bp.SlotTag(1, (1 + s) % 6, 7, 7) for s in range(2)], 0.2, 6, 3, 10),
        ]
        outcomes = set()
        for number, (tags, density, width, guaranteed, total) in enumerate(cases):
            syndrome = (rng.random((len(tags), 96)) < density).astype(np.uint8)
            if number == 0:
                syndrome = syndrome_of(model, tags, [(0, 4), (2, 11)])
            enable = enables(legs, tags)
            enable &= (rng.random(enable.shape) < 0.9).astype(np.uint8)
            history = (rng.random((6, MECHS)) < 0.05).astype(np.uint8) * (number > 0)
            layout = bp.window_layout(legs, tags)
            batch = bp.decode(legs, layout, syndrome[None], enable[None], history[None], width, guaranteed, total)
            iterations, converged, decision = scalar_decode(legs, tags, syndrome, enable, history, width, guaranteed, total)
            self.assertEqual(int(batch.iterations[0]), iterations)
            self.assertEqual(bool(batch.converged[0]), converged)
            self.assertTrue(np.array_equal(batch.decision[0].reshape(-1), np.array(decision, np.uint8)))
            outcomes.add((converged, iterations > guaranteed))
        self.assertIn((True, False), outcomes)
        self.assertIn((False, True), outcomes)

    def test_split_checks_match_scalar_reading(self):
        rng = np.random.default_rng(12)
        counts = [216, 200, 216]
        splits = [{0, 4}, {1}, {2}]
        varied = synthetic.profile(rng, counts, [700, 300, 520], splits, alpha=13, legs=[(3, 9), (2, 4), (0, 0)])
        tied = synthetic.profile(rng, counts, [700, 300, 520], splits, prior=8)
        for profile in (varied, tied):
            for p, phase in enumerate(profile.phases):
                self.assertEqual(synthetic.check_layout(phase, counts, p), [])
            self.assertEqual([phase.continued for phase in profile.phases],
                             [[1, 0, 0, 0, 1, 0], [0, 1, 0], [0, 0, 1, 0, 0]])
        profiles = {0: varied, 1: tied}
        outcomes = set()
        for number in range(32):
            slot = number % 2
            window = [1, 2, 3, 8][number // 2 % 4]
            first = number % 3
            tags = [bp.SlotTag(slot, (first + s) % 3, min(7, s + number % 5), 7) for s in range(window)]
            # errors on the mechanisms next to the splits, so that decisions and ties meet there
            near = [e for e in synthetic.split_edges(profiles[slot], tags) if e[0] < window]
            rate = [0.0, 0.003, 0.01, 0.3][number // 8]
            errors = [(s, m) for s in range(-4, window) for m in range(counts[(first + s) % 3]) if rng.random() < rate]
            if near and number % 4 != 0:
                errors += [near[k] for k in rng.choice(len(near), min(len(near), 2), replace=False)]
            errors = sorted(set(errors))
            syndrome = synthetic.errors_syndrome(profiles, tags, errors)
            history = np.zeros((6, MECHS), np.uint8)
            for s, m in errors:
                if s < 0:
                    history[s + 6, m] ^= 1
            enable = np.zeros((window, 96), np.uint8)
            for s, tag in enumerate(tags):
                dets = len(profiles[slot].phases[tag.phase].detectors)
                enable[s, :dets] = rng.random(dets) < 0.97
            width = 5 + number % 4
            guaranteed = 3 + number % 7
            total = guaranteed + 4 * (number // 2 % 2)
            layout = bp.window_layout(profiles, tags)
            batch = bp.decode(profiles, layout, syndrome[None], enable[None], history[None], width, guaranteed, total)
            iterations, converged, decision = scalar_decode(profiles, tags, syndrome, enable, history, width,
                                                            guaranteed, total)
            self.assertEqual(int(batch.iterations[0]), iterations, f"case {number}")
            self.assertEqual(bool(batch.converged[0]), converged, f"case {number}")
            same = np.array_equal(batch.decision[0].reshape(-1), np.array(decision, np.uint8))
            self.assertTrue(same, f"case {number}")
            outcomes.add((converged, iterations > guaranteed))
        self.assertIn((True, False), outcomes)
        self.assertIn((False, True), outcomes)
    def test_split_check_uses_hard_decisions_not_signs(self):
        for width in (5, 8):
            profile, tags, syndrome, enable, check = synthetic.x3_window(np.random.default_rng(width))
            profiles = {0: profile}
            self.assertEqual(synthetic.check_layout(profile.phases[0], [288], 0), [])
            self.assertEqual(synthetic.x3_iterations(profiles, tags, syndrome, enable, check, width), [3])
            history = np.zeros((6, MECHS), np.uint8)
            layout = bp.window_layout(profiles, tags)
            batch = bp.decode(profiles, layout, syndrome[None], enable[None], history[None], width, 12, 12)
            iterations, converged, decision = scalar_decode(profiles, tags, syndrome, enable, history, width, 12, 12)
            self.assertFalse(batch.converged[0])
            self.assertEqual((int(batch.iterations[0]), bool(batch.converged[0])), (iterations, converged))
            self.assertTrue(np.array_equal(batch.decision[0].reshape(-1), np.array(decision, np.uint8)))


if __name__ == "__main__":
    unittest.main()
