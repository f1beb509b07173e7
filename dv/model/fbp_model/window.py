from dataclasses import dataclass, field

import numpy as np

from . import osd as ordered
from .bp import HISTORY_ROUNDS, MECHS_PER_ROUND, SlotTag, decode, folded_syndrome, window_layout
from .detectors import DETS_PER_ROUND

DEADLINE_CYCLES = 2400


@dataclass
class Job:
    patch: int
    epoch: int
    start: int
    window: int
    commit: int
    final: bool
    deadline: int
    tags: list
    syndrome: np.ndarray
    enable: np.ndarray
    history: np.ndarray
    # the start reserves the ordered-statistics pass
    osd: bool = False


@dataclass
class JobResult:
    job: Job
    iterations: int
    converged: bool
    decision: np.ndarray
    revoked: bool = False
    # report of the ordered-statistics pass when it ran: osd.Pass in fixed point, osd.Reference in floating point
    osd: object = None

    @property
    def osd_found(self):
        return self.osd is not None and self.osd.found


@dataclass
class Record:
    patch: int
    first_round: int
    rounds: int
    observables: int
    failed: bool
    iterations: int
    final: bool


@dataclass
class Outcome:
    """One record a job may produce, and the node of the experiment's next job that follows from it."""
    iterations: int
    failed: bool
    observables: int
    next: int


@dataclass
class Level:
    """One job of an experiment: its frame and, per node, every outcome it may report."""
    first_round: int
    rounds: int
    final: bool
    nodes: list


@dataclass
class Decoder:
    profiles: dict
    msg_width: int = 6
    guaranteed: int = 12
    total: int = None
    fixed: bool = True
    priors: dict = None
    cache: dict = field(default_factory=dict)
    # M and R of the fixed-point pass, None for no limit; floating point runs the unlimited OSD-0
    osd_candidates: int = ordered.OSD_CANDIDATES
    osd_rows: int = ordered.OSD_ROWS
    # called with the job, its system and the pass's report for every pass run
    osd_probe: object = None
    checks: dict = field(default_factory=dict)

    def layout(self, tags):
        key = tuple((t.profile, t.phase, t.since_start, t.since_swap) for t in tags)
        if key not in self.cache:
            self.cache[key] = window_layout(self.profiles, tags)
        return self.cache[key]

    def run(self, jobs):
        """Decode jobs that share one layout as one batch."""
        layout = self.layout(jobs[0].tags)
        syndrome = np.stack([j.syndrome for j in jobs])
        enable = np.stack([j.enable for j in jobs])
        history = np.stack([j.history for j in jobs])
        priors = None
        if self.priors is not None:
            priors = np.concatenate([np.pad(self.priors[(t.profile, t.phase)], (0, MECHS_PER_ROUND - len(self.priors[(t.profile, t.phase)])))
                                     for t in layout.tags])
        result = decode(self.profiles, layout, syndrome, enable, history, self.msg_width, self.guaranteed, self.total,
                        self.fixed, priors)
        results = [JobResult(job, int(result.iterations[b]), bool(result.converged[b]), result.decision[b, :job.commit])
                   for b, job in enumerate(jobs)]
        passes = [b for b, r in enumerate(results) if r.job.osd and not r.converged]
        if passes:
            folded = folded_syndrome(layout, syndrome, enable, history)
            enabled = enable[:, layout.check_slot, layout.check_det]
            for b in passes:
                self.finish(layout, results[b], result.posterior[b], folded[b], enabled[b])
        return results

    def finish(self, layout, result, posterior, folded, enabled):
        """Ordered-statistics pass of an unconverged job, taking its decision when the pass finds one."""
        if id(layout) not in self.checks:
            self.checks[id(layout)] = ordered.window_checks(layout)
        system = ordered.window_system(self.profiles, layout, posterior, folded, enabled, self.checks[id(layout)])
        if self.fixed:
            report = ordered.solve(system, self.osd_candidates, self.osd_rows)
        else:
            report = ordered.reference(system)
        if self.osd_probe:
            self.osd_probe(result.job, system, report)
        result.osd = report
        if report.found:
            result.converged = True
            result.decision = report.decision.reshape(len(layout.tags), MECHS_PER_ROUND)[:result.job.commit]

    def choices(self, jobs, maximum):
        """Every (iterations, converged, committed decision) each job may report with up to maximum iterations.

        A job that converges within its guaranteed iterations has that one choice. Otherwise it may
        stop failed after any count from guaranteed up to its first converged iteration, or converge there.
        """
        layout = self.layout(jobs[0].tags)
        result = decode(self.profiles, layout, np.stack([j.syndrome for j in jobs]), np.stack([j.enable for j in jobs]),
                        np.stack([j.history for j in jobs]), self.msg_width, self.guaranteed, maximum, self.fixed,
                        trace=True)
        choices = []
        for b, job in enumerate(jobs):
            listed = []
            for iterations, decision, converged in result.steps:
                if iterations < self.guaranteed and not converged[b]:
                    continue
                listed.append((iterations, bool(converged[b]), decision[b, :job.commit]))
                if converged[b]:
                    break
            choices.append(listed)
        return choices


def make_job(patch, rounds, start, commit, final, history, epoch=0, osd=False):
    window = len(rounds)
    tags = [SlotTag(r.profile, r.phase, r.since_start, r.since_swap) for r in rounds]
    syndrome = np.stack([r.detectors for r in rounds])
    enable = np.stack([r.enables for r in rounds])
    deadline = (rounds[-1].stamp + DEADLINE_CYCLES) % (1 << 16)
    return Job(patch, epoch, start % (1 << 16), window, commit, final, deadline, tags, syndrome, enable, history.copy(),
               osd)


