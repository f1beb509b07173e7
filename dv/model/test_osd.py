import pathlib
import sys
import unittest

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from fbp_model import bp, compiler, osd, synthetic, window  # noqa: E402
from test_model import MECHS, bulk_tags, enables, random_errors, shared, syndrome_of  # noqa: E402


def system(posterior, checks, syndrome, enable=None, candidate=None):
    posterior = np.asarray(posterior, np.int64)
    candidate = np.ones(len(posterior), bool) if candidate is None else np.asarray(candidate, bool)
    enable = np.ones(len(checks), np.uint8) if enable is None else np.asarray(enable, np.uint8)
    return osd.System(posterior, candidate, [list(c) for c in checks], np.asarray(syndrome, np.uint8), enable)


def chain(size, syndrome, posterior=None):
    """Checks {i, i + 1} for i below size - 1 and {size - 1}, each with its own syndrome bit."""
    checks = [[i, i + 1] for i in range(size - 1)] + [[size - 1]]
    posterior = np.arange(size) if posterior is None else posterior
    return system(posterior, checks, syndrome)


def chain_solution(syndrome):
    """Back substitution along the chain from its last check."""
    x = np.zeros(len(syndrome), np.uint8)
    x[-1] = syndrome[-1]
    for i in reversed(range(len(syndrome) - 1)):
        x[i] = syndrome[i] ^ x[i + 1]
    return x


def random_system(rng, size, checks, rate=0.3, solvable=True):
    posterior = rng.integers(-6, 7, size)
    candidate = rng.random(size) < 0.9
    edges = [sorted(set(rng.choice(size, rng.integers(1, 6)).tolist())) for _ in range(checks)]
    enable = (rng.random(checks) < 0.9).astype(np.uint8)
    if solvable:
        x = (rng.random(size) < rate) & candidate
        syndrome = [int(np.sum(x[e])) & 1 for e in edges]
    else:
        syndrome = (rng.random(checks) < 0.5).astype(np.uint8)
    return system(posterior, edges, syndrome, enable, candidate)


