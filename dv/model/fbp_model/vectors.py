import numpy as np

FLIT_W = 128
HISTORY_FLITS = 14
MASK_128 = (1 << FLIT_W) - 1


def bits_to_int(bits):
    value = 0
    for k in np.flatnonzero(np.asarray(bits, np.uint8)):
        value |= 1 << int(k)
    return value


def split_flits(value, count):
    return [(value >> (FLIT_W * k)) & MASK_128 for k in range(count)]


def slot_tag(tag):
    return (tag.profile << 9) | (tag.phase << 6) | (tag.since_start << 3) | tag.since_swap


def job_flits(job):
    """Job packet as 128-bit flit values, header first."""
    header = (job.patch | (job.epoch << 4) | ((job.start & 0xFFFF) << 12) | (job.window << 28) | (job.commit << 32)
              | (int(job.final) << 36) | ((job.deadline & 0xFFFF) << 37))
    tags = 0
    for s, tag in enumerate(job.tags):
        tags |= slot_tag(tag) << (11 * s)
    words = -(-96 * job.window // FLIT_W)
    syndrome = bits_to_int(np.asarray(job.syndrome, np.uint8).reshape(-1))
    enable = bits_to_int(np.asarray(job.enable, np.uint8).reshape(-1))
    history = bits_to_int(np.asarray(job.history, np.uint8).reshape(-1))
    return [header, tags] + split_flits(syndrome, words) + split_flits(enable, words) + split_flits(history, HISTORY_FLITS)


ENGINE_MASK = 0x3 << 41


def result_flits(result):
    """Result packet as (flit value, don't-care mask) pairs, header first."""
    job = result.job
    header = (job.patch | (job.epoch << 4) | ((job.start & 0xFFFF) << 12) | (job.commit << 28) | (int(job.final) << 32)
              | (result.iterations << 33) | (int(result.converged) << 39) | (int(result.revoked) << 40)
              | ((job.deadline & 0xFFFF) << 43))
    mask = ENGINE_MASK
    for s in range(8):
        if s < job.window:
            tag = job.tags[s]
            header |= ((tag.profile << 3) | tag.phase) << (64 + 5 * s)
        else:
            mask |= 0x1F << (64 + 5 * s)
    rows = -(-288 * job.commit // FLIT_W)
    decision = bits_to_int(np.asarray(result.decision, np.uint8).reshape(-1))
    return [(header, mask)] + [(f, 0) for f in split_flits(decision, rows)]


def write_lines(path, title, lines):
    with open(path, "w") as f:
        f.write(f"# {title}\n")
        for line in lines:
            f.write(line + "\n")


def write_engine_case(directory, title, config, words, results):
    """Engine vector files of one case: config.txt, profile.txt, jobs.txt and results.txt."""
    directory.mkdir(parents=True, exist_ok=True)
    write_lines(directory / "config.txt", title, [" ".join(f"{k} {v}" for k, v in config.items())])
    write_lines(directory / "profile.txt", title, [f"{a:08x} {d:016x}" for a, d in words])
    jobs, expected = [], []
    for result in results:
        flits = job_flits(result.job)
        jobs += [f"{int(k == len(flits) - 1)} {f:032x}" for k, f in enumerate(flits)]
        flits = result_flits(result)
        expected += [f"{int(k == len(flits) - 1)} {f:032x} {m:032x}" for k, (f, m) in enumerate(flits)]
    write_lines(directory / "jobs.txt", title, jobs)
    write_lines(directory / "results.txt", title, expected)


def frame_record(record, latency=0, late=False):
    return (record.patch | ((record.first_round & 0xFFFF) << 4) | (record.rounds << 20) | (record.observables << 24)
            | (int(record.failed) << 26) | (int(late) << 27) | (int(record.final) << 28) | (record.iterations << 30)
            | ((latency & 0xFFFF) << 38))


def round_beats(patch, round_number, start, end, outcomes, reserved=0):
    """Five (tuser, tdata) beats of one round packet, checks 64 b to 64 b + 63 in beat b."""
    user = (patch & 0xF) | ((round_number & 0xFFFF) << 4) | (int(start) << 20) | (int(end) << 21) | (reserved << 22)
    bits = np.zeros(320, np.uint8)
    bits[:len(outcomes)] = outcomes
    return [(user, bits_to_int(bits[64 * b:64 * b + 64])) for b in range(5)]


RECORD_TIMING_MASK = (0xFFFF << 38) | (1 << 27)


def write_top_case(directory, title, config_lines, words, packets, records):
    """Top-level vector files: config.txt, profile.txt, rounds.txt and records.txt."""
    directory.mkdir(parents=True, exist_ok=True)
    write_lines(directory / "config.txt", title, config_lines)
    write_lines(directory / "profile.txt", title, [f"{a:08x} {d:016x}" for a, d in words])
    lines = []
    for packet in packets:
        beats = round_beats(*packet)
        lines += [f"{int(k == 4)} {u:06x} {d:016x}" for k, (u, d) in enumerate(beats)]
    write_lines(directory / "rounds.txt", title, lines)
    write_lines(directory / "records.txt", title, [f"{frame_record(r):016x} {RECORD_TIMING_MASK:016x}" for r in records])
