import pathlib
import sys
import unittest

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from fbp_model import bp, codes, compiler, detectors, noise, vectors, window  # noqa: E402

MECHS = bp.MECHS_PER_ROUND


def shared():
    if not hasattr(shared, "value"):
        schedule = codes.honeycomb(6, 6)
        model = noise.build_error_model(schedule, 0.0, 0.02)
        profile = compiler.compile_profile(model)
        words = compiler.image_words(profile, 1)
        shared.value = (schedule, model, compiler.read_image(words), words)
    return shared.value


def bulk_tags(profiles, slot, window_rounds, first_phase=0):
    period = len(profiles[slot].phases)
    return [bp.SlotTag(slot, (first_phase + s) % period, 7, 7) for s in range(window_rounds)]


def enables(profiles, tags):
    en = np.zeros((len(tags), 96), np.uint8)
    for s, tag in enumerate(tags):
        en[s, :len(profiles[tag.profile].phases[tag.phase].detectors)] = 1
    return en


def syndrome_of(model, tags, errors):
    """Window syndrome of errors (slot, mech), slots below 0 being the committed history rounds."""
    period = model.schedule.period
    syndrome = np.zeros((len(tags), 96), np.uint8)
    for s, mech in errors:
        phase = (tags[0].phase + s) % period
        for k, d in model.mechanisms[phase][mech].detectors:
            if 0 <= s + k < len(tags):
                syndrome[s + k, d] ^= 1
    return syndrome


def random_errors(model, tags, rate, rng):
    return [(s, m) for s, tag in enumerate(tags) for m in range(model.count(tag.phase)) if rng.random() < rate]


class CompilerTest(unittest.TestCase):
    def test_bank_rule_and_beats(self):
        _, model, profiles, _ = shared()
        for phase in profiles[1].phases:
            self.assertLessEqual(len(phase.beats), compiler.MAX_BEATS)
            for lanes in phase.beats:
                self.assertLessEqual(len(lanes), compiler.LANES)
                banks = [compiler.bank(lane.mech, lane.back) for lane in lanes]
                self.assertEqual(len(banks), len(set(banks)))
                self.assertEqual(lanes[0].first, 1)
                starts = [k for k, lane in enumerate(lanes) if lane.first] + [len(lanes)]
                for a, b in zip(starts, starts[1:]):
                    self.assertLessEqual(b - a, 12)
                    self.assertEqual(len({lane.det for lane in lanes[a:b]}), 1)

    def test_every_edge_placed_once(self):
        _, model, profiles, _ = shared()
        for p, phase in enumerate(profiles[1].phases):
            placed = sorted((lane.det, lane.back, lane.mech) for lanes in phase.beats for lane in lanes)
            expected = sorted((d, back, mech) for d, edges in enumerate(model.edges(p)) for back, mech in edges)
            self.assertEqual(placed, expected)

    def test_image_round_trip(self):
        _, _, profiles, words = shared()
        again = compiler.image_words(profiles[1], 1)
        self.assertEqual(sorted(words), sorted(again))
        for address, _ in words:
            self.assertEqual(address & 7, 0)
            self.assertEqual((address >> 20) & 3, 1)
            table = (address >> 14) & 7
            self.assertLess((address >> 3) & 0x7FF, compiler.TABLE_WORDS[table])


class PosteriorLayoutTest(unittest.TestCase):
    def test_banks_follow_the_bank_rule(self):
        for slot in range(8):
            base = bp.posterior_address(slot, 0)[0]
            for back in (0, 1, 3, 4):
                if back > slot:
                    continue
                for mech in range(MECHS):
                    bank, _ = bp.posterior_address(slot - back, mech)
                    self.assertEqual((bank - base) % 160, compiler.bank(mech, back))
        self.assertEqual(bp.posterior_address(7, MECHS - 1), ((7 * 289 + 287) % 160, 14))