def observables(profiles, tags, decision):
    value = 0
    for s in range(decision.shape[0]):
        phase = profiles[tags[s].profile].phases[tags[s].phase]
        bits = decision[s, :phase.mechanisms].astype(np.int64)
        value ^= int(np.bitwise_xor.reduce(bits * phase.masks)) if phase.mechanisms else 0
    return value


def run_experiment(decoder, rounds, window, commit, patch=0, epoch=0):
    """Windowed decoding of one experiment, rounds in order with the last one the end round.

    Normal windows of W rounds commit C while more than W rounds are uncommitted, then one final
    job decodes and commits the rest.
    """
    history = np.zeros((HISTORY_ROUNDS, MECHS_PER_ROUND), np.uint8)
    position = 0
    jobs, results, records = [], [], []
    while position < len(rounds):
        remaining = len(rounds) - position
        final = remaining <= window
        size = remaining if final else window
        count = remaining if final else commit
        job = make_job(patch, rounds[position:position + size], rounds[position].round, count, final, history, epoch)
        result = decoder.run([job])[0]
        jobs.append(job)
        results.append(result)
        records.append(Record(patch, rounds[position].round % (1 << 16), count,
                              observables(decoder.profiles, job.tags, result.decision),
                              not result.converged, result.iterations, final))
        history = np.concatenate([history, result.decision.astype(np.uint8)])[-HISTORY_ROUNDS:]
        position += count
    return jobs, results, records


def job_frames(length, window, commit):
    """(position, size, committed rounds, final) of each job of an experiment of length rounds."""
    frames = []
    position = 0
    while position < length:
        remaining = length - position
        final = remaining <= window
        frames.append((position, remaining if final else window, remaining if final else commit, final))
        position += remaining if final else commit
    return frames


def outcome_tree(decoder, rounds, window, commit, maximum, patch=0, epoch=0, limit=4096, batch=64):
    """Every record sequence of one experiment when each job may run from guaranteed to maximum iterations.

    A node stands for the part of a committed history that any later job reads, so jobs whose earlier
    records differ share a node when that part agrees. The first outcome of every node is the one
    with guaranteed iterations only.
    """
    frames = job_frames(len(rounds), window, commit)
    layouts = [decoder.layout([SlotTag(r.profile, r.phase, r.since_start, r.since_swap)
                               for r in rounds[position:position + size]])
               for position, size, _, _ in frames]

    # history bits that a job or any job after it reads
    relevant = [None] * len(frames)
    later = np.zeros((HISTORY_ROUNDS, MECHS_PER_ROUND), bool)
    for j in reversed(range(len(frames))):
        mask = np.zeros_like(later)
        for _, h, mech in layouts[j].history:
            mask[h, mech] = True
        count = frames[j][2]
        if count < HISTORY_ROUNDS:
            mask[count:] |= later[:HISTORY_ROUNDS - count]
        relevant[j] = mask
        later = mask

    histories = [np.zeros((HISTORY_ROUNDS, MECHS_PER_ROUND), np.uint8)]
    levels = []
    for j, (position, size, count, final) in enumerate(frames):
        following = {}
        nodes = []
        for first in range(0, len(histories), batch):
            jobs = [make_job(patch, rounds[position:position + size], rounds[position].round, count, final, history,
                             epoch) for history in histories[first:first + batch]]
            for job, listed in zip(jobs, decoder.choices(jobs, maximum)):
                outcomes = []
                for iterations, converged, decision in listed:
                    history = np.concatenate([job.history, decision.astype(np.uint8)])[-HISTORY_ROUNDS:]
                    key = (history & relevant[j + 1]).tobytes() if j + 1 < len(frames) else b""
                    node = following.setdefault(key, (len(following), history))[0]
                    outcomes.append(Outcome(iterations, not converged,
                                            observables(decoder.profiles, job.tags, decision), node))
                nodes.append(outcomes)
        if len(following) > limit:
            raise ValueError(f"patch {patch}: {len(following)} histories after round {rounds[position].round}, "
                             f"more than {limit}")
        levels.append(Level(rounds[position].round % (1 << 16), count, final, nodes))
        histories = [history for _, history in sorted(following.values(), key=lambda v: v[0])]
    return levels


def guaranteed_path(levels, patch=0):
    """Records of the path on which every job runs its guaranteed iterations only."""
    records = []
    node = 0
    for level in levels:
        outcome = level.nodes[node][0]
        records.append(Record(patch, level.first_round, level.rounds, outcome.observables, outcome.failed,
                              outcome.iterations, level.final))
        node = outcome.next
    return records


def run_experiments(decoder, experiments, window, commit, osd=False, results=None):
    """run_experiment for experiments of equal length and tags, decoded window by window as one batch.

    osd reserves the pass for every job, and results, when given, collects every job's result.
    """
    count = len(experiments)
    length = len(experiments[0])
    histories = [np.zeros((HISTORY_ROUNDS, MECHS_PER_ROUND), np.uint8) for _ in range(count)]
    records = [[] for _ in range(count)]
    position = 0
    while position < length:
        remaining = length - position
        final = remaining <= window
        size = remaining if final else window
        number = remaining if final else commit
        jobs = [make_job(0, rounds[position:position + size], rounds[position].round, number, final, histories[k],
                         osd=osd)
                for k, rounds in enumerate(experiments)]
        decoded = decoder.run(jobs)
        if results is not None:
            results += decoded
        for k, result in enumerate(decoded):
            records[k].append(Record(0, experiments[k][position].round % (1 << 16), number,
                                     observables(decoder.profiles, jobs[k].tags, result.decision),
                                     not result.converged, result.iterations, final))
            histories[k] = np.concatenate([histories[k], result.decision.astype(np.uint8)])[-HISTORY_ROUNDS:]
        position += number
    return records
