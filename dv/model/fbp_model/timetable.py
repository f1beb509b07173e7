from dataclasses import dataclass, field

from .bp import PIPE_DEPTH, leg_plan

SLICE_BEATS = 7
LOAD = 7 + 28
UNLOAD = 18 + 19
PIPE = PIPE_DEPTH
WIND_DOWN = 3 * 19 + 10
MARGIN = 8
FORM = 272
REVOKE = PIPE + UNLOAD
LOAD_OVERLAP = min(LOAD, UNLOAD)
SETTLE = 8
DEADLINE = 2400
CREDIT_CAP = 32
JOINT_WINDOW = 32
RESTART_LEGS = 4
LEG_SWITCH = 32
# the engine's own switch from the last slot of a leg to the first slot of the next
SWITCH_BASE = 23
# a start or end round leaves the ingress 5 cycles after its stamp and predicts 2 cycles later
INGRESS = 5
END_LIVE = INGRESS + 2
# a product of a round period at or above this reads as passed within half the stamp range
PREDICTION_LIMIT = 2 ** 15 - FORM
# posterior banks, slot stride and the pass's limits R and M
BANKS = 160
SLOT_STRIDE = 289
OSD_ROWS = 384
OSD_CANDIDATES = 128


def slot_cycles(window):
    return max(SLICE_BEATS * window, PIPE)


def switches(legs, guaranteed, budget, iterations):
    """Leg switches the engine runs within its first iterations of a job with the given budget."""
    count, begun = 0, 0
    for leg, (length, _) in enumerate(leg_plan(legs, guaranteed, budget)):
        if leg and begun < iterations:
            count += 1
        begun += length
    return count


def extra_cycles(window, extra):
    """Charged time of extra iterations, with a leg switch before each of the first three."""
    return extra * slot_cycles(window) + min(extra, RESTART_LEGS - 1) * LEG_SWITCH


def extras_within(window, spare):
    count = 0
    while count < CREDIT_CAP and extra_cycles(window, count + 1) <= spare:
        count += 1
    return count


