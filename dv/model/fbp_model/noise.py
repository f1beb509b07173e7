from dataclasses import dataclass

import numpy as np

from .codes import anticommutes

HORIZON = 16
REACH = 6
MECHS_PER_ROUND = 288
EDGES_PER_ROUND = 864
CHECK_DEGREE = 12


@dataclass
class Mechanism:
    probability: float
    # detectors (rounds after the mechanism's round, detector index)
    detectors: tuple
    observables: int


@dataclass
class ErrorModel:
    """Detector error model of a periodic schedule, mechanisms grouped by the phase of their round."""
    schedule: object
    p: float
    q: float
    # per phase, list of Mechanism
    mechanisms: list
    # per phase of insertion: data error table (qubits, 3) and measurement table (checks,)
    # of (rounds from insertion to the mechanism's round, mechanism index), -1 for undetected
    data_map: list
    measure_map: list

    def count(self, phase):
        return len(self.mechanisms[phase])

    def edges(self, phase):
        """Edges of the checks of a phase as a list per detector of (back, mech)."""
        period = self.schedule.period
        result = [[] for _ in range(self.schedule.detector_count(phase))]
        for forward in range(REACH + 1):
            source = (phase - forward) % period
            for m, mech in enumerate(self.mechanisms[source]):
                for k, d in mech.detectors:
                    if k == forward:
                        result[d].append((forward, m))
        return [sorted(e) for e in result]

    def priors(self, phase, scale=2.0):
        return np.array([llr_prior(m.probability, scale) for m in self.mechanisms[phase]], np.int64)

    def llrs(self, phase, scale=2.0):
        p = np.array([m.probability for m in self.mechanisms[phase]])
        return scale * np.log((1 - p) / p)

    def masks(self, phase):
        return np.array([m.observables for m in self.mechanisms[phase]], np.int64)

    def renumber(self, number):
        """Move mechanism m of each phase p to index number[p][m]."""
        period = self.schedule.period
        for p in range(period):
            moved = [None] * len(self.mechanisms[p])
            for m, mech in enumerate(self.mechanisms[p]):
                moved[number[p][m]] = mech
            self.mechanisms[p] = moved
        for p in range(period):
            for table in (self.data_map[p], self.measure_map[p]):
                first = table[..., 0]
                mech = table[..., 1]
                for index in zip(*np.nonzero(mech >= 0)):
                    mech[index] = number[(p + first[index]) % period][mech[index]]

    def limit_faults(self):
        faults = []
        for phase in range(self.schedule.period):
            edges = self.edges(phase)
            if self.count(phase) > MECHS_PER_ROUND:
                faults.append(f"phase {phase}: {self.count(phase)} mechanisms")
            total = sum(len(e) for e in edges)
            if total > EDGES_PER_ROUND:
                faults.append(f"phase {phase}: {total} edges")
            degree = max((len(e) for e in edges), default=0)
            if degree > CHECK_DEGREE:
                faults.append(f"phase {phase}: check degree {degree}")
        return faults


def llr_prior(probability, scale=2.0):
    return int(min(31, max(1, round(scale * np.log((1 - probability) / probability)))))


def _detector_flips(schedule, phase, flips):
    """Detectors flipped by check flips of rounds phase + 0 .. HORIZON - 1, as (error, k, det) triples."""
    period = schedule.period
    hits = []
    for k in range(HORIZON):
        p = (phase + k) % period
        for d, terms in enumerate(schedule.detectors[p]):
            value = np.zeros(flips[0].shape[0], np.uint8)
            for term in terms:
                if k - term.offset >= 0:
                    value ^= flips[k - term.offset][:, term.check]
            for e in np.flatnonzero(value):
                hits.append((e, k, d))
    return hits