class HandWorkedTest(unittest.TestCase):
    def test_found(self):
        # ranks 0, 1, 2, 3 are indices 0, 2, 3, 1; rows 1001, 1010 and 0110 pivot at columns 0, 1, 2
        s = system([-3, 5, -1, 2], [[0, 1], [1, 2], [2, 3]], [1, 0, 1])
        result = osd.solve(s)
        self.assertEqual(result.outcome, osd.OSD_FOUND)
        self.assertEqual(result.order.tolist(), [0, 2, 3, 1])
        self.assertEqual(result.rank.tolist(), [0, 3, 1, 2])
        self.assertEqual(result.row_bits, [0b1001, 0b1010, 0b0110])
        self.assertEqual(result.row_syndromes, [1, 0, 1])
        self.assertEqual(result.pivots, [0, 1, 2])
        self.assertEqual(result.columns, 3)
        self.assertEqual(result.last_pivot, 2)
        self.assertEqual(result.decision_rank.tolist(), [1, 0, 1, 0])
        self.assertEqual(result.decision.tolist(), [1, 0, 0, 1])
        self.assertTrue(osd.reproduces(s, result.decision))

    def test_unspanned(self):
        # both rows hold only column 0 and disagree on the syndrome
        result = osd.solve(system([0, 4], [[0], [0]], [1, 0]))
        self.assertEqual(result.outcome, osd.OSD_UNSPANNED)
        self.assertEqual(result.pivots, [0, -1])
        self.assertFalse(result.decision.any())

    def test_unspanned_by_the_candidate_limit(self):
        # {0} and {0, 1} need candidate 1, the higher posterior, as well
        s = system([1, 2], [[0], [0, 1]], [1, 0])
        narrow = osd.solve(s, candidates=1)
        self.assertEqual(narrow.outcome, osd.OSD_UNSPANNED)
        self.assertEqual(narrow.row_bits, [1, 1])
        wide = osd.solve(s, candidates=2)
        self.assertEqual(wide.outcome, osd.OSD_FOUND)
        self.assertEqual(wide.decision.tolist(), [1, 1])

    def test_unreached(self):
        # with M = 2 the check on index 1 reaches no kept candidate
        checks = [[0, 1], [1, 2], [2, 3], [1]]
        s = system([-3, 5, -1, 2], checks, [1, 0, 1, 1])
        self.assertEqual(osd.solve(s, candidates=2).outcome, osd.OSD_UNREACHED)
        # it comes before the row limit
        self.assertEqual(osd.solve(s, candidates=2, rows=1).outcome, osd.OSD_UNREACHED)
        # a syndrome of 0 or a disabled check gives neither a row nor an outcome
        for syndrome, enable in (([1, 0, 1, 0], [1, 1, 1, 1]), ([1, 0, 1, 1], [1, 1, 1, 0])):
            result = osd.solve(system([-3, 5, -1, 2], checks, syndrome, enable), candidates=2)
            self.assertEqual(result.row_checks, [0, 1, 2])
            self.assertNotEqual(result.outcome, osd.OSD_UNREACHED)

    def test_check_without_active_edges_is_unreached(self):
        self.assertEqual(osd.solve(system([1, 2], [[0, 1], []], [0, 1])).outcome, osd.OSD_UNREACHED)
        self.assertEqual(osd.solve(system([1, 2], [[0, 1], []], [0, 0])).outcome, osd.OSD_FOUND)

    def test_rows_over_comes_before_unspanned(self):
        s = system([0, 4], [[0], [0], [1]], [1, 0, 0])
        self.assertEqual(osd.solve(s, rows=3).outcome, osd.OSD_UNSPANNED)
        self.assertEqual(osd.solve(s, rows=2).outcome, osd.OSD_ROWS_OVER)

    def test_edge_parity(self):
        # two edges of one check to the same candidate cancel, but the check still reaches it
        result = osd.solve(system([0, 1], [[0, 0, 1], [0, 0]], [1, 0]))
        self.assertEqual(result.row_bits, [0b10, 0])
        self.assertEqual(result.outcome, osd.OSD_FOUND)
        self.assertEqual(result.decision.tolist(), [0, 1])
        self.assertEqual(osd.solve(system([0, 1], [[0, 0]], [1])).outcome, osd.OSD_UNSPANNED)

    def test_all_zero_syndrome(self):
        s = chain(20, np.zeros(20, np.uint8))
        result = osd.solve(s)
        self.assertEqual(result.outcome, osd.OSD_FOUND)
        self.assertEqual(result.columns, 0)
        self.assertEqual(result.last_pivot, -1)
        self.assertFalse(result.decision.any())
        self.assertEqual(result.rows, 20)


