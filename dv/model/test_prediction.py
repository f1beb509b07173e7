import pathlib
import sys
import unittest

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from fbp_model import timetable  # noqa: E402
from test_outcomes import (CHAPTER_FORM, CHAPTER_LOAD, CHAPTER_MARGIN, CHAPTER_OVERLAP,  # noqa: E402
                           CHAPTER_REVOKE, CHAPTER_UNLOAD, CHAPTER_WIND_DOWN, chapter_charge,
                           chapter_extras, chapter_slots)

REPORT_WEIGHTS = [63, 63, 63, 63, 53, 63, 62, 48]
OLD_RULE = dict(predict_starts=False, keep_passed=False, revoke_own_extras=False)


def first_window(weights, offsets, **options):
    # rounds 0 to 8 of every patch, 600 cycles apart, so each experiment ends one round after its
    # first window
    rounds = [timetable.Round(p, 1000 + 600 * r + offsets[p], r == 0, r == 8)
              for p in range(8) for r in range(9)]
    table = timetable.Timetable(4, weights=dict(enumerate(weights)), **options)
    return table.play(rounds)


def latency(job):
    return job.job_end - job.stamp


def random_load(seed):
    # half of the weights 63, each window aligned with the patch before or 75 cycles after it
    rng = np.random.default_rng(seed)
    weights = [int(w) for w in rng.integers(0, 63, 8)]
    for p in rng.permutation(8)[:4]:
        weights[p] = 63
    offsets = [0] + [int(o) for o in np.cumsum(75 * rng.integers(0, 2, 7))]
    return weights, offsets


def continuous_load(seed, aligned):
    # 40 rounds a patch at 600 cycles in back-to-back experiments of 4 to 24 rounds, so every job
    # commits four rounds or more, with half of the weights 63 and windows on a 75-cycle grid or
    # anywhere in the period
    rng = np.random.default_rng(seed)
    weights = {p: int(rng.choice([63, int(rng.integers(0, 64))])) for p in range(8)}
    rounds = []
    for p in range(8):
        stamp = 1000 + (75 * int(rng.integers(0, 8)) if aligned else int(rng.integers(0, 600)))
        left = 40
        while left > 0:
            length = int(rng.integers(4, 25))
            for r in range(length):
                rounds.append(timetable.Round(p, stamp, r == 0, r == length - 1))
                stamp += 600
            left -= length
    return weights, rounds