def build_error_model(schedule, p, q):
    """Single faults of the phenomenological model, merged by detector signature.

    Data errors X, Y and Z of each qubit before a round have p / 3 each, and every check
    outcome is flipped with q.
    """
    period = schedule.period
    n = schedule.qubits
    singles = np.zeros((3 * n, 2 * n), np.uint8)
    for qubit in range(n):
        singles[3 * qubit, qubit] = 1
        singles[3 * qubit + 1, qubit] = 1
        singles[3 * qubit + 1, n + qubit] = 1
        singles[3 * qubit + 2, n + qubit] = 1

    merged = [dict() for _ in range(period)]
    raw = []
    for phase in range(period):
        errors = []
        # data errors persist in the frame, so they flip every later anticommuting check
        if p > 0:
            flips = [anticommutes(singles, schedule.checks[(phase + k) % period]).astype(np.uint8) for k in range(HORIZON)]
            obs = _logical_flips(schedule, phase, singles)
            signatures = [[] for _ in range(3 * n)]
            for e, k, d in _detector_flips(schedule, phase, flips):
                signatures[e].append((k, d))
            for e in range(3 * n):
                errors.append(("data", e, p / 3, signatures[e], obs[e]))
        if q > 0:
            count = schedule.check_count(phase)
            flips = [np.zeros((count, schedule.check_count((phase + k) % period)), np.uint8) for k in range(HORIZON)]
            flips[0][np.arange(count), np.arange(count)] = 1
            obs = _measurement_flips(schedule, phase)
            signatures = [[] for _ in range(count)]
            for e, k, d in _detector_flips(schedule, phase, flips):
                signatures[e].append((k, d))
            for e in range(count):
                errors.append(("measure", e, q, signatures[e], obs[e]))
        raw.append(errors)

        for kind, e, prob, signature, ob in errors:
            if not signature:
                continue
            first = min(k for k, _ in signature)
            key = ((phase + first) % period, tuple(sorted((k - first, d) for k, d in signature)), ob)
            previous = merged[key[0]].get(key, 0.0)
            merged[key[0]][key] = previous + prob - 2 * previous * prob

    # stable mechanism order: by earliest detector, then signature
    mechanisms = []
    index = []
    for phase in range(period):
        keys = sorted(merged[phase], key=lambda key: (key[1], key[2]))
        mechanisms.append([Mechanism(merged[phase][key], key[1], key[2]) for key in keys])
        index.append({key: m for m, key in enumerate(keys)})

    data_map, measure_map = [], []
    for phase in range(period):
        data = -np.ones((n, 3, 2), np.int64)
        measure = -np.ones((schedule.check_count(phase), 2), np.int64)
        for kind, e, prob, signature, ob in raw[phase]:
            if not signature:
                continue
            first = min(k for k, _ in signature)
            key = ((phase + first) % period, tuple(sorted((k - first, d) for k, d in signature)), ob)
            entry = (first, index[key[0]][key])
            if kind == "data":
                data[e // 3, e % 3] = entry
            else:
                measure[e] = entry
        data_map.append(data)
        measure_map.append(measure)

    model = ErrorModel(schedule, p, q, mechanisms, data_map, measure_map)
    for phase in range(period):
        for mech in model.mechanisms[phase]:
            if max(k for k, _ in mech.detectors) > REACH:
                raise ValueError(f"{schedule.name}: a mechanism reaches beyond {REACH} rounds")
    return model


def _logical_flips(schedule, phase, errors):
    if schedule.logicals is None:
        return [0] * errors.shape[0]
    reps = schedule.logicals[phase]
    flips = anticommutes(errors, reps)
    return [int(f[0]) | (int(f[1]) << 1) for f in flips]


def _measurement_flips(schedule, phase):
    count = schedule.check_count(phase)
    if schedule.logicals is None:
        return [0] * count
    include = schedule.record_masks[phase]
    return [int(include[0, c]) | (int(include[1, c]) << 1) for c in range(count)]


@dataclass
class Sample:
    # check outcomes per round, zero padded to 288
    outcomes: np.ndarray
    # sampled mechanisms per round (rounds + REACH + 1 rows), zero padded to 288
    mechanisms: np.ndarray


def sample_rounds(model, phases, rng):
    """Pauli-frame simulation of consecutive rounds with the given phases.

    Outcomes are flips against a noiseless reference, so a round without errors reads all zero.
    """
    schedule = model.schedule
    n = schedule.qubits
    rounds = len(phases)
    outcomes = np.zeros((rounds, 288), np.uint8)
    mechanisms = np.zeros((rounds + HORIZON, 288), np.uint8)
    frame = np.zeros(2 * n, np.uint8)
    for r, phase in enumerate(phases):
        if model.p > 0:
            hit = rng.random(n) < model.p
            kind = rng.integers(0, 3, n)
            for qubit in np.flatnonzero(hit):
                k = kind[qubit]
                if k in (0, 1):
                    frame[qubit] ^= 1
                if k in (1, 2):
                    frame[n + qubit] ^= 1
                first, m = model.data_map[phase][qubit, k]
                if m >= 0:
                    mechanisms[r + first, m] ^= 1
        checks = schedule.checks[phase]
        value = anticommutes(frame[None, :], checks)[0].astype(np.uint8)
        if model.q > 0:
            flip = rng.random(checks.shape[0]) < model.q
            value ^= flip.astype(np.uint8)
            for c in np.flatnonzero(flip):
                first, m = model.measure_map[phase][c]
                if m >= 0:
                    mechanisms[r + first, m] ^= 1
        outcomes[r, :checks.shape[0]] = value
    return Sample(outcomes, mechanisms)