class RankingTest(unittest.TestCase):
    def test_ties_go_to_the_lower_index(self):
        result = osd.solve(system([2, -1, 2, -1, 0], [[0, 1, 2, 3, 4]], [0]))
        self.assertEqual(result.order.tolist(), [1, 3, 4, 0, 2])
        result = osd.solve(system([0] * 6, [[0, 1, 2, 3, 4, 5]], [0]), candidates=3)
        self.assertEqual(result.order.tolist(), [0, 1, 2])
        self.assertEqual(result.rank.tolist(), [0, 1, 2, -1, -1, -1])

    def test_signed_order_and_non_candidates(self):
        candidate = [1, 1, 0, 1, 1]
        result = osd.solve(system([-7, 7, -9, 0, -8], [[0, 1, 3, 4]], [0], candidate=candidate))
        self.assertEqual(result.order.tolist(), [4, 0, 3, 1])
        self.assertEqual(result.rank[2], -1)

    def test_fewer_than_m_candidates(self):
        syndrome = np.array([1, 0, 1, 1, 0], np.uint8)
        result = osd.solve(chain(5, syndrome))
        self.assertEqual(result.kept, 5)
        self.assertEqual(result.outcome, osd.OSD_FOUND)
        self.assertEqual(result.decision.tolist(), chain_solution(syndrome).tolist())

    def test_exactly_m_candidates(self):
        rng = np.random.default_rng(3)
        syndrome = (rng.random(osd.OSD_CANDIDATES) < 0.5).astype(np.uint8)
        result = osd.solve(chain(osd.OSD_CANDIDATES, syndrome))
        self.assertEqual(result.kept, osd.OSD_CANDIDATES)
        self.assertEqual(result.outcome, osd.OSD_FOUND)
        self.assertEqual(result.decision.tolist(), chain_solution(syndrome).tolist())

    def test_m_plus_one_candidates(self):
        # the highest posterior, index M, is dropped: its check alone decides the outcome
        size = osd.OSD_CANDIDATES + 1
        rng = np.random.default_rng(4)
        syndrome = (rng.random(size) < 0.5).astype(np.uint8)
        syndrome[-1] = 0
        result = osd.solve(chain(size, syndrome))
        self.assertEqual(result.kept, osd.OSD_CANDIDATES)
        self.assertEqual(result.rank[size - 1], -1)
        self.assertEqual(result.rows, size - 1)
        self.assertEqual(result.outcome, osd.OSD_FOUND)
        self.assertEqual(result.decision.tolist(), chain_solution(syndrome).tolist())
        syndrome[-1] = 1
        self.assertEqual(osd.solve(chain(size, syndrome)).outcome, osd.OSD_UNREACHED)
        # the same chain ranked the other way round drops index 0 instead
        result = osd.solve(chain(size, syndrome, posterior=-np.arange(size)))
        self.assertEqual(result.rank[0], -1)
        self.assertEqual(result.order[0], size - 1)


class RowLimitTest(unittest.TestCase):
    def rows_system(self, count, seed):
        # count checks over M candidates, consistent with a random decision
        rng = np.random.default_rng(seed)
        x = (rng.random(osd.OSD_CANDIDATES) < 0.2).astype(np.uint8)
        checks = [[j % osd.OSD_CANDIDATES, (7 * j + 3) % osd.OSD_CANDIDATES] for j in range(count)]
        syndrome = [int(x[a] ^ x[b]) if a != b else 0 for a, b in checks]
        return system(rng.permutation(osd.OSD_CANDIDATES), checks, syndrome), x

    def test_exactly_r_rows(self):
        s, _ = self.rows_system(osd.OSD_ROWS, 5)
        result = osd.solve(s)
        self.assertEqual(result.rows, osd.OSD_ROWS)
        self.assertEqual(result.outcome, osd.OSD_FOUND)
        self.assertTrue(osd.reproduces(s, result.decision))

    def test_r_plus_one_rows(self):
        s, _ = self.rows_system(osd.OSD_ROWS + 1, 5)
        result = osd.solve(s)
        self.assertEqual(result.rows, osd.OSD_ROWS + 1)
        self.assertEqual(result.outcome, osd.OSD_ROWS_OVER)
        self.assertFalse(result.decision.any())
        # a disabled check takes no row
        s.enable[5] = 0
        self.assertEqual(osd.solve(s).outcome, osd.OSD_FOUND)


