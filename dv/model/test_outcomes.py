import pathlib
import sys
import unittest

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from fbp_model import bp, codes, compiler, detectors, noise, timetable, window  # noqa: E402

MECHS = bp.MECHS_PER_ROUND


def shared():
    if not hasattr(shared, "value"):
        schedule = codes.honeycomb(6, 6)
        model = noise.build_error_model(schedule, 0.0, 0.02)
        profile = compiler.compile_profile(model)
        legs = compiler.Profile(profile.phases, profile.alpha, [(3, 8), (2, 4), (0, 0)])
        profiles = compiler.read_image(compiler.image_words(profile, 0) + compiler.image_words(legs, 1))
        shared.value = (schedule, model, profiles)
    return shared.value


def experiment(slot, rounds, rng, dense=False):
    schedule, model, profiles = shared()
    phases = [k % schedule.period for k in range(rounds)]
    if dense:
        outcomes = (rng.random((rounds, 288)) < 0.5).astype(np.uint8)
        for k, phase in enumerate(phases):
            outcomes[k, schedule.check_count(phase):] = 0
    else:
        outcomes = noise.sample_rounds(model, phases, rng).outcomes
    selection = [(k, slot, phases[k], 0) for k in range(rounds)]
    return detectors.form_rounds(profiles, selection, dict(enumerate(outcomes)), 0)


class OutcomeTest(unittest.TestCase):
    def test_trace_matches_every_budget(self):
        _, _, profiles = shared()
        rng = np.random.default_rng(3)
        rounds = experiment(1, 8, rng, dense=True)
        decoder = window.Decoder(profiles, 6, 4)
        job = window.make_job(0, rounds, 0, 4, False, np.zeros((6, MECHS), np.uint8))
        layout = decoder.layout(job.tags)
        args = (job.syndrome[None], job.enable[None], job.history[None])
        traced = bp.decode(profiles, layout, *args, 6, 4, 14, trace=True)
        self.assertEqual([step[0] for step in traced.steps], list(range(1, 15)))
        for total in range(4, 15):
            alone = bp.decode(profiles, layout, *args, 6, 4, total)
            number, decision, converged = traced.steps[total - 1]
            self.assertEqual(int(alone.iterations[0]), number)
            self.assertEqual(bool(alone.converged[0]), bool(converged[0]))
            self.assertTrue(np.array_equal(alone.decision, decision), f"total {total}")

    def test_choices_stop_at_first_convergence(self):
        _, _, profiles = shared()
        rng = np.random.default_rng(4)
        found = {"early": 0, "late": 0, "never": 0}
        for _ in range(16):
            rounds = experiment(1, 8, rng)
            job = window.make_job(0, rounds, 0, 4, False, np.zeros((6, MECHS), np.uint8))
            decoder = window.Decoder(profiles, 6, 8)
            listed = decoder.choices([job], 16)[0]
            counts = [c[0] for c in listed]
            flags = [c[1] for c in listed]
            self.assertEqual(counts, list(range(counts[0], counts[-1] + 1)))
            self.assertFalse(any(flags[:-1]))
            if flags[-1] and counts[-1] <= 8:
                found["early"] += 1
                self.assertEqual(len(listed), 1)
            elif flags[-1]:
                found["late"] += 1
                self.assertEqual(counts[0], 8)
            else:
                found["never"] += 1
                self.assertEqual(counts, list(range(8, 17)))
        self.assertGreater(found["early"], 0)
        self.assertGreater(found["late"] + found["never"], 0)

    def test_tree_agrees_with_decoding_each_path(self):
        _, _, profiles = shared()
        rng = np.random.default_rng(5)
        decoder = window.Decoder(profiles, 6, 4)
        for slot, dense in ((0, False), (1, False), (1, True)):
            rounds = experiment(slot, 20, rng, dense)
            levels = window.outcome_tree(decoder, rounds, 8, 4, 11)
            _, _, records = window.run_experiment(decoder, rounds, 8, 4)
            self.assertEqual(window.guaranteed_path(levels), records)
            for _ in range(6):
                history = np.zeros((6, MECHS), np.uint8)
                node = 0
                for (position, size, count, final), level in zip(window.job_frames(len(rounds), 8, 4), levels):
                    outcome = level.nodes[node][int(rng.integers(len(level.nodes[node])))]
                    job = window.make_job(0, rounds[position:position + size], position, count, final, history)
                    alone = window.Decoder(profiles, 6, 4, outcome.iterations).run([job])[0]
                    self.assertEqual(alone.iterations, outcome.iterations)
                    self.assertEqual(not alone.converged, outcome.failed)
                    self.assertEqual(window.observables(profiles, job.tags, alone.decision), outcome.observables)
                    history = np.concatenate([history, alone.decision.astype(np.uint8)])[-6:]
                    node = outcome.next