def osd_cycles(window):
    """T_OSD(W): count and rank passes over the bank rows, one gathering pass of the beats with
    R / 8 cycles of row writes, M + 1 elimination steps and the decision write."""
    rows = -(-window * SLOT_STRIDE // BANKS)
    count_and_rank = (2 + 4) * rows + 16
    gather = slot_cycles(window) + PIPE + 8 + OSD_ROWS // 8
    eliminate = OSD_CANDIDATES + 4
    decide = rows + 6
    return count_and_rank + gather + eliminate + decide


def osd_credit(window):
    return -(-osd_cycles(window) // slot_cycles(window))


def charge(window, guaranteed, extra, osd=False):
    return LOAD + guaranteed * slot_cycles(window) + extra_cycles(window, extra) + \
        (osd_cycles(window) if osd else 0) + PIPE + UNLOAD


@dataclass
class Round:
    patch: int
    stamp: int
    start: bool = False
    end: bool = False


@dataclass
class TimedJob:
    patch: int
    stamp: int
    window: int
    commit: int
    final: bool
    # iterations at which the job converges, None when it never does
    converges: int = None
    entry: int = None
    placed: int = None
    engine: int = None
    extra: int = 0
    osd: bool = False
    revoked: int = None
    iterations: int = None
    # cycle at which the record is offered, from the actual engine time
    record: int = None
    # the job's E_p, the latest cycle at which the timetable lets its record come
    job_end: int = None

    @property
    def deadline(self):
        return self.stamp + DEADLINE


def experiment_jobs(rounds, window, commit):
    """Jobs of one patch's rounds as the window manager issues them, each stamped with its last
    round. Rounds outside an experiment are dropped as an armed patch drops them."""
    jobs, held, running = [], [], False
    for round_ in rounds:
        if round_.start:
            held, running = [], True
        if not running:
            continue
        held.append(round_)
        if round_.end:
            jobs.append(TimedJob(round_.patch, round_.stamp, len(held), len(held), True))
            held, running = [], False
        elif len(held) == window:
            jobs.append(TimedJob(round_.patch, round_.stamp, window, commit, False))
            held = held[commit:]
    return jobs


@dataclass
class Timetable:
    """The scheduler's decisions from stamps, registers and charges, one cycle at a time.

    The decision for a cycle sees the jobs that entered at least latency cycles earlier, and the
    predictions made from start and end rounds at least latency cycles earlier. Decisions are
    SETTLE + 1 cycles apart or more, so a packet never waits for the window manager's shared
    reader and the charge has no queue term. Record times use beats per round of the profile in
    the engine and a fixed wind-down, so they are an estimate. The placements, extras and
    revocations follow the scheduling chapter, except that no engine is ever held. A halted patch's
    revocation is flagged one cycle after the halt. An end round is registered one cycle after it
    leaves the ingress. From then until the final job is placed, the patch's last job is revoked
    whenever it holds the final job back, and a regular job of the patch placed latency - 1 or
    more cycles after the round leaves the ingress ends before the final job enters.
    """
    engines: int
    guaranteed: int = 12
    maximum: int = 32
    weights: dict = field(default_factory=dict)
    periods: dict = field(default_factory=dict)
    # P_CTRL.W and C by patch, for the first-job prediction and for play
    windows: dict = field(default_factory=dict)
    commits: dict = field(default_factory=dict)
    latency: int = 7
    beats: int = 4
    # restart legs 1 to 3 of the profile as (iterations, gamma)
    legs: list = field(default_factory=lambda: [(0, 0), (0, 0), (0, 0)])
    record_delay: int = 12
    predict: bool = True
    # start rounds predict their first jobs, and a passed prediction stays until its job is placed
    predict_starts: bool = True
    keep_passed: bool = True
    # an end round revokes its own patch's extras when they hold the final job back
    revoke_own_extras: bool = True
    # a regular job placed after its own end round is seen ends before the final job enters
    limit_to_own_end: bool = True
    own_prediction_ranks: bool = False
    # cycle from which a patch is halted (faulted or flushing), by patch
    halts: dict = field(default_factory=dict)
    # patches with the ordered-statistics pass, each with the most extras before the pass
    osd: dict = field(default_factory=dict)

    def play(self, rounds, horizon=None):
        """Jobs of every patch from its round arrivals, placed by run."""
        by_patch = {}
        for round_ in sorted(rounds, key=lambda r: r.stamp):
            by_patch.setdefault(round_.patch, []).append(round_)
        jobs = []
        for patch, own in by_patch.items():
            jobs += experiment_jobs(own, self.windows.get(patch, 8), self.commits.get(patch, 4))
        starts = [(r.patch, r.stamp) for r in rounds if r.start and not r.end]
        return self.run(jobs, horizon, starts)

    def first_round(self, patch, start):
        """Round part of a first-job prediction, None where the patch has none."""
        span = (self.windows.get(patch, 8) - 1) * self.periods.get(patch, 600)
        if not self.periods.get(patch, 600) or span >= PREDICTION_LIMIT:
            return None
        return start + span + FORM

    def run(self, jobs, horizon=None, starts=()):
        queues = {}
        for job in sorted(jobs, key=lambda j: j.stamp):
            queues.setdefault(job.patch, []).append(job)
        patches = set(queues) | {p for p, _ in starts}
        for p in patches:
            queues.setdefault(p, [])
        reserve = [0] * self.engines
        guaranteed_end = [0] * self.engines
        extras = [0] * self.engines
        passes = [False] * self.engines
        running = [None] * self.engines
        job_end = {p: 0 for p in patches}
        credit = {p: 0 for p in patches}
        # round part of each live prediction, the prediction itself is max(round part, job end)
        rounds = {}
        # end round part of each ending patch
        ending = {}
        # stamp of a start round, and end round part of an end round, of an experiment that
        # began while its patch was ending
        kept = {}
        kept_end = {}
        # start and end rounds by the first placement that sees them, latency cycles after they
        # are live, an end round ahead of a start round seen in the same cycle, and a final job
        # of one round marking a round with both flags
        events = [(job.stamp + END_LIVE + self.latency, 0, job.patch, job.stamp, job.window == 1)
                  for job in jobs if job.final]
        if self.predict_starts:
            events += [(stamp + END_LIVE + self.latency, 1, p, stamp, False) for p, stamp in starts]
        events.sort()
        # end rounds by the cycle they are registered
        ends = sorted((job.stamp + INGRESS + 1, job.patch, job.stamp) for job in jobs if job.final)
        # end round part of each registered end round, with the first placement whose stage 3
        # reads it, and each patch's last placed job
        flagged = {}
        last = {}
        heads = {p: 0 for p in queues}
        horizon = horizon or max([j.stamp for j in jobs] + [stamp for _, stamp in starts]) + 20 * DEADLINE
        settle = 0
        last_patch = -1
        self.made = []

        def halted(p, t):
            return p in self.halts and self.halts[p] <= t

        def head(p):
            if p in self.halts and heads[p] < len(queues[p]) and queues[p][heads[p]].placed is None \
                    and queues[p][heads[p]].stamp + FORM >= self.halts[p]:
                return None
            return queues[p][heads[p]] if heads[p] < len(queues[p]) else None

        def prediction(p):
            return max(rounds[p], job_end[p])

        def alive(p, t):
            return p in rounds and (self.keep_passed or prediction(p) > t)

        def predict(p, t, round_part, kind):
            rounds[p] = round_part
            self.made.append((t, p, prediction(p), kind))

        def live(t):
            # a passed prediction reads as lying at the placement cycle, ahead of every later one
            return {p: max(prediction(p), t) for p in rounds if alive(p, t)}

        def held_back(job):
            p = job.patch
            return self.revoke_own_extras and p in flagged and last.get(p) is job and \
                job_end[p] > flagged[p][0]

        def release(t):
            # a halted patch's job gives up its extras, but keeps its guaranteed iterations, and so
            # does a job whose extras would hold its own patch's final job back
            for e in range(self.engines):
                job = running[e]
                if job is None or not (extras[e] or passes[e]) or reserve[e] <= t + REVOKE or \
                        not (halted(job.patch, t - 1) or held_back(job)):
                    continue
                reserve[e] = max(t + REVOKE, guaranteed_end[e] + UNLOAD)
                extras[e] = 0
                passes[e] = False
                job_end[job.patch] = job.job_end = reserve[e] + WIND_DOWN
                job.revoked = t
                self.finish(job)
                return True
            return False

        def urgent(job, t):
            spare = job.deadline - t - charge(job.window, self.guaranteed, 0) - WIND_DOWN - MARGIN
            return spare <= REVOKE + MARGIN

        for t in range(horizon):
            for p in queues:
                job = head(p)
                if job is not None and job.entry is None and job.stamp + FORM <= t and job_end[p] <= t:
                    job.entry = t
            while ends and ends[0][0] <= t:
                _, p, stamp = ends.pop(0)
                if not halted(p, t):
                    flagged[p] = (stamp + FORM, stamp + INGRESS + self.latency - 1)
            while events and events[0][0] <= t:
                _, kind, p, stamp, single = events.pop(0)
                if halted(p, t):
                    continue
                if kind == 0 and p in ending and (single or p in kept) and self.predict_starts:
                    kept_end[p] = stamp + FORM
                elif kind == 0:
                    # a live regular prediction stays when its round part is earlier
                    if not (alive(p, t) and rounds[p] < stamp + FORM):
                        predict(p, t, stamp + FORM, "final")
                    ending[p] = stamp + FORM
                elif p in ending:
                    kept[p] = stamp
                elif self.first_round(p, stamp) is not None:
                    predict(p, t, self.first_round(p, stamp), "first")
            # a halted patch's prediction still limits the placements of the next latency cycles
            for p in list(rounds):
                if not alive(p, t) or halted(p, t - self.latency - 1):
                    del rounds[p]
            for p in list(ending):
                if halted(p, t):
                    del ending[p]
            for p in list(flagged):
                if halted(p, t):
                    del flagged[p]
            for p in list(kept) + list(kept_end):
                if halted(p, t):
                    kept.pop(p, None)
                    kept_end.pop(p, None)
            if settle:
                settle -= 1
                continue
            # a halted patch's revocation goes ahead of placements and other revocations
            if release(t):
                settle = SETTLE
                continue
            waiting = [head(p) for p in queues if head(p) is not None and head(p).entry is not None
                       and head(p).entry + self.latency <= t]
            if not waiting:
                if all(head(p) is None for p in queues) and not events and \
                        not any(running[e] and (extras[e] or passes[e]) and job_end[running[e].patch] > t
                                for e in range(self.engines)):
                    break
                continue
            # earliest deadline, then round-robin from the patch after the last one placed
            job = min(waiting, key=lambda j: (j.deadline, (j.patch - last_patch - 1) % 16))
            # an engine opens for the next packet while it unloads
            eligible = [e for e in range(self.engines) if reserve[e] - LOAD_OVERLAP <= t]
            if eligible:
                engine = eligible[0]
                entered = sum(1 for p in queues if head(p) is not None and head(p).entry is not None
                              and head(p).entry < t)
                own_end = None
                if not job.final and self.limit_to_own_end and job.patch in flagged and \
                        flagged[job.patch][1] <= t:
                    own_end = flagged[job.patch][0]
                extra, osd = self.extra(job, t, engine, reserve, credit, live(t), entered > 1, own_end)
                spent = extra + (osd_credit(job.window) if osd else 0)
                credit[job.patch] = min(CREDIT_CAP, credit[job.patch] + self.weights.get(job.patch, 0)) - spent
                job.placed, job.engine, job.extra, job.osd = t, engine, extra, osd
                reserve[engine] = t + charge(job.window, self.guaranteed, extra, osd)
                guaranteed_end[engine] = t + LOAD + self.guaranteed * slot_cycles(job.window) + PIPE
                extras[engine] = extra
                passes[engine] = osd
                running[engine] = job
                last[job.patch] = job
                job_end[job.patch] = job.job_end = reserve[engine] + WIND_DOWN
                rounds.pop(job.patch, None)
                period = self.periods.get(job.patch, 600)
                if job.final:
                    ending.pop(job.patch, None)
                    # the end round of an experiment begun while ending keeps its cut and limit
                    if flagged.get(job.patch, (None,))[0] == job.stamp + FORM:
                        del flagged[job.patch]
                    # an experiment that began while ending is predicted from this placement
                    first = self.first_round(job.patch, kept.pop(job.patch)) if job.patch in kept else None
                    if job.patch in kept_end:
                        ending[job.patch] = kept_end.pop(job.patch)
                        predict(job.patch, t, min(ending[job.patch], first or ending[job.patch]), "final")
                    elif first is not None:
                        predict(job.patch, t, first, "first")
                elif job.patch in ending:
                    # an ending patch's next job is the earlier of a regular one and the final one
                    end_round = ending[job.patch]
                    regular = job.stamp + job.commit * period + FORM if period else end_round
                    predict(job.patch, t, min(regular, end_round), "ending")
                elif period and job.commit * period < PREDICTION_LIMIT:
                    predict(job.patch, t, job.stamp + job.commit * period + FORM, "regular")
                heads[job.patch] += 1
                last_patch = job.patch
                self.finish(job)
                settle = SETTLE
                continue
            candidates = [e for e in range(self.engines)
                          if (extras[e] or passes[e]) and guaranteed_end[e] <= t and reserve[e] > t + REVOKE]
            if not urgent(job, t) or not candidates:
                continue
            # one decision revokes an engine for every urgent job beyond the engines ending soon
            needed = sum(1 for other in waiting if urgent(other, t + JOINT_WINDOW))
            soon = sum(1 for r in reserve if r <= t + REVOKE)
            if needed <= soon:
                continue
            victims = sorted(candidates, key=lambda e: (-reserve[e], e))[:needed - soon]
            for victim in victims:
                reserve[victim] = t + REVOKE
                extras[victim] = 0
                passes[victim] = False
                cut = running[victim]
                job_end[cut.patch] = cut.job_end = t + REVOKE + WIND_DOWN
                cut.revoked = t
                self.finish(cut)
            settle = SETTLE
        return jobs

    def extra(self, job, t, engine, reserve, credit, predicted, others_waiting, own_end=None):
        """Extras and pass of a placement: the pass when it fits with no extras, then the most
        extras that still fit beside it, or extras alone when the pass does not fit. An own_end,
        the end round part of the placed patch, must stay free of the job and its wind-down."""
        if others_waiting:
            return 0, False
        base = charge(job.window, self.guaranteed, 0)
        credit_now = min(CREDIT_CAP, credit[job.patch] + self.weights.get(job.patch, 0))
        spare = job.deadline - t - base - WIND_DOWN - MARGIN
        if own_end is not None:
            spare = min(spare, own_end - WIND_DOWN - t - base - MARGIN)
        # the placed patch's own prediction is that of the job being placed and takes no rank
        ranked = sorted((time, p) for p, time in predicted.items() if time >= t and self.predict
                        and (p != job.patch or self.own_prediction_ranks))
        for rank, (time, patch) in enumerate(ranked, 1):
            covering = sum(1 for r in reserve if r <= time)
            if rank >= covering and patch != job.patch:
                spare = min(spare, time - t - base - MARGIN)
                break
        headroom = self.maximum - self.guaranteed
        pass_cycles = osd_cycles(job.window)
        if job.patch in self.osd and spare >= pass_cycles and credit_now >= osd_credit(job.window):
            limit = min(credit_now - osd_credit(job.window), headroom, self.osd[job.patch],
                        extras_within(job.window, spare - pass_cycles))
            return max(limit, 0), True
        limit = min(credit_now, headroom, extras_within(job.window, spare))
        return max(limit, 0), False

    def finish(self, job):
        """Iterations and record time from the engine's own pace."""
        step = max(self.beats * job.window, PIPE)
        switch = job.window + SWITCH_BASE
        start = job.placed + LOAD
        budget = self.guaranteed + job.extra

        def elapsed(iterations):
            return iterations * step + switches(self.legs, self.guaranteed, budget, iterations) * switch

        runs = budget if job.converges is None else min(job.converges, budget)
        if job.revoked is not None:
            done = 0
            while done < budget and start + elapsed(done + 1) <= job.revoked:
                done += 1
            runs = min(runs, max(done, self.guaranteed))
        job.iterations = runs
        job.record = start + elapsed(runs) + PIPE + UNLOAD + self.record_delay
