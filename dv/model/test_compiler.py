import pathlib
import sys
import unittest

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from fbp_model import codes, compiler, noise  # noqa: E402

CASES = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"
FULL_IMAGE = CASES / "honeycomb_12x18_profile.txt"
EIGHT_BEAT_IMAGE = CASES / "honeycomb_12x18_8beat_profile.txt"

# limits of a phase from the interface chapter
LANES = 128
BANKS = 160
BEAT_LIMIT = 7
CHECK_LANES = 12
LIMITS = {"checks": 288, "detectors": 96, "mechanisms": 288, "lanes": 864}


def load_faults(profile, p):
    """Load-time check codes that phase p of a profile would raise, read from the interface rules alone."""
    phase = profile.phases[p]
    period = len(profile.phases)
    faults = set()
    beats = phase.beats
    flags = list(phase.continued) if phase.continued else [0] * len(beats)
    if not 1 <= len(beats) <= BEAT_LIMIT:
        faults.add(3)
    if (phase.checks > LIMITS["checks"] or len(phase.detectors) > LIMITS["detectors"]
            or phase.mechanisms > LIMITS["mechanisms"] or sum(len(b) for b in beats) > LIMITS["lanes"]):
        faults.add(6)
    if flags and flags[-1]:
        faults.add(5)

    segments = []
    for b, lanes in enumerate(beats):
        banks = [(lane.mech - 289 * lane.back) % BANKS for lane in lanes]
        if len(banks) != len(set(banks)):
            faults.add(1)
        if any(lane.mech >= profile.phases[(p - lane.back) % period].mechanisms or lane.det >= len(phase.detectors)
               for lane in lanes):
            faults.add(2)
        if not lanes:
            faults.add(5)
            continue
        follows = b > 0 and flags[b - 1]
        if flags[b] and len(lanes) != LANES:
            faults.add(5)
        if follows:
            if lanes[0].first or lanes[0].det != segments[-1][0]:
                faults.add(5)
        elif not lanes[0].first:
            faults.add(5)
        for k, lane in enumerate(lanes):
            if lane.first or (k == 0 and not follows):
                segments.append([lane.det, 0])
            if lane.det != segments[-1][0]:
                faults.add(5)
            segments[-1][1] += 1
    if any(n > CHECK_LANES for _, n in segments):
        faults.add(5)
    dets = [d for d, _ in segments]
    if len(dets) != len(set(dets)):
        faults.add(5)
    return faults


def stored_words(path=FULL_IMAGE):
    words = []
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        address, data = (int(field, 16) for field in line.split())
        words.append((address, data))
    return words


def compiled():
    if not hasattr(compiled, "value"):
        honeycomb = noise.build_error_model(codes.honeycomb(6, 6), 0.0, 0.02)
        color = noise.build_error_model(codes.floquet_color(6, 6), 0.0, 0.02)
        compiled.value = {"honeycomb": (honeycomb, compiler.compile_profile(honeycomb)),
                          "color": (color, compiler.compile_profile(color))}
    return compiled.value


def split_problem():
    """One phase of 21 checks of 12 edges at back 0, so 252 lanes need a split in 2 beats."""
    edges = [[(0, 12 * c + k) for k in range(12)] for c in range(21)]
    return [edges], [252]


class BankTest(unittest.TestCase):
    def test_bank_function(self):
        self.assertEqual(compiler.SLOT_STRIDE, 289)
        self.assertEqual(compiler.BANKS, 160)
        self.assertEqual(compiler.bank(0, 1), 31)
        self.assertEqual(compiler.bank(5, 4), 129)
        self.assertEqual(compiler.bank(0, 1, banks=128), 95)
        self.assertEqual(compiler.bank(5, 4, banks=128), 1)
        for slot in range(8):
            for mech in (0, 1, 127, 159, 160, 200, 287):
                g = 289 * slot + mech
                self.assertEqual(compiler.bank(mech, 7 - slot), (g - 289 * 7) % 160)


class LayoutTest(unittest.TestCase):
    def test_compiled_profiles_pass_the_load_checks(self):
        for name, (_, profile) in compiled().items():
            for p in range(len(profile.phases)):
                self.assertEqual(load_faults(profile, p), set(), f"{name} phase {p}")

    def test_every_edge_placed_once(self):
        for name, (model, profile) in compiled().items():
            for p, phase in enumerate(profile.phases):
                placed = sorted((lane.det, lane.back, lane.mech) for lanes in phase.beats for lane in lanes)
                expected = sorted((d, back, mech) for d, edges in enumerate(model.edges(p)) for back, mech in edges)
                self.assertEqual(placed, expected, f"{name} phase {p}")

    def test_unused_indices_reach_nothing(self):
        for name, (model, profile) in compiled().items():
            for p, phase in enumerate(profile.phases):
                reached = {lane.mech for lanes in phase.beats for lane in lanes if lane.back == 0}
                for m in range(phase.mechanisms):
                    if m not in reached:
                        self.assertEqual(model.mechanisms[p][m].detectors, (), f"{name} phase {p} index {m}")
                        self.assertEqual(int(phase.masks[m]), 0)

    def test_beat_sizes(self):
        self.assertEqual(compiler.beat_sizes([12] * 72, 7), [120, 120, 120, 120, 128, 128, 128])
        self.assertEqual(compiler.beat_sizes([12] * 72, 8), [108] * 8)
        self.assertEqual(compiler.beat_sizes([12] * 36, 4), [108] * 4)
        self.assertEqual(compiler.beat_sizes([6] * 96, 6), [96] * 6)
        self.assertIsNone(compiler.beat_sizes([12] * 75, 7))

    def test_split_packing(self):
        edges, counts = split_problem()
        number, order, sizes = compiler.allocate(edges, counts, seed=3)
        self.assertEqual(sizes, [[128, 124]])
        lanes = [(c, back, int(number[0][mech])) for c, check in order[0] for back, mech in check]
        self.assertEqual(sorted(c for c, _, _ in lanes), sorted(c for c in range(21) for _ in range(12)))
        for beat in (lanes[:128], lanes[128:]):
            banks = [(mech - 289 * back) % BANKS for _, back, mech in beat]
            self.assertEqual(len(banks), len(set(banks)))
        self.assertEqual(lanes[127][0], lanes[128][0])