class PivotChoiceTest(unittest.TestCase):
    def test_decision_does_not_depend_on_pivot_or_stop(self):
        rng = np.random.default_rng(9)
        outcomes = set()
        for trial in range(300):
            s = random_system(rng, int(rng.integers(4, 60)), int(rng.integers(2, 50)), solvable=trial % 3 != 0)
            limit = [None, 8, 24][trial % 3]
            first = osd.solve(s, candidates=limit)
            last = osd.solve(s, candidates=limit, pick=lambda k, rows: rows[-1])
            drawn = osd.solve(s, candidates=limit, pick=lambda k, rows: rows[int(rng.integers(len(rows)))],
                              early=False)
            outcomes.add(first.outcome)
            for other in (last, drawn):
                self.assertEqual(other.outcome, first.outcome, f"trial {trial}")
                self.assertEqual(other.decision.tolist(), first.decision.tolist(), f"trial {trial}")
                self.assertEqual(other.last_pivot, first.last_pivot, f"trial {trial}")
            if first.found:
                self.assertTrue(osd.reproduces(s, first.decision), f"trial {trial}")
                # the last pivot the syndrome needs carries a decision of 1
                if first.last_pivot >= 0:
                    self.assertEqual(first.decision_rank[first.last_pivot], 1)
                    self.assertFalse(first.decision_rank[first.last_pivot + 1:].any())
        self.assertEqual(outcomes, {osd.OSD_FOUND, osd.OSD_UNREACHED, osd.OSD_UNSPANNED})

    def test_found_only_within_the_span_of_the_kept_columns(self):
        # exhaustive search over the kept candidates of small systems
        rng = np.random.default_rng(10)
        for trial in range(60):
            s = random_system(rng, 10, int(rng.integers(2, 9)), solvable=trial % 2 == 0)
            result = osd.solve(s, candidates=7)
            kept = result.order
            solutions = []
            for bits in range(1 << len(kept)):
                x = np.zeros(10, np.uint8)
                x[kept] = [(bits >> k) & 1 for k in range(len(kept))]
                if osd.reproduces(s, x):
                    solutions.append(x)
            self.assertEqual(result.found, bool(solutions), f"trial {trial}")
            if result.found:
                self.assertTrue(any(np.array_equal(result.decision, x) for x in solutions))


class ReferenceTest(unittest.TestCase):
    def test_unlimited_pass_matches_the_reference(self):
        rng = np.random.default_rng(14)
        found = 0
        for trial in range(200):
            s = random_system(rng, int(rng.integers(4, 60)), int(rng.integers(2, 50)), solvable=trial % 3 != 0)
            s.posterior = s.posterior + rng.random(len(s.posterior)) * (trial % 2)
            fixed = osd.solve(s, candidates=None, rows=None)
            floating = osd.reference(s)
            self.assertEqual(floating.found, fixed.found, f"trial {trial}")
            if fixed.found:
                found += 1
                self.assertEqual(floating.decision.tolist(), fixed.decision.tolist(), f"trial {trial}")
                self.assertEqual(floating.needed, fixed.last_pivot + 1, f"trial {trial}")
                self.assertTrue(osd.reproduces(s, floating.decision))
        self.assertGreater(found, 50)

    def test_float_decoder_runs_the_reference(self):
        _, model, profiles, _ = shared()
        rng = np.random.default_rng(22)
        decoder = window.Decoder(profiles, 6, 3, fixed=False)
        ran = 0
        for trial in range(8):
            tags = bulk_tags(profiles, 1, 8, trial % 6)
            syndrome = syndrome_of(model, tags, random_errors(model, tags[:6], 0.05, rng))
            job = window.Job(0, 0, 0, 8, 8, True, 0, tags, syndrome, enables(profiles, tags),
                             np.zeros((6, MECHS), np.uint8), True)
            result = decoder.run([job])[0]
            if result.osd is None:
                continue
            ran += 1
            self.assertIsInstance(result.osd, osd.Reference)
            self.assertEqual(result.converged, result.osd.found)
            if result.osd.found:
                self.assertTrue(np.array_equal(result.decision.reshape(-1), result.osd.decision))
        self.assertGreater(ran, 0)


def lane_checks(profiles, tags, syndrome, enable, history):
    """(active window indices, folded syndrome, enable) of every window check, read from the lanes."""
    counts = [profiles[t.profile].phases[t.phase].mechanisms for t in tags]
    checks = {}
    for s, tag in enumerate(tags):
        phase = profiles[tag.profile].phases[tag.phase]
        for lanes in phase.beats:
            for lane in lanes:
                on = int(enable[s][lane.det])
                entry = checks.setdefault((s, lane.det), [[], int(syndrome[s][lane.det]) & on, on])
                t = s - lane.back
                if lane.back > tag.since_start or (lane.back > tag.since_swap and not lane.keep):
                    continue
                if t >= 0 and lane.mech >= counts[t]:
                    continue
                if t < 0:
                    entry[1] ^= int(history[t + 6][lane.mech])
                else:
                    entry[0].append(MECHS * t + lane.mech)
    return checks