class FirstJobTest(unittest.TestCase):
    def test_experiment_jobs_follow_the_window_manager(self):
        rounds = [timetable.Round(0, 600 * r, r == 0, r == 8) for r in range(9)]
        jobs = timetable.experiment_jobs(rounds, 8, 4)
        self.assertEqual([(j.stamp, j.window, j.commit, j.final) for j in jobs],
                         [(4200, 8, 4, False), (4800, 5, 5, True)])
        # an experiment of exactly W rounds is one final job, and rounds outside one are dropped
        rounds = [timetable.Round(0, 0)] + [timetable.Round(0, 600 * r, r == 1, r == 8) for r in range(1, 9)]
        jobs = timetable.experiment_jobs(rounds, 8, 4)
        self.assertEqual([(j.stamp, j.window, j.commit, j.final) for j in jobs], [(4800, 8, 8, True)])

    def test_report_load_meets_every_deadline(self):
        offsets = [75 * p for p in range(8)]
        stamp = 1000 + 7 * 600

        # without first-job predictions the first wave takes its extras and the second revokes
        old = first_window(REPORT_WEIGHTS, offsets, **OLD_RULE)
        first = [job for job in old if not job.final]
        spare = 2400 - CHAPTER_FORM - 7 - chapter_charge(8, 12) - CHAPTER_WIND_DOWN - CHAPTER_MARGIN
        self.assertEqual([job.placed for job in first[:4]], [stamp + 75 * p + CHAPTER_FORM + 7 for p in range(4)])
        self.assertEqual([job.extra for job in first[:4]], [min(20, chapter_extras(spare, 8))] * 4)
        urgent = [job.deadline - chapter_charge(8, 12) - CHAPTER_WIND_DOWN - CHAPTER_MARGIN - CHAPTER_REVOKE -
                  CHAPTER_MARGIN for job in first[4:]]
        self.assertEqual(sorted(job.revoked for job in first[:4]), urgent)
        self.assertEqual([job.placed for job in first[4:]],
                         [cycle + CHAPTER_REVOKE - CHAPTER_OVERLAP for cycle in urgent])
        final = next(job for job in old if job.final and job.patch == 0)
        self.assertGreater(latency(final), 2400)

        new = first_window(REPORT_WEIGHTS, offsets)
        self.assertTrue(all(job.revoked is None for job in new))
        self.assertLessEqual(max(latency(job) for job in new), 2400)

    def test_weight_63_meets_every_deadline(self):
        for spacing in (0, 75):
            jobs = first_window([63] * 8, [spacing * p for p in range(8)])
            self.assertLessEqual(max(latency(job) for job in jobs), 2400, f"spacing {spacing}")
            self.assertTrue(all(job.revoked is None for job in jobs))
        old = first_window([63] * 8, [75 * p for p in range(8)], **OLD_RULE)
        self.assertGreater(max(latency(job) for job in old), 2400)

    def test_random_first_windows_meet_every_deadline(self):
        late = 0
        for seed in range(1, 9):
            weights, offsets = random_load(seed)
            jobs = first_window(weights, offsets)
            self.assertLessEqual(max(latency(job) for job in jobs), 2400, f"seed {seed}")
            old = first_window(weights, offsets, **OLD_RULE)
            late += max(latency(job) for job in old) > 2400
        self.assertGreaterEqual(late, 4)

    def test_start_round_predicts_the_first_job(self):
        rounds = [timetable.Round(0, 1000 + 600 * r, r == 0, r == 8) for r in range(9)]
        table = timetable.Timetable(1, windows={0: 5})
        table.play(rounds)
        seen = 1000 + timetable.END_LIVE + table.latency
        self.assertEqual(table.made[0], (seen, 0, 1000 + 4 * 600 + CHAPTER_FORM, "first"))

        # P_PERIOD zero, or (W - 1) P at the stamp limit, makes no first-job prediction
        for period, made in ((0, False), (8123, True), (8124, False)):
            table = timetable.Timetable(1, periods={0: period}, windows={0: 5})
            table.play(rounds)
            self.assertEqual(any(kind == "first" for _, _, _, kind in table.made), made, f"period {period}")

        # a round with start and end is predicted as a final job only
        table = timetable.Timetable(1)
        table.play([timetable.Round(0, 1000, True, True)])
        self.assertEqual([kind for _, _, _, kind in table.made], ["final"])

    def test_late_round_pins_its_prediction(self):
        # patch 0's round 11 is 300 cycles late, and patch 1's job is placed 257 cycles after
        # patch 0's prediction
        rounds = [timetable.Round(0, 600 * r + (300 if r == 11 else 0), r == 0, r == 15) for r in range(16)]
        rounds += [timetable.Round(1, 2650 + 600 * r, r == 0, r == 11) for r in range(12)]
        predicted = 4200 + 4 * 600 + CHAPTER_FORM

        table = timetable.Timetable(1, weights={0: 63, 1: 63})
        jobs = table.play(rounds)
        late, other = jobs[1], jobs[3]
        self.assertIn((jobs[0].placed, 0, predicted, "regular"), table.made)
        self.assertEqual(other.placed, other.stamp + CHAPTER_FORM + 7)
        self.assertGreater(other.placed, predicted)
        self.assertEqual(other.extra, 0)
        self.assertIsNone(other.revoked)
        self.assertEqual(late.placed, other.placed + chapter_charge(8, 12) - CHAPTER_OVERLAP)
        self.assertLessEqual(latency(late), 2400)

        # once the prediction passes, the old rule drops it and the late job must revoke
        jobs = timetable.Timetable(1, weights={0: 63, 1: 63}, **OLD_RULE).play(rounds)
        self.assertGreater(jobs[3].extra, 0)
        self.assertIsNotNone(jobs[3].revoked)

        # with a second engine free for the late job the placement keeps its extras
        jobs = timetable.Timetable(2, weights={0: 63, 1: 63}).play(rounds)
        self.assertEqual(jobs[3].extra, 20)
        self.assertEqual(jobs[1].placed, jobs[1].stamp + CHAPTER_FORM + 7)

    def test_start_round_while_ending(self):
        # the final job waits for the engine behind patch 1's job, placed just before it enters,
        # while the next experiment starts
        def rounds(start, length=9):
            first = [timetable.Round(0, 600 * r, r == 0, r == 8) for r in range(9)]
            other = [timetable.Round(1, 828 + 600 * r, r == 0, r == 7) for r in range(8)]
            return first + other + [timetable.Round(0, start + 600 * r, r == 0, r == length - 1)
                                    for r in range(length)]

        table = timetable.Timetable(1, weights={0: 63})
        jobs = table.play(rounds(5400))
        final = jobs[1]
        self.assertTrue(final.final)
        self.assertGreater(final.placed, 5400 + timetable.END_LIVE + table.latency)
        firsts = [entry for entry in table.made if entry[1] == 0 and entry[3] == "first"]
        self.assertEqual(firsts[1], (final.placed, 0, 5400 + 7 * 600 + CHAPTER_FORM, "first"))
        ending = [entry for entry in table.made if entry[1] == 0 and 4800 < entry[0] < final.placed]
        self.assertEqual([entry[3] for entry in ending], ["final"])

        # with a short period the first job is predicted at the final job's E_p
        table = timetable.Timetable(1, weights={0: 63}, periods={0: 100})
        jobs = table.play(rounds(5400))
        self.assertIn((jobs[1].placed, 0, jobs[1].job_end, "first"), table.made)

        # a start after the final placement predicts at once
        table = timetable.Timetable(1, weights={0: 63})
        jobs = table.play(rounds(7200))
        self.assertLess(jobs[1].placed, 7200)
        self.assertIn((7200 + timetable.END_LIVE + table.latency, 0, 7200 + 7 * 600 + CHAPTER_FORM, "first"),
                      table.made)

        # an experiment that also ends while the patch is ending has its final job predicted
        # from the final placement before it
        for length in (1, 2):
            table = timetable.Timetable(1, weights={0: 63})
            jobs = table.play(rounds(5400, length))
            end = 5400 + 600 * (length - 1)
            self.assertGreater(jobs[1].placed, end + timetable.END_LIVE + table.latency)
            reserved = jobs[1].placed + chapter_charge(5, 12 + jobs[1].extra, jobs[1].extra)
            self.assertIn((jobs[1].placed, 0, max(end + CHAPTER_FORM, reserved + CHAPTER_WIND_DOWN), "final"),
                          table.made)
            self.assertEqual(jobs[2].entry, jobs[1].job_end)
            self.assertLessEqual(latency(jobs[2]), 2400)
            # the patch stays ending, so the kept end round cuts the extras of the final job before
            # it in the first settled cycle
            self.assertGreater(jobs[1].extra, 0)
            self.assertEqual(jobs[1].revoked, jobs[1].placed + timetable.SETTLE + 1)
            self.assertLess(jobs[1].job_end, reserved + CHAPTER_WIND_DOWN)

    def test_final_job_after_its_own_extras(self):
        # patch 4 reserves extras on its first window before its end round comes, so its final
        # job enters at its own E_p, just after four other patches' first windows took every
        # engine with guaranteed work that has nothing to revoke
        rounds = [timetable.Round(4, 600 * r, r == 0, r == 8) for r in range(9)]
        for k in range(4):
            rounds += [timetable.Round(k, 1993 + 9 * k + 600 * r, r == 0, r == 15) for r in range(16)]
        jobs = timetable.Timetable(4, weights={4: 20}).play(rounds)
        first, final = [job for job in jobs if job.patch == 4]
        self.assertEqual(first.extra, 20)
        self.assertEqual(final.entry, first.job_end)
        self.assertLessEqual(latency(final), 2400)

        # the end round's revocation is flagged a cycle after the round leaves the ingress and
        # cuts the reservation to the guaranteed part
        revoked = 4800 + 5 + 1
        guaranteed_end = first.placed + CHAPTER_LOAD + 12 * chapter_slots(8) + timetable.PIPE_DEPTH
        self.assertEqual(first.revoked, revoked)
        self.assertEqual(first.job_end, max(revoked + CHAPTER_REVOKE, guaranteed_end + CHAPTER_UNLOAD) +
                         CHAPTER_WIND_DOWN)
        self.assertEqual(first.iterations, 12)

        # without it the final job enters at the uncut job end and is late
        jobs = timetable.Timetable(4, weights={4: 20}, revoke_own_extras=False).play(rounds)
        first, final = [job for job in jobs if job.patch == 4]
        self.assertIsNone(first.revoked)
        self.assertEqual(final.entry, first.job_end)
        self.assertGreater(latency(final), 2400)

    def test_end_round_cuts_own_extras_to_its_final_job(self):
        # one window of four rounds with extras, then an end round at a chosen stamp
        def first(end, weight=20, osd=None):
            rounds = [timetable.Round(0, 600 * r, r == 0) for r in range(4)] + [timetable.Round(0, end, end=True)]
            table = timetable.Timetable(1, weights={0: weight}, osd=osd or {}, windows={0: 4}, commits={0: 2})
            return table.play(rounds)

        kept = first(100000)[0]
        self.assertEqual(kept.extra, 20)
        self.assertIsNone(kept.revoked)
        guaranteed_end = kept.placed + CHAPTER_LOAD + 12 * chapter_slots(4) + timetable.PIPE_DEPTH

        # in the guaranteed part the cut keeps it, later the cut is REVOKE after the decision
        for end in (2400, 2700):
            cut, final = first(end)
            self.assertEqual(cut.revoked, end + 5 + 1)
            self.assertEqual(cut.job_end, max(end + 6 + CHAPTER_REVOKE, guaranteed_end + CHAPTER_UNLOAD) +
                             CHAPTER_WIND_DOWN, f"end {end}")
            self.assertEqual(final.entry, max(cut.job_end, end + CHAPTER_FORM))

        # a job end that the final job waits for anyway is kept
        last = kept.job_end - CHAPTER_FORM
        self.assertIsNone(first(last)[0].revoked)
        self.assertEqual(first(last - 1)[0].revoked, last - 1 + 6)

        # a reserved pass alone is cut the same way
        self.assertTrue(first(100000, timetable.osd_credit(4), {0: 0})[0].osd)
        cut = first(2400, timetable.osd_credit(4), {0: 0})[0]
        self.assertEqual((cut.extra, cut.osd, cut.revoked), (0, True, 2406))
        self.assertEqual(cut.job_end, guaranteed_end + CHAPTER_UNLOAD + CHAPTER_WIND_DOWN)

    def test_continuous_load_meets_every_deadline(self):
        # seeds of the stress runs whose final jobs were late before the end round cut its own
        # patch's extras
        for seed, aligned in ((29, True), (60, True), (37, False), (138, False)):
            weights, rounds = continuous_load(seed, aligned)
            jobs = timetable.Timetable(4, weights=weights).play(rounds)
            self.assertLessEqual(max(latency(job) for job in jobs), 2400, f"seed {seed}")
            jobs = timetable.Timetable(4, weights=weights, revoke_own_extras=False).play(rounds)
            self.assertGreater(max(latency(job) for job in jobs), 2400, f"seed {seed}")

    def test_continuous_load_after_a_long_wait(self):
        # the last regular job is placed after its own end round is seen, so without the limit of
        # its own final job it takes extras up to its deadline and the end round's revocation
        # takes them back, and without either the final job enters late and finds every engine
        # with guaranteed work
        for seed, aligned in ((604, True), (253, False), (234, True), (360, True), (360, False)):
            weights, rounds = continuous_load(seed, aligned)
            jobs = timetable.Timetable(4, weights=weights).play(rounds)
            self.assertLessEqual(max(latency(job) for job in jobs), 2400, f"seed {seed}")
            revoked = sum(job.revoked is not None for job in jobs)
            jobs = timetable.Timetable(4, weights=weights, revoke_own_extras=False).play(rounds)
            self.assertLessEqual(max(latency(job) for job in jobs), 2400, f"seed {seed}")
            jobs = timetable.Timetable(4, weights=weights, limit_to_own_end=False).play(rounds)
            self.assertLessEqual(max(latency(job) for job in jobs), 2400, f"seed {seed}")
            self.assertGreater(sum(job.revoked is not None for job in jobs), revoked, f"seed {seed}")
            jobs = timetable.Timetable(4, weights=weights, limit_to_own_end=False,
                                       revoke_own_extras=False).play(rounds)
            self.assertGreater(max(latency(job) for job in jobs), 2400, f"seed {seed}")

    def test_regular_job_leaves_its_final_job_free(self):
        # a window of two rounds at G = 2 placed at 1,279, after its own end round is seen, so
        # one extra fits exactly when the end round comes 25 cycles before the placement
        def placed(before, **options):
            jobs = [timetable.TimedJob(0, 1000, 2, 1, False), timetable.TimedJob(0, 1279 - before, 2, 2, True)]
            timetable.Timetable(1, guaranteed=2, weights={0: 63}, **options).run(jobs)
            return jobs

        regular, final = placed(25)
        self.assertEqual(regular.placed, 1000 + CHAPTER_FORM + 7)
        self.assertGreaterEqual(regular.placed, final.stamp + timetable.END_LIVE + 7)
        self.assertEqual(regular.extra, 1)
        self.assertEqual(regular.placed + chapter_charge(2, 3, 1) + CHAPTER_WIND_DOWN + CHAPTER_MARGIN,
                         final.stamp + CHAPTER_FORM)
        self.assertEqual(regular.job_end + CHAPTER_MARGIN, final.stamp + CHAPTER_FORM)
        self.assertEqual(final.entry, final.stamp + CHAPTER_FORM)

        # a cycle later the extra would hold the final job back
        regular, final = placed(26)
        self.assertEqual(regular.extra, 0)
        self.assertEqual(final.entry, final.stamp + CHAPTER_FORM)

        # without the limit the job takes every extra its headroom allows, and the end round's
        # revocation cuts it to its guaranteed part in the first settled cycle
        regular, final = placed(26, limit_to_own_end=False)
        self.assertEqual(regular.extra, 30)
        self.assertEqual(regular.revoked, regular.placed + 9)
        self.assertEqual(regular.job_end, regular.placed + chapter_charge(2, 2) + CHAPTER_WIND_DOWN)
        self.assertEqual(final.entry, final.stamp + CHAPTER_FORM)

        # without the revocation as well the final job enters at the uncut job end
        regular, final = placed(26, limit_to_own_end=False, revoke_own_extras=False)
        self.assertEqual(regular.extra, 30)
        self.assertIsNone(regular.revoked)
        self.assertEqual(final.entry, regular.job_end)
        self.assertGreater(final.entry, final.stamp + CHAPTER_FORM)

    def test_end_round_limits_from_six_cycles_after_the_ingress(self):
        # a regular job of W = 2 at G = 2 placed alone at 1,279, with its patch's end round leaving
        # the ingress 4 to 10 cycles before, 5 cycles after its stamp. Rule 4's limit of its own
        # final job applies from 6 cycles after the round leaves the ingress. A job placed sooner
        # takes every extra of its headroom, and the end round's revocation cuts it in the first
        # settled cycle.
        placed_at = 1000 + CHAPTER_FORM + 7
        guaranteed_end = placed_at + CHAPTER_LOAD + 2 * chapter_slots(2) + timetable.PIPE_DEPTH
        for after in range(4, 11):
            left = placed_at - after
            end_stamp = left - 5
            jobs = [timetable.TimedJob(0, 1000, 2, 1, False), timetable.TimedJob(0, end_stamp, 2, 2, True)]
            timetable.Timetable(1, guaranteed=2, weights={0: 63}).run(jobs)
            regular, final = jobs
            self.assertEqual(regular.placed, placed_at)
            room = end_stamp + CHAPTER_FORM - CHAPTER_WIND_DOWN - CHAPTER_MARGIN - placed_at - \
                chapter_charge(2, 2)
            limited = after >= 6
            expected = min(chapter_extras(room, 2), 30) if limited else 30
            self.assertEqual(regular.extra, expected, f"{after} cycles")
            if limited:
                self.assertIsNone(regular.revoked, f"{after} cycles")
                self.assertLessEqual(regular.job_end + CHAPTER_MARGIN, end_stamp + CHAPTER_FORM)
            else:
                self.assertEqual(regular.revoked, placed_at + 9, f"{after} cycles")
                self.assertEqual(regular.job_end, max(placed_at + 9 + CHAPTER_REVOKE, guaranteed_end +
                                                      CHAPTER_UNLOAD) + CHAPTER_WIND_DOWN)
            self.assertEqual(final.entry, end_stamp + CHAPTER_FORM, f"{after} cycles")

    def test_placed_job_takes_no_rank(self):
        # the passed prediction of the patch being placed is that job itself, and counting it in
        # the ranks would refuse the pass at full load
        def placed(**options):
            jobs = [timetable.TimedJob(p, 300 * p + 2400 * k, 8, 4, False) for k in range(6) for p in range(8)]
            timetable.Timetable(4, weights={p: timetable.osd_credit(8) for p in range(8)},
                                osd={p: 0 for p in range(8)}, **options).run(jobs)
            return sum(job.osd for job in jobs)
        self.assertEqual(placed(), 48)
        self.assertLess(placed(own_prediction_ranks=True), 48)

        # patch 0's rounds come faster than its P_PERIOD of 1,000, so its own prediction still lies
        # ahead of its second job, and ranking it would leave patch 1's prediction uncovered
        def second(**options):
            jobs = [timetable.TimedJob(0, 1000, 8, 4, False), timetable.TimedJob(1, 2700, 8, 4, False),
                    timetable.TimedJob(0, 3400, 8, 4, False)]
            table = timetable.Timetable(2, weights={0: 63}, periods={0: 1000}, **options)
            table.run(jobs)
            self.assertIn((jobs[0].placed, 0, 1000 + 4 * 1000 + CHAPTER_FORM, "regular"), table.made)
            self.assertIn((jobs[1].placed, 1, 2700 + 4 * 600 + CHAPTER_FORM, "regular"), table.made)
            return jobs[2]
        job = second()
        self.assertEqual(job.placed, 3400 + CHAPTER_FORM + 7)
        self.assertEqual(job.extra, 20)
        spare = 2700 + 4 * 600 + CHAPTER_FORM - job.placed - chapter_charge(8, 12) - CHAPTER_MARGIN
        self.assertEqual(second(own_prediction_ranks=True).extra, chapter_extras(spare, 8))


if __name__ == "__main__":
    unittest.main()