# the charge terms of the scheduling chapter, with the slice beats and pipeline depth of the model
CHAPTER_LOAD = 35
CHAPTER_UNLOAD = 37
CHAPTER_WIND_DOWN = 67
CHAPTER_MARGIN = 8
CHAPTER_FORM = 272
CHAPTER_OVERLAP = 35
CHAPTER_REVOKE = bp.PIPE_DEPTH + CHAPTER_UNLOAD
CHAPTER_LEG_SWITCH = 32
CHAPTER_SLICE_BEATS = 7


def chapter_slots(window):
    return max(CHAPTER_SLICE_BEATS * window, bp.PIPE_DEPTH)


def chapter_charge(window, iterations, extra=0):
    # iterations counts the extras too, and each of the first three extras adds a leg switch
    return CHAPTER_LOAD + iterations * chapter_slots(window) + min(extra, 3) * CHAPTER_LEG_SWITCH + \
        bp.PIPE_DEPTH + CHAPTER_UNLOAD


def chapter_extras(spare, window):
    count = 0
    while chapter_charge(window, count + 1, count + 1) - chapter_charge(window, 0) <= spare:
        count += 1
    return count


class TimetableTest(unittest.TestCase):
    def test_rule_four_refuses_extras_before_a_predicted_job(self):
        jobs = [timetable.TimedJob(1, 100, 8, 4, False), timetable.TimedJob(2, 400, 8, 4, False),
                timetable.TimedJob(0, 3000, 8, 4, False), timetable.TimedJob(1, 3100, 8, 4, False),
                timetable.TimedJob(2, 3400, 8, 4, False)]
        tt = timetable.Timetable(1, weights={0: 63}, periods={0: 750, 1: 750, 2: 750})
        tt.run(jobs)
        self.assertEqual(jobs[2].placed, 3000 + CHAPTER_FORM + tt.latency)
        self.assertEqual(jobs[2].extra, 0)
        tt = timetable.Timetable(1, weights={0: 63}, periods={0: 750, 1: 750, 2: 750}, predict=False)
        jobs = [timetable.TimedJob(j.patch, j.stamp, j.window, j.commit, j.final) for j in jobs]
        tt.run(jobs)
        spare = 2400 - CHAPTER_FORM - tt.latency - chapter_charge(8, 12) - CHAPTER_WIND_DOWN - CHAPTER_MARGIN
        self.assertEqual(jobs[2].extra, min(20, chapter_extras(spare, 8)))

    def test_rule_four_keeps_a_third_patch_on_time(self):
        # the rounds of the top-level test prediction_refuses_extra, patch 0's windows ending 150
        # cycles before patch 1's and 220 before patch 2's
        rounds = [timetable.Round(p, lead + 750 * k, start=k == 0, end=k == 23)
                  for p, lead in ((1, 50), (2, 120), (0, 2900)) for k in range(24)]
        periods = {p: 750 for p in range(3)}
        jobs = timetable.Timetable(1, weights={0: 63}, periods=periods).play(rounds)
        regular = [job for job in jobs if job.patch == 0 and not job.final]
        paired = [job for job in jobs if job.patch == 2 and job.stamp > regular[0].stamp]
        self.assertEqual([job.extra for job in regular], [0] * 4)
        self.assertEqual(len(paired), 4)
        self.assertTrue(all(job.job_end <= job.deadline for job in jobs))
        for job in paired:
            self.assertLess(job.deadline - job.job_end, chapter_slots(8) + CHAPTER_LEG_SWITCH)

        # without rule 4 patch 0 reserves the ITER limit, patch 1 revokes it, and patch 2 is late
        jobs = timetable.Timetable(1, weights={0: 63}, periods=periods, predict=False).play(rounds)
        regular = [job for job in jobs if job.patch == 0 and not job.final]
        paired = [job for job in jobs if job.patch == 2 and job.stamp > regular[0].stamp]
        self.assertEqual([job.extra for job in regular], [20] * 4)
        for job in paired:
            self.assertGreater(job.job_end, job.deadline)
            self.assertGreater(job.record, job.deadline)

    def test_aligned_wave_loads_during_the_unload(self):
        # placements nine cycles apart, and the second wave as the first wave's engines open
        jobs = [timetable.TimedJob(p, 1000, 8, 4, False) for p in range(8)]
        timetable.Timetable(4).run(jobs)
        first = [1000 + CHAPTER_FORM + 7 + 9 * k for k in range(4)]
        self.assertEqual([job.placed for job in jobs[:4]], first)
        self.assertEqual([job.placed for job in jobs[4:]],
                         [placed + chapter_charge(8, 12) - CHAPTER_OVERLAP for placed in first])
        self.assertEqual([job.engine for job in jobs], [0, 1, 2, 3, 0, 1, 2, 3])

    def test_final_job_seen_after_the_extras_revokes(self):
        # the end round comes before the placement, so the final job is predicted and no extras go
        jobs = [timetable.TimedJob(0, 100, 8, 4, False), timetable.TimedJob(1, 250, 8, 8, True)]
        timetable.Timetable(1, weights={0: 63}).run(jobs)
        self.assertEqual(jobs[0].placed, 100 + CHAPTER_FORM + 7)
        self.assertEqual(jobs[0].extra, 0)
        self.assertIsNone(jobs[0].revoked)

        # the end round comes after it, so the final job revokes when it falls urgent
        jobs = [timetable.TimedJob(0, 100, 8, 4, False), timetable.TimedJob(1, 450, 8, 8, True)]
        timetable.Timetable(1, weights={0: 63}).run(jobs)
        placed = 100 + CHAPTER_FORM + 7
        spare = 2400 - CHAPTER_FORM - 7 - chapter_charge(8, 12) - CHAPTER_WIND_DOWN - CHAPTER_MARGIN
        self.assertEqual(jobs[0].placed, placed)
        self.assertEqual(jobs[0].extra, min(20, chapter_extras(spare, 8)))
        urgent = jobs[1].deadline - chapter_charge(8, 12) - CHAPTER_WIND_DOWN - CHAPTER_MARGIN \
            - CHAPTER_REVOKE - CHAPTER_MARGIN
        self.assertEqual(jobs[0].revoked, urgent)
        self.assertEqual(jobs[1].placed, urgent + CHAPTER_REVOKE - CHAPTER_OVERLAP)
        self.assertLessEqual(jobs[1].placed + chapter_charge(8, 12) + CHAPTER_WIND_DOWN, jobs[1].deadline)

    def test_halted_patch_gives_up_its_extras(self):
        def jobs():
            return [timetable.TimedJob(0, 100, 8, 4, False), timetable.TimedJob(1, 300, 8, 4, False)]
        plain = jobs()
        timetable.Timetable(1, maximum=18, weights={0: 63}).run(plain)
        self.assertEqual(plain[0].extra, 6)
        self.assertEqual(plain[1].placed, plain[0].placed + chapter_charge(8, 18, 6) - CHAPTER_OVERLAP)
        # halted in the guaranteed part, the engine is free after the guaranteed charge
        early = jobs()
        timetable.Timetable(1, maximum=18, weights={0: 63}, halts={0: 100 + CHAPTER_FORM + 200}).run(early)
        self.assertEqual(early[0].extra, plain[0].extra)
        self.assertEqual(early[1].placed, early[0].placed + chapter_charge(8, 12) - CHAPTER_OVERLAP)
        # halted after it, the flags are registered a cycle later and the engine opens
        # REVOKE - LOAD_OVERLAP cycles after the revocation
        late_halt = plain[0].placed + chapter_charge(8, 12) + 100
        late = jobs()
        timetable.Timetable(1, maximum=18, weights={0: 63}, halts={0: late_halt}).run(late)
        self.assertEqual(late[0].revoked, late_halt + 1)
        self.assertEqual(late[1].placed, late_halt + 1 + CHAPTER_REVOKE - CHAPTER_OVERLAP)

    def test_full_load_gets_the_pass(self):
        # one job entering every 300 cycles at W = 8: rule 4 leaves 1,200 cycles an engine
        self.assertLessEqual(timetable.charge(8, 12, 0, True) + CHAPTER_MARGIN, 1200)
        self.assertEqual(timetable.osd_credit(8), -(-timetable.osd_cycles(8) // chapter_slots(8)))
        jobs = [timetable.TimedJob(p, 300 * p + 2400 * k, 8, 4, False) for k in range(6) for p in range(8)]
        tt = timetable.Timetable(4, weights={p: timetable.osd_credit(8) for p in range(8)},
                                 periods={p: 600 for p in range(8)}, osd={p: 0 for p in range(8)})
        tt.run(jobs)
        self.assertTrue(all(job.osd and job.extra == 0 for job in jobs))
        self.assertTrue(all(job.revoked is None for job in jobs))
        # one credit short of the pass, each patch's first job gets extras alone
        jobs = [timetable.TimedJob(j.patch, j.stamp, j.window, j.commit, j.final) for j in jobs]
        tt = timetable.Timetable(4, weights={p: timetable.osd_credit(8) - 1 for p in range(8)},
                                 periods={p: 600 for p in range(8)}, osd={p: 0 for p in range(8)})
        tt.run(jobs)
        self.assertFalse(any(job.osd for job in jobs[:8]))
        self.assertTrue(all(job.extra > 0 for job in jobs[1:8]))

    def test_aligned_wave_refuses_the_pass(self):
        # jobs wait in the first wave, so only the last placement of the second wave may get it
        jobs = [timetable.TimedJob(p, 1000, 8, 4, False) for p in range(8)]
        timetable.Timetable(4, weights={p: 32 for p in range(8)}, osd={p: 2 for p in range(8)}).run(jobs)
        self.assertFalse(any(job.osd for job in jobs[:7]))
        self.assertTrue(jobs[7].osd)
        spare = jobs[7].deadline - jobs[7].placed - chapter_charge(8, 12) - CHAPTER_WIND_DOWN - \
            CHAPTER_MARGIN - timetable.osd_cycles(8)
        self.assertEqual(jobs[7].extra, min(2, chapter_extras(spare, 8)))

    def test_engine_pace_counts_its_leg_switches(self):
        # 7 beats a slot at W = 8 is 56 cycles an iteration, and a switch takes 8 + 23 cycles
        legs = [(3, 8), (2, 4), (0, 0)]
        ended = CHAPTER_LOAD + bp.PIPE_DEPTH + CHAPTER_UNLOAD + 12

        jobs = [timetable.TimedJob(0, 100, 8, 4, False)]
        timetable.Timetable(1, maximum=18, weights={0: 63}, beats=7, legs=legs).run(jobs)
        self.assertEqual((jobs[0].extra, jobs[0].iterations), (6, 18))
        self.assertEqual(jobs[0].record, jobs[0].placed + ended + 18 * 56 + 2 * 31)

        jobs = [timetable.TimedJob(0, 100, 8, 4, False, converges=14)]
        timetable.Timetable(1, maximum=18, weights={0: 63}, beats=7, legs=legs).run(jobs)
        self.assertEqual(jobs[0].record, jobs[0].placed + ended + 14 * 56 + 31)

        jobs = [timetable.TimedJob(0, 100, 8, 4, False)]
        timetable.Timetable(1, maximum=18, weights={0: 63}, beats=7).run(jobs)
        self.assertEqual(jobs[0].record, jobs[0].placed + ended + 18 * 56)

        jobs = [timetable.TimedJob(0, 100, 8, 4, False)]
        timetable.Timetable(1, maximum=18, weights={0: 63}, beats=1, legs=legs).run(jobs)
        self.assertEqual(jobs[0].record, jobs[0].placed + ended + 18 * 17 + 2 * 31)

        # revoked 796 cycles into decoding, iteration 13 ends at 12 * 56 + 31 + 56 = 759 and 14 at 815
        placed = 100 + CHAPTER_FORM + 7
        jobs = [timetable.TimedJob(0, 100, 8, 4, False)]
        halt = placed + CHAPTER_LOAD + 795
        timetable.Timetable(1, maximum=18, weights={0: 63}, beats=7, legs=legs, halts={0: halt}).run(jobs)
        self.assertEqual((jobs[0].placed, jobs[0].revoked, jobs[0].iterations), (placed, halt + 1, 13))
        self.assertEqual(jobs[0].record, placed + ended + 13 * 56 + 31)

    def test_joint_revocation(self):
        # two final jobs seen after the extras fall urgent 10 cycles apart, and one decision
        # revokes both engines
        jobs = [timetable.TimedJob(0, 100, 8, 4, False), timetable.TimedJob(1, 120, 8, 4, False),
                timetable.TimedJob(2, 450, 8, 8, True), timetable.TimedJob(3, 460, 8, 8, True)]
        timetable.Timetable(2, maximum=44, weights={0: 32, 1: 32}).run(jobs)
        spare = 2400 - CHAPTER_FORM - 7 - chapter_charge(8, 12) - CHAPTER_WIND_DOWN - CHAPTER_MARGIN
        self.assertEqual([jobs[0].extra, jobs[1].extra], [chapter_extras(spare, 8)] * 2)
        urgent = jobs[2].deadline - chapter_charge(8, 12) - CHAPTER_WIND_DOWN - CHAPTER_MARGIN \
            - CHAPTER_REVOKE - CHAPTER_MARGIN
        self.assertEqual([jobs[0].revoked, jobs[1].revoked], [urgent, urgent])
        self.assertEqual(jobs[2].placed, urgent + CHAPTER_REVOKE - CHAPTER_OVERLAP)
        self.assertEqual(jobs[3].placed, jobs[2].placed + 9)
        for job in jobs[2:]:
            self.assertLessEqual(job.placed + chapter_charge(8, 12) + CHAPTER_WIND_DOWN, job.deadline)


if __name__ == "__main__":
    unittest.main()