class NoiseTest(unittest.TestCase):
    def test_frame_simulation_matches_error_model(self):
        schedule, model, profiles, _ = shared()
        rng = np.random.default_rng(3)
        noisy = noise.build_error_model(schedule, 0.01, 0.02)
        rounds = 24
        phases = [r % schedule.period for r in range(rounds)]
        sample = noise.sample_rounds(noisy, phases, rng)
        selection = [(r, 1, phases[r], 0) for r in range(rounds)]
        formed = detectors.form_rounds(profiles, selection, dict(enumerate(sample.outcomes)), 0)
        expected = np.zeros((rounds, 96), np.uint8)
        for r in range(rounds):
            for mech in np.flatnonzero(sample.mechanisms[r]):
                for k, d in noisy.mechanisms[phases[r]][mech].detectors:
                    if r + k < rounds:
                        expected[r + k, d] ^= 1
        for r in range(rounds):
            on = formed[r].enables.astype(bool)
            self.assertTrue(np.array_equal(formed[r].detectors[on], expected[r][on]), f"round {r}")
        self.assertGreater(sample.mechanisms.sum(), 0)

    def test_start_boundary(self):
        schedule, _, profiles, _ = shared()
        outcomes = {r: np.ones(288, np.uint8) for r in range(10, 20)}
        formed = detectors.form_rounds(profiles, [(r, 1, r % schedule.period, 10) for r in range(10, 20)], outcomes, 10)
        self.assertEqual([int(f.enables.sum() > 0) for f in formed][:6], [0, 0, 0, 0, 1, 1])
        self.assertEqual([f.since_start for f in formed][:9], [0, 1, 2, 3, 4, 5, 6, 7, 7])