class ImageTest(unittest.TestCase):
    def split_phase(self):
        lane = compiler.Lane
        first = [lane(m, 0, int(m % 12 == 0), 0, m // 12) for m in range(128)]
        second = [lane(128 + k, 0, int(k == 4), 0, 10 if k < 4 else 11) for k in range(16)]
        detectors = [[codes.Term(0, 0, 1, 2)] for _ in range(12)]
        return compiler.Phase(12, detectors, 144, [first, second], np.ones(144, np.int64),
                              np.zeros(144, np.int64), [1, 0])

    def test_continued_field(self):
        phase = self.split_phase()
        self.assertEqual(load_faults(compiler.Profile([phase]), 0), set())
        header = compiler.phase_tables(phase)[compiler.TABLE_PHASE_HEADER][0]
        self.assertEqual(header >> 48, 2 | (1 << 8))
        self.assertEqual(header >> 63, 0)
        words = compiler.image_words(compiler.Profile([phase]), 3)
        again = compiler.read_image(words)[3].phases[0]
        self.assertEqual(again.continued, [1, 0])
        self.assertEqual(again.beats, phase.beats)

    def test_layout_faults_are_seen(self):
        phase = self.split_phase()
        phase.continued = [1, 1]
        self.assertIn(5, load_faults(compiler.Profile([phase]), 0))
        phase = self.split_phase()
        phase.beats[1][0].first = 1
        self.assertIn(5, load_faults(compiler.Profile([phase]), 0))
        phase = self.split_phase()
        phase.beats[0].pop()
        self.assertIn(5, load_faults(compiler.Profile([phase]), 0))
        phase = self.split_phase()
        phase.beats[1][0].det = 11
        self.assertIn(5, load_faults(compiler.Profile([phase]), 0))
        phase = self.split_phase()
        phase.beats[1][2].mech = 98
        phase.beats[1][2].back = 1
        self.assertIn(1, load_faults(compiler.Profile([phase]), 0))
        phase = self.split_phase()
        phase.beats[1] = [compiler.Lane(128 + k, 0, int(k == 5), 0, 10 if k < 5 else 11) for k in range(16)]
        self.assertIn(5, load_faults(compiler.Profile([phase]), 0))

    def test_compiled_image_round_trip(self):
        for name, (_, profile) in compiled().items():
            words = compiler.image_words(profile, 1)
            again = compiler.image_words(compiler.read_image(words)[1], 1)
            self.assertEqual(sorted(words), sorted(again), name)
            for address, _ in words:
                table = (address >> 14) & 7
                self.assertLess((address >> 3) & 0x7FF, compiler.TABLE_WORDS[table])


class StoredImageTest(unittest.TestCase):
    def test_full_image_layout(self):
        words = stored_words()
        profile = compiler.read_image(words)[0]
        self.assertEqual(len(profile.phases), 6)
        for p, phase in enumerate(profile.phases):
            self.assertEqual(load_faults(profile, p), set(), f"phase {p}")
            self.assertEqual(sum(len(lanes) for lanes in phase.beats), 864)
        self.assertEqual(sorted(compiler.image_words(profile, 0)), sorted(words))

    def test_full_image_fills_seven_beats(self):
        profile = compiler.read_image(stored_words())[0]
        for p, phase in enumerate(profile.phases):
            self.assertEqual(len(phase.beats), compiler.TARGET_BEATS, f"phase {p}")
            self.assertNotIn(3, load_faults(profile, p))

    def test_eight_beat_image_is_refused(self):
        # the 128-bank image keeps its own bank rule, so its only fault is the beat count
        words = stored_words(EIGHT_BEAT_IMAGE)
        profile = compiler.read_image(words)[0]
        self.assertEqual(len(profile.phases), 6)
        for p, phase in enumerate(profile.phases):
            self.assertEqual(len(phase.beats), 8, f"phase {p}")
            self.assertIn(3, load_faults(profile, p))
            self.assertEqual(sum(len(lanes) for lanes in phase.beats), 864)
            for lanes in phase.beats:
                banks = [(lane.mech - 289 * lane.back) % 128 for lane in lanes]
                self.assertEqual(len(banks), len(set(banks)), f"phase {p}")
        self.assertEqual(sorted(compiler.image_words(profile, 0)), sorted(words))


if __name__ == "__main__":
    unittest.main()
