from dataclasses import dataclass, field

LOAD = 35
UNLOAD = 37
PIPE = 16
WIND_DOWN = 67
MARGIN = 8
FORM = 272
REVOKE = PIPE + UNLOAD
SETTLE = 8
DEADLINE = 2400
CREDIT_CAP = 32


def slot_cycles(window):
    return max(8 * window, 16)


def charge(window, guaranteed, extra):
    return LOAD + (guaranteed + extra) * slot_cycles(window) + PIPE + UNLOAD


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
    revoked: int = None
    iterations: int = None
    # cycle at which the record is offered, from the actual engine time
    record: int = None

    @property
    def deadline(self):
        return self.stamp + DEADLINE


@dataclass
class Timetable:
    """The scheduler's decisions from stamps, registers and charges, one cycle at a time.

    The decision for a cycle sees the jobs that entered at least latency cycles earlier. Record
    times use beats per round of the profile in the engine and a fixed wind-down, so they are an
    estimate, unlike the placements, extras and revocations.
    """
    engines: int
    guaranteed: int = 12
    maximum: int = 32
    weights: dict = field(default_factory=dict)
    periods: dict = field(default_factory=dict)
    latency: int = 7
    beats: int = 5
    record_delay: int = 12
    predict: bool = True
    # cycle from which a patch is halted (faulted or flushing), by patch
    halts: dict = field(default_factory=dict)

    def run(self, jobs, horizon=None):
        queues = {}
        for job in sorted(jobs, key=lambda j: j.stamp):
            queues.setdefault(job.patch, []).append(job)
        reserve = [0] * self.engines
        guaranteed_end = [0] * self.engines
        extras = [0] * self.engines
        running = [None] * self.engines
        job_end = {p: 0 for p in queues}
        credit = {p: 0 for p in queues}
        predicted = {}
        heads = {p: 0 for p in queues}
        horizon = horizon or max(j.stamp for j in jobs) + 20 * DEADLINE
        settle = 0
        last_patch = -1

        def halted(p, t):
            return p in self.halts and self.halts[p] <= t

        def head(p):
            if p in self.halts and heads[p] < len(queues[p]) and queues[p][heads[p]].placed is None \
                    and queues[p][heads[p]].stamp + FORM >= self.halts[p]:
                return None
            return queues[p][heads[p]] if heads[p] < len(queues[p]) else None

        def release(t):
            # a halted patch's job gives up its extras, but keeps its guaranteed iterations
            for e in range(self.engines):
                job = running[e]
                if job is None or not extras[e] or not halted(job.patch, t) or reserve[e] <= t + REVOKE:
                    continue
                reserve[e] = max(t + REVOKE, guaranteed_end[e] + UNLOAD)
                extras[e] = 0
                job_end[job.patch] = reserve[e] + WIND_DOWN
                job.revoked = t
                self.finish(job)
                return True
            return False

        for t in range(horizon):
            for p in queues:
                job = head(p)
                if job is not None and job.entry is None and job.stamp + FORM <= t and job_end[p] <= t:
                    job.entry = t
            for p in list(predicted):
                if predicted[p] <= t:
                    del predicted[p]
            if settle:
                settle -= 1
                continue
            waiting = [head(p) for p in queues if head(p) is not None and head(p).entry is not None
                       and head(p).entry + self.latency <= t]
            if not waiting:
                if release(t):
                    settle = SETTLE
                elif all(head(p) is None for p in queues) and \
                        not any(running[e] and extras[e] and job_end[running[e].patch] > t
                                for e in range(self.engines)):
                    break
                continue
            # earliest deadline, then round-robin from the patch after the last one placed
            job = min(waiting, key=lambda j: (j.deadline, (j.patch - last_patch - 1) % 16))
            eligible = [e for e in range(self.engines) if reserve[e] <= t]
            if eligible:
                engine = eligible[0]
                entered = sum(1 for p in queues if head(p) is not None and head(p).entry is not None
                              and head(p).entry < t)
                extra = self.extra(job, t, engine, reserve, credit, predicted, entered > 1)
                credit[job.patch] = min(CREDIT_CAP, credit[job.patch] + self.weights.get(job.patch, 0)) - extra
                job.placed, job.engine, job.extra = t, engine, extra
                reserve[engine] = t + charge(job.window, self.guaranteed, extra)
                guaranteed_end[engine] = t + LOAD + self.guaranteed * slot_cycles(job.window) + PIPE
                extras[engine] = extra
                running[engine] = job
                job_end[job.patch] = reserve[engine] + WIND_DOWN
                predicted.pop(job.patch, None)
                period = self.periods.get(job.patch, 600)
                if not job.final and period:
                    predicted[job.patch] = max(job.stamp + job.commit * period + FORM, job_end[job.patch])
                heads[job.patch] += 1
                last_patch = job.patch
                self.finish(job)
                settle = SETTLE
                continue
            spare = job.deadline - t - charge(job.window, self.guaranteed, 0) - WIND_DOWN - MARGIN
            candidates = [e for e in range(self.engines)
                          if extras[e] and guaranteed_end[e] <= t and reserve[e] > t + REVOKE]
            if any(r <= t + REVOKE for r in reserve) or spare > REVOKE + MARGIN or not candidates:
                if release(t):
                    settle = SETTLE
                continue
            victim = max(candidates, key=lambda e: (reserve[e], -e))
            reserve[victim] = t + REVOKE
            extras[victim] = 0
            cut = running[victim]
            job_end[cut.patch] = t + REVOKE + WIND_DOWN
            if cut.patch in predicted:
                predicted[cut.patch] = max(cut.stamp + cut.commit * self.periods.get(cut.patch, 600) + FORM,
                                           job_end[cut.patch])
            cut.revoked = t
            self.finish(cut)
            settle = SETTLE
        return jobs

    def extra(self, job, t, engine, reserve, credit, predicted, others_waiting):
        step = slot_cycles(job.window)
        base = charge(job.window, self.guaranteed, 0)
        limit = min(min(CREDIT_CAP, credit[job.patch] + self.weights.get(job.patch, 0)), self.maximum - self.guaranteed)
        limit = min(limit, (job.deadline - t - base - WIND_DOWN - MARGIN) // step)
        if others_waiting:
            limit = 0
        # the placed patch's own prediction keeps its rank but sets no limit
        ranked = sorted((time, p) for p, time in predicted.items() if time > t and self.predict)
        for rank, (time, patch) in enumerate(ranked, 1):
            covering = sum(1 for r in reserve if r <= time)
            if rank >= covering and patch != job.patch:
                limit = min(limit, (time - t - base - MARGIN) // step)
                break
        return max(limit, 0)

    def finish(self, job):
        """Iterations and record time from the engine's own pace."""
        step = max(self.beats * job.window, 16)
        start = job.placed + LOAD
        budget = self.guaranteed + job.extra
        runs = budget if job.converges is None else min(job.converges, budget)
        if job.revoked is not None:
            done = (job.revoked - start) // step
            runs = min(runs, max(done, self.guaranteed))
        job.iterations = runs
        job.record = start + runs * step + PIPE + UNLOAD + self.record_delay