class DecoderTest(unittest.TestCase):
    def decode(self, syndrome, history=None, fixed=True, total=None, msg_width=6, tags=None, guaranteed=12):
        _, _, profiles, _ = shared()
        tags = tags or bulk_tags(profiles, 1, syndrome.shape[0])
        layout = bp.window_layout(profiles, tags)
        history = np.zeros((6, MECHS), np.uint8) if history is None else history
        result = bp.decode(profiles, layout, syndrome[None], enables(profiles, tags)[None], history[None],
                           msg_width, guaranteed, total, fixed)
        return layout, result

    def test_zero_syndrome(self):
        layout, result = self.decode(np.zeros((8, 96), np.uint8))
        self.assertEqual(int(result.iterations[0]), 1)
        self.assertTrue(result.converged[0])
        self.assertFalse(result.decision.any())

    def test_converged_decisions_reproduce_folded_syndrome(self):
        _, model, profiles, _ = shared()
        rng = np.random.default_rng(7)
        converged = 0
        for trial in range(12):
            tags = bulk_tags(profiles, 1, 8, trial % 6)
            errors = random_errors(model, tags[:6], 0.01, rng)
            past = [(s - 6, m) for s, m in random_errors(model, tags[:6], 0.02, rng)]
            history = np.zeros((6, MECHS), np.uint8)
            for s, m in past:
                history[s + 6, m] = 1
            syndrome = syndrome_of(model, tags, errors + past)
            layout, result = self.decode(syndrome, history, tags=tags)
            if not result.converged[0]:
                continue
            converged += 1
            folded = bp.folded_syndrome(layout, syndrome[None], enables(profiles, tags)[None], history[None])[0]
            decision = result.decision[0]
            parity = np.zeros_like(folded)
            for beat in layout.beats:
                for index, check in zip(beat.index, beat.owner):
                    slot, mech = divmod(int(index), compiler.SLOT_STRIDE)
                    parity[check] ^= int(decision[slot, mech])
            enabled = enables(profiles, tags)[layout.check_slot, layout.check_det].astype(bool)
            self.assertTrue(np.array_equal(parity[enabled], folded[enabled]))
        self.assertGreater(converged, 3)

    def test_fixed_and_float_agree_on_easy_windows(self):
        _, model, profiles, _ = shared()
        rng = np.random.default_rng(11)
        for trial in range(6):
            tags = bulk_tags(profiles, 1, 6, trial)
            errors = random_errors(model, tags[:3], 0.01, rng)[:2]
            syndrome = syndrome_of(model, tags, errors)
            _, fixed = self.decode(syndrome, tags=tags)
            _, real = self.decode(syndrome, tags=tags, fixed=False)
            self.assertTrue(fixed.converged[0] and real.converged[0])
            self.assertTrue(np.array_equal(fixed.decision, real.decision))
            truth = np.zeros_like(fixed.decision[0])
            for s, m in errors:
                truth[s, m] = 1
            self.assertTrue(np.array_equal(fixed.decision[0], truth))

    def test_single_edge_tie_and_idle_slots(self):
        _, model, profiles, _ = shared()
        tags = bulk_tags(profiles, 1, 2)
        syndrome = syndrome_of(model, tags, [(0, 3)])
        _, result = self.decode(syndrome, tags=tags)
        self.assertIn(int(result.iterations[0]), range(1, 13))

    def test_restart_legs_follow_guaranteed_iterations(self):
        self.assertEqual(bp.leg_plan([(4, 8), (0, 0), (0, 0)], 12, 20), [(12, 0), (8, 8)])
        self.assertEqual(bp.leg_plan([(4, 8), (3, 2), (2, 1)], 12, 32), [(12, 0), (4, 8), (3, 2), (13, 1)])
        self.assertEqual(bp.leg_plan([(0, 0), (5, 5), (0, 0)], 12, 15), [(15, 0)])

    def test_restart_from_priors_repeats_first_iteration(self):
        _, _, profiles, _ = shared()
        restarted = dict(profiles)
        restarted[1] = compiler.Profile(profiles[1].phases, profiles[1].alpha, [(5, 0), (0, 0), (0, 0)])
        rng = np.random.default_rng(9)
        syndrome = (rng.random((8, 96)) < 0.3).astype(np.uint8)
        tags = bulk_tags(restarted, 1, 8)
        layout = bp.window_layout(restarted, tags)
        args = (syndrome[None], enables(restarted, tags)[None], np.zeros((1, 6, MECHS), np.uint8))
        first = bp.decode(restarted, layout, *args, 6, 1, 1)
        leg = bp.decode(restarted, layout, *args, 6, 12, 13)
        self.assertEqual(int(leg.iterations[0]), 13)
        self.assertFalse(leg.converged[0])
        self.assertTrue(np.array_equal(first.decision, leg.decision))

    def test_dense_syndrome_saturates_without_converging(self):
        rng = np.random.default_rng(5)
        syndrome = (rng.random((8, 96)) < 0.5).astype(np.uint8)
        for width in (5, 8):
            _, result = self.decode(syndrome, msg_width=width)
            self.assertFalse(result.converged[0])
            self.assertEqual(int(result.iterations[0]), 12)

    def test_accuracy_against_float(self):
        schedule, model, profiles, _ = shared()
        rng = np.random.default_rng(2)
        failures = {True: 0, False: 0}
        trials = 24
        for fixed in (True, False):
            rng = np.random.default_rng(2)
            decoder = window.Decoder(profiles, 6, 12, fixed=fixed)
            for trial in range(trials):
                rounds = 16
                phases = [r % schedule.period for r in range(rounds)]
                sample = noise.sample_rounds(model, phases, rng)
                formed = detectors.form_rounds(profiles, [(r, 1, phases[r], 0) for r in range(rounds)],
                                               dict(enumerate(sample.outcomes)), 0)
                _, _, records = window.run_experiment(decoder, formed, 8, 4)
                truth = 0
                for r in range(rounds):
                    for mech in np.flatnonzero(sample.mechanisms[r]):
                        truth ^= model.mechanisms[phases[r]][mech].observables
                decoded = 0
                for record in records:
                    decoded ^= record.observables
                failures[fixed] += int(decoded != truth)
        self.assertLessEqual(failures[True], failures[False] + max(2, failures[False] // 2))


class VectorFileTest(unittest.TestCase):
    def test_engine_case_files(self):
        import tempfile
        schedule, model, profiles, words = shared()
        rng = np.random.default_rng(8)
        rounds = 13
        phases = [r % schedule.period for r in range(rounds)]
        sample = noise.sample_rounds(model, phases, rng)
        formed = detectors.form_rounds(profiles, [(65530 + r, 1, phases[r], 65530) for r in range(rounds)],
                                       {65530 + r: sample.outcomes[r] for r in range(rounds)}, 65530)
        jobs, results, _ = window.run_experiment(window.Decoder(profiles), formed, 6, 4)
        with tempfile.TemporaryDirectory() as folder:
            case = pathlib.Path(folder) / "case"
            vectors.write_engine_case(case, "test", {"jobs": len(jobs)}, words, results)
            job_lines = [line.split() for line in (case / "jobs.txt").read_text().splitlines() if not line.startswith("#")]
            result_lines = [line.split() for line in (case / "results.txt").read_text().splitlines() if not line.startswith("#")]
        windows = [j.window for j in jobs]
        self.assertEqual(windows, [6, 6, 5])
        self.assertEqual(len(job_lines), sum(2 + 2 * -(-96 * w // 128) + 14 for w in windows))
        self.assertEqual(sum(int(last) for last, _ in job_lines), len(jobs))
        self.assertEqual(len(result_lines), sum(1 + -(-288 * j.commit // 128) for j in jobs))
        self.assertEqual(sum(int(fields[0]) for fields in result_lines), len(jobs))
        self.assertEqual(int(job_lines[0][1], 16) >> 12 & 0xFFFF, 65530)


class PacketTest(unittest.TestCase):
    def test_job_header_fields(self):
        tags = [bp.SlotTag(2, 5, 3, 1)] * 3
        job = window.Job(7, 0xA5, 0xFFFE, 3, 2, True, 0x1234, tags, np.zeros((3, 96), np.uint8),
                         np.zeros((3, 96), np.uint8), np.zeros((6, MECHS), np.uint8))
        flits = vectors.job_flits(job)
        self.assertEqual(len(flits), 2 + 2 * 3 + 14)
        header = flits[0]
        self.assertEqual(header & 0xF, 7)
        self.assertEqual((header >> 4) & 0xFF, 0xA5)
        self.assertEqual((header >> 12) & 0xFFFF, 0xFFFE)
        self.assertEqual((header >> 28) & 0xF, 3)
        self.assertEqual((header >> 32) & 0xF, 2)
        self.assertEqual((header >> 36) & 1, 1)
        self.assertEqual((header >> 37) & 0xFFFF, 0x1234)
        self.assertEqual(header >> 53, 0)
        self.assertEqual(flits[1] & 0x7FF, (2 << 9) | (5 << 6) | (3 << 3) | 1)
        self.assertEqual(flits[1] >> 33, 0)

    def test_job_length_at_full_window(self):
        job = window.Job(0, 0, 0, 8, 4, False, 0, [bp.SlotTag(0, 0, 7, 7)] * 8, np.ones((8, 96), np.uint8),
                         np.ones((8, 96), np.uint8), np.ones((6, MECHS), np.uint8))
        flits = vectors.job_flits(job)
        self.assertEqual(len(flits), 28)
        self.assertEqual(flits[2], (1 << 128) - 1)
        self.assertEqual(flits[-1], (1 << (6 * 288 - 13 * 128)) - 1)

    def test_result_header_fields(self):
        job = window.Job(3, 9, 100, 8, 8, True, 0xBEEF, [bp.SlotTag(1, 4, 7, 7)] * 8, None, None, None)
        decision = np.zeros((8, MECHS), np.uint8)
        decision[7, 287] = 1
        flits = vectors.result_flits(window.JobResult(job, 17, True, decision))
        self.assertEqual(len(flits), 19)
        header, mask = flits[0]
        self.assertEqual((header >> 28) & 0xF, 8)
        self.assertEqual((header >> 32) & 1, 1)
        self.assertEqual((header >> 33) & 0x3F, 17)
        self.assertEqual((header >> 39) & 1, 1)
        self.assertEqual((header >> 43) & 0xFFFF, 0xBEEF)
        self.assertEqual((header >> (64 + 35)) & 0x1F, (1 << 3) | 4)
        self.assertEqual(mask, 3 << 41)
        self.assertEqual(flits[-1][0], 1 << (8 * 288 - 1 - 17 * 128))
        self.assertEqual((header >> 40) & 1, 0)
        revoked = vectors.result_flits(window.JobResult(job, 4, False, decision, revoked=True))[0][0]
        self.assertEqual(revoked ^ header, (1 << 40) | ((4 ^ 17) << 33) | (1 << 39))


if __name__ == "__main__":
    unittest.main()