class WindowTest(unittest.TestCase):
    def test_window_system_follows_the_lanes(self):
        rng = np.random.default_rng(12)
        counts = [216, 200, 216]
        profile = synthetic.profile(rng, counts, [700, 300, 520], [{0, 4}, {1}, {2}])
        profiles = {0: profile}
        tags = [bp.SlotTag(0, s % 3, min(7, s + 1), 7) for s in range(5)]
        errors = [(s, m) for s in range(-4, 5) for m in range(counts[s % 3]) if rng.random() < 0.02]
        syndrome = synthetic.errors_syndrome(profiles, tags, errors)
        history = np.zeros((6, MECHS), np.uint8)
        for s, m in errors:
            if s < 0:
                history[s + 6, m] ^= 1
        enable = (rng.random((5, 96)) < 0.9).astype(np.uint8)
        layout = bp.window_layout(profiles, tags)
        folded = bp.folded_syndrome(layout, syndrome[None], enable[None], history[None])[0]
        enabled = enable[layout.check_slot, layout.check_det]
        posterior = np.zeros(5 * compiler.SLOT_STRIDE, np.int64)
        s = osd.window_system(profiles, layout, posterior, folded, enabled)
        expected = lane_checks(profiles, tags, syndrome, enable, history)
        self.assertEqual(len(s.checks), len(expected))
        for number, (slot, det) in enumerate(zip(layout.check_slot, layout.check_det)):
            edges, syndrome_bit, on = expected[(int(slot), int(det))]
            self.assertEqual(sorted(s.checks[number]), sorted(edges))
            self.assertEqual(int(s.enable[number]), on)
            if on:
                self.assertEqual(int(s.syndrome[number]), syndrome_bit)
        self.assertEqual(int(s.candidate.sum()), sum(counts[t.phase] for t in tags))

    def test_job_reports_the_pass(self):
        _, model, profiles, _ = shared()
        rng = np.random.default_rng(21)
        decoder = window.Decoder(profiles, 6, 3)
        plain = window.Decoder(profiles, 6, 3)
        jobs = []
        for trial in range(24):
            tags = bulk_tags(profiles, 1, 8, trial % 6)
            errors = random_errors(model, tags[:6], 0.04, rng)
            past = [(s - 6, m) for s, m in random_errors(model, tags[:6], 0.04, rng)]
            history = np.zeros((6, MECHS), np.uint8)
            for s, m in past:
                history[s + 6, m] = 1
            syndrome = syndrome_of(model, tags, errors + past)
            en = enables(profiles, tags)
            en[rng.integers(8), rng.integers(12)] = 0
            jobs.append(window.Job(0, 0, 0, 8, 4, False, 0, tags, syndrome, en, history, True))
        seen = set()
        for job in jobs:
            result = decoder.run([job])[0]
            without = plain.run([window.Job(**{**job.__dict__, "osd": False})])[0]
            self.assertEqual(result.iterations, without.iterations)
            if without.converged:
                self.assertIsNone(result.osd)
                self.assertTrue(np.array_equal(result.decision, without.decision))
                continue
            seen.add(result.osd.outcome)
            if not result.osd.found:
                self.assertFalse(result.converged)
                self.assertTrue(np.array_equal(result.decision, without.decision))
                continue
            self.assertTrue(result.converged)
            self.assertTrue(result.osd_found)

            # the found decision reproduces the folded syndrome, recomputed from the lanes
            full = result.osd.decision.reshape(8, MECHS)
            self.assertTrue(np.array_equal(result.decision, full[:4]))
            for edges, folded, on in lane_checks(profiles, job.tags, job.syndrome, job.enable, job.history).values():
                if on:
                    self.assertEqual(int(full.reshape(-1)[edges].sum()) & 1, folded)
            self.assertEqual(result.osd.kept, osd.OSD_CANDIDATES)
        self.assertIn(osd.OSD_FOUND, seen)
        self.assertTrue(seen - {osd.OSD_FOUND})


if __name__ == "__main__":
    unittest.main()
