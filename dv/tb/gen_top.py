#!/usr/bin/env python3
"""Profile images, round packets and expected frame-update records for the top-level testbench.

Every scenario file lists, in hexadecimal without prefix:
  C patch window commit weight [slot phase]   patch settings the test writes to P_CTRL, P_WEIGHT and
                                             P_PROFILE (slot 0 and phase 0 when left out)
  R patch experiment round start end d0..d4   one round packet, check 64 b + i in bit i of d<b>
  E patch experiment first rounds observables failed iterations final   the record with guaranteed iterations only
  O patch experiment job node iterations failed observables next   one record the job may report at that node
  S patch experiment round slot phase index   a swap to slot and phase at round, the index-th of the experiment
Packets and records of one patch are listed in order. A patch with a weight above zero may run any
number of iterations from the guaranteed count to MAXIMUM, so each job of an experiment has one node
per distinct committed history that later jobs read, node 0 for the first job, and an O line for every
count the job may report there. A patch with weight zero runs the guaranteed iterations only.
"""
import argparse
import multiprocessing
import os
import pathlib
import shlex
import sys
import time

import numpy as np

DEFAULT_MODEL = pathlib.Path(__file__).resolve().parents[1] / "model"

SIZE = (9, 12)
P = 0.0
Q = 0.004
ALPHA = 12
GUARANTEED = 12
MAXIMUM = 32
MSG_WIDTH = 6
BEAT_BITS = 64
BEATS = 5
CHECKS = 288


def packet_words(outcomes):
    words = []
    for b in range(BEATS):
        value = 0
        for i in np.flatnonzero(outcomes[BEAT_BITS * b:BEAT_BITS * (b + 1)]):
            value |= 1 << int(i)
        words.append(value)
    return words


class Builder:
    def __init__(self, model_dir, seed):
        sys.path.insert(0, str(model_dir))
        from fbp_model import codes, compiler, detectors, noise, window
        self.detectors, self.noise, self.window = detectors, noise, window
        self.schedule = codes.honeycomb(*SIZE)
        self.models = {0: noise.build_error_model(self.schedule, P, Q),
                       1: noise.build_error_model(self.schedule, P, 3 * Q)}
        compiled = {0: compiler.compile_profile(self.models[0], alpha=ALPHA, seed=seed),
                    1: compiler.compile_profile(self.models[1], alpha=ALPHA + 1, legs=[(4, 8), (4, 4), (0, 0)],
                                                seed=seed)}
        self.words = {slot: compiler.image_words(profile, slot) for slot, profile in compiled.items()}
        self.profiles = compiler.read_image(self.words[0] + self.words[1])
        self.period = self.schedule.period
        self.decoders = {}
        self.cache = {}

    def decoder(self, guaranteed=GUARANTEED):
        if guaranteed not in self.decoders:
            self.decoders[guaranteed] = self.window.Decoder(self.profiles, MSG_WIDTH, guaranteed)
        return self.decoders[guaranteed]

    def outcomes(self, count, fill, rng):
        phases = [k % self.period for k in range(count)]
        if fill == "zero":
            return np.zeros((count, CHECKS), np.uint8)
        if fill == "ones":
            values = np.zeros((count, CHECKS), np.uint8)
            for k, phase in enumerate(phases):
                values[k, :self.schedule.check_count(phase)] = 1
            return values
        if fill == "dense":
            values = (rng.random((count, CHECKS)) < 0.5).astype(np.uint8)
            for k, phase in enumerate(phases):
                values[k, self.schedule.check_count(phase):] = 0
            return values
        return self.noise.sample_rounds(self.models[0], phases, rng).outcomes

    def formed(self, spec, outcomes):
        start, count = spec["start"], spec["rounds"]
        swap = spec.get("swap")
        selection = []
        profile, boundary = 0, start
        for k in range(count):
            if swap and k == swap[0]:
                profile, boundary = swap[1], start + k
            selection.append((start + k, profile, k % self.period, boundary))
        return self.detectors.form_rounds(self.profiles, selection, {start + k: outcomes[k] for k in range(count)},
                                          start)

    def tree(self, patch, spec, outcomes, maximum):
        decoder = self.decoder(spec.get("guaranteed", GUARANTEED))
        return self.window.outcome_tree(decoder, self.formed(spec, outcomes), spec["window"], spec["commit"],
                                        maximum, patch=patch)

    def unconverged(self, patch, spec, rng, maximum):
        """One flipped check in the last round of every window, a check that min-sum never resolves there."""
        count = spec["rounds"]
        lasts = [position + size - 1 for position, size, _, _ in
                 self.window.job_frames(count, spec["window"], spec["commit"])]
        low = min(self.schedule.check_count(k) for k in range(self.period))
        for _ in range(40):
            check = int(rng.integers(low))
            outcomes = np.zeros((count, CHECKS), np.uint8)
            outcomes[lasts, check] = 1
            levels = self.tree(patch, spec, outcomes, maximum)
            if all(o.failed for level in levels for node in level.nodes for o in node):
                return outcomes, levels
        raise ValueError(f"patch {patch}: no check found that keeps every job from converging")

    def late_converging(self, patch, spec, rng, maximum):
        """Sampled rounds on which at least one job converges only in its extra iterations.

        The path taken is the one on which every job runs until it converges, as a job does when
        its reserved extras reach that far.
        """
        guaranteed = spec.get("guaranteed", GUARANTEED)
        for _ in range(200):
            outcomes = self.outcomes(spec["rounds"], "sampled", rng)
            levels = self.tree(patch, spec, outcomes, maximum)
            node, late = 0, 0
            for level in levels:
                outcome = level.nodes[node][-1]
                late += not outcome.failed and outcome.iterations > guaranteed
                node = outcome.next
            if late:
                return outcomes, levels
        raise ValueError(f"patch {patch}: no sampled experiment converges in its extras")

    def experiment(self, patch, index, spec, rng, maximum):
        """Packet, record and outcome lines of one experiment."""
        key = (patch, index, repr(sorted(spec.items())), maximum, repr(rng.bit_generator.state))
        if key in self.cache:
            lines, state = self.cache[key]
            rng.bit_generator.state = state
            return lines
        fill = spec.get("fill", "sampled")
        if fill == "unconverged":
            outcomes, levels = self.unconverged(patch, spec, rng, maximum)
        elif fill == "late_converging":
            outcomes, levels = self.late_converging(patch, spec, rng, maximum)
        else:
            outcomes = self.outcomes(spec["rounds"], fill, rng)
            levels = self.tree(patch, spec, outcomes, maximum)
        start, count, swap = spec["start"], spec["rounds"], spec.get("swap")
        lines = []
        if swap:
            lines.append(f"S {patch:x} {index:x} {(start + swap[0]) & 0xFFFF:x} {swap[1]:x} {swap[0] % self.period:x} "
                         f"{swap[0]:x}")
        for k in range(count):
            words = packet_words(outcomes[k])
            lines.append(f"R {patch:x} {index:x} {(start + k) & 0xFFFF:x} {int(k == 0)} {int(k == count - 1)} "
                         + " ".join(f"{w:x}" for w in words))
        for r in self.window.guaranteed_path(levels, patch):
            lines.append(f"E {patch:x} {index:x} {r.first_round & 0xFFFF:x} {r.rounds:x} {r.observables:x} "
                         f"{int(r.failed)} {r.iterations:x} {int(r.final)}")
        for job, level in enumerate(levels):
            for node, listed in enumerate(level.nodes):
                for o in listed:
                    lines.append(f"O {patch:x} {index:x} {job:x} {node:x} {o.iterations:x} {int(o.failed)} "
                                 f"{o.observables:x} {o.next:x}")
        self.cache[key] = (lines, rng.bit_generator.state)
        return lines


def experiments(count, start, rounds, **extra):
    return [dict(start=start + 0x111 * p, rounds=rounds, window=8, commit=4, **extra) for p in range(count)]


def scenarios():
    """Patch settings and experiments of every scenario file."""
    s = {}
    s["one_patch"] = {0: dict(window=8, commit=4, weight=0, runs=[
        dict(start=0xFFF0, rounds=24, window=8, commit=4),
        dict(start=0x1234, rounds=13, window=8, commit=4)])}
    s["ingress_events"] = {p: dict(window=8, commit=4, weight=0, runs=[
        dict(start=0x100 * (p + 1), rounds=30, window=8, commit=4),
        dict(start=0x4000 + 0x100 * p, rounds=12, window=8, commit=4)]) for p in range(4)}
    s["eight_patches_one_engine"] = {p: dict(window=8, commit=4, weight=0, runs=[run])
                                     for p, run in enumerate(experiments(8, 0x200, 16))}
    load = experiments(8, 0xFFE0, 32)
    for p in (4, 5):
        load[p]["fill"] = "dense"
    s["four_engines_full_load"] = {p: dict(window=8, commit=4, weight=0, runs=[run]) for p, run in enumerate(load)}
    s["zero_and_saturated"] = {
        0: dict(window=8, commit=4, weight=0, runs=[dict(start=0x10, rounds=16, window=8, commit=4, fill="zero")]),
        1: dict(window=8, commit=4, weight=0, runs=[dict(start=0x20, rounds=16, window=8, commit=4, fill="ones")]),
        2: dict(window=8, commit=4, weight=0, runs=[dict(start=0x30, rounds=16, window=8, commit=4, fill="dense")]),
        3: dict(window=3, commit=2, weight=0, runs=[dict(start=0x40, rounds=11, window=3, commit=2, fill="zero")]),
        4: dict(window=2, commit=1, weight=0, runs=[dict(start=0x50, rounds=9, window=2, commit=1, fill="ones")]),
    }
    short = [(8, 4, 5), (8, 4, 1), (8, 4, 8), (8, 4, 9), (2, 1, 2), (4, 3, 3), (5, 2, 4), (3, 1, 1)]
    s["first_windows"] = {p: dict(window=w, commit=c, weight=0, runs=[
        dict(start=0x300 + 0x40 * p, rounds=n, window=w, commit=c)]) for p, (w, c, n) in enumerate(short)}
    flush = [(2, 1, 12), (3, 2, 10), (8, 7, 17), (2, 1, 3)]
    s["final_flush"] = {p: dict(window=w, commit=c, weight=0, runs=[
        dict(start=0x500 + 0x40 * p, rounds=n, window=w, commit=c)]) for p, (w, c, n) in enumerate(flush)}
    s["aligned_final_flush"] = {p: dict(window=8, commit=4, weight=0, runs=[run])
                                for p, run in enumerate(experiments(8, 0x700, 21))}

    base = experiments(8, 0x900, 24)
    quiet = {p: dict(window=8, commit=4, weight=4, runs=[dict(run)]) for p, run in enumerate(base)}
    quiet[0] = dict(window=8, commit=4, weight=0, runs=[dict(base[0], fill="zero")])
    s["early_finish_isolation_a"] = quiet
    noisy = {p: dict(v, runs=[dict(r) for r in v["runs"]]) for p, v in quiet.items()}
    noisy[0] = dict(window=8, commit=4, weight=0, runs=[dict(base[0], fill="dense")])
    s["early_finish_isolation_b"] = noisy

    s.update(noisy_isolation(base))

    plain = {p: dict(window=8, commit=4, weight=0, runs=[dict(run)]) for p, run in enumerate(base)}
    s["profile_swap_isolation_a"] = plain
    swapped = {p: dict(v, runs=[dict(r) for r in v["runs"]]) for p, v in plain.items()}
    swapped[0] = dict(window=8, commit=4, weight=0, runs=[dict(base[0], swap=(12, 1))])
    s["profile_swap_isolation_b"] = swapped
    s.update(noisy_swap_isolation(base))
    s.update(worst_case())
    s.update(prediction())
    s.update(revocation())
    s.update(patch_faults())
    s.update(fault_revocation())
    s.update(held_results())
    s.update(halt_prediction())
    s.update(flush_in_flight())
    s.update(credit_cap())
    s.update(gating())
    s.update(round_bursts())
    s.update(first_job_extras())
    s.update(own_extras())
    s.update(share_spacing())
    s.update(ending_experiments())
    return s


WEIGHT_MAX = 63


def noisy_isolation(base):
    """Every patch with a weight, patch 7 at the largest weight quiet against never converging."""
    calm = {p: dict(window=8, commit=4, weight=1, runs=[dict(run)]) for p, run in enumerate(base)}
    calm[7] = dict(window=8, commit=4, weight=WEIGHT_MAX, runs=[dict(base[7])])
    loud = {p: dict(v, runs=[dict(r) for r in v["runs"]]) for p, v in calm.items()}
    loud[7] = dict(window=8, commit=4, weight=WEIGHT_MAX, runs=[dict(base[7], fill="unconverged")])
    return {"noisy_patch_isolation_a": calm, "noisy_patch_isolation_b": loud}


def noisy_swap_isolation(base):
    """Patch 0 at the largest weight quiet against never converging and swapping to slot 1."""
    calm = {p: dict(window=8, commit=4, weight=2, runs=[dict(run)]) for p, run in enumerate(base)}
    calm[0] = dict(window=8, commit=4, weight=WEIGHT_MAX, runs=[dict(base[0])])
    loud = {p: dict(v, runs=[dict(r) for r in v["runs"]]) for p, v in calm.items()}
    loud[0] = dict(window=8, commit=4, weight=WEIGHT_MAX, runs=[dict(base[0], fill="unconverged", swap=(12, 1))])
    return {"noisy_swap_isolation_a": calm, "noisy_swap_isolation_b": loud}


def prediction():
    """Patch 0 never converging at the largest weight, patches 1 and 2 without extras, for the one-engine build."""
    return {"prediction_refuses_extra": {
        0: dict(window=8, commit=4, weight=WEIGHT_MAX, runs=[dict(start=0xB00, rounds=24, window=8, commit=4,
                                                                  fill="unconverged")]),
        1: dict(window=8, commit=4, weight=0, runs=[dict(start=0xB40, rounds=24, window=8, commit=4)]),
        2: dict(window=8, commit=4, weight=0, runs=[dict(start=0xB80, rounds=24, window=8, commit=4)])}}


def revocation():
    """Patches 0 to 3 never converging at the largest weight, patches 4 to 7 one final job of eight rounds each."""
    scenario = {p: dict(window=8, commit=4, weight=WEIGHT_MAX, runs=[dict(start=0xC00 + 0x40 * p, rounds=16, window=8,
                                                                          commit=4, fill="unconverged")])
                for p in range(4)}
    for p in range(4, 8):
        scenario[p] = dict(window=8, commit=4, weight=0, runs=[dict(start=0xC00 + 0x40 * p, rounds=8, window=8,
                                                                    commit=4)])
    return {"revocation_final_jobs": scenario}


def patch_faults():
    """Experiments cut short by a flush or a fault, each followed by one that must decode as if it came first."""
    def runs(start, *lengths):
        return [dict(start=start + 0x100 * k, rounds=n, window=8, commit=4) for k, n in enumerate(lengths)]

    return {
        "flush_states": {0: dict(window=8, commit=4, weight=0, runs=runs(0xD00, 24, 12)),
                         1: dict(window=8, commit=4, weight=0, runs=runs(0xD40, 10, 12)),
                         2: dict(window=8, commit=4, weight=0, runs=runs(0xD80, 24, 12))},
        "share_fault": {3: dict(window=8, commit=4, weight=0, runs=runs(0xE00, 20, 12))},
        "det_full_fault": {0: dict(window=8, commit=4, weight=0, runs=runs(0xE80, 20, 12))},
        "extras_converge": {p: dict(window=8, commit=4, weight=WEIGHT_MAX, runs=[
            dict(start=0xF00 + 0x40 * p, rounds=16, window=8, commit=4, guaranteed=EXTRAS_GUARANTEED,
                 fill="late_converging")]) for p in range(2)},
    }


EXTRAS_GUARANTEED = 2


def fault_revocation():
    """Patch 0 never converging at the largest weight and patch 1 without a weight, for the one-engine build."""
    return {"fault_revocation": {
        0: dict(window=8, commit=4, weight=WEIGHT_MAX, runs=[dict(start=0xD00, rounds=16, window=8, commit=4,
                                                                  fill="unconverged")]),
        1: dict(window=8, commit=4, weight=0, runs=[dict(start=0xD40, rounds=16, window=8, commit=4)])}}


def held_results():
    """Patches 0 to 3 never converging at the largest weight, patches 4 to 7 experiments of one final job each."""
    scenario = {p: dict(window=8, commit=4, weight=WEIGHT_MAX, runs=[dict(start=0x1400 + 0x40 * p, rounds=16, window=8,
                                                                          commit=4, fill="unconverged")])
                for p in range(4)}
    for p in range(4, 8):
        scenario[p] = dict(window=8, commit=4, weight=0, runs=[
            dict(start=0x1400 + 0x40 * p + 0x1000 * k, rounds=8, window=8, commit=4) for k in range(2)])
    return {"held_results": scenario}


def halt_prediction():
    """Patches 0 and 1 never converging at the largest weight, for the one-engine build."""
    return {"halt_prediction": {
        p: dict(window=8, commit=4, weight=WEIGHT_MAX, runs=[dict(start=0x1600 + 0x40 * p, rounds=16, window=8,
                                                                  commit=4, fill="unconverged")]) for p in range(2)}}


def flush_in_flight():
    """Patch 0 is flushed in its first experiment and runs a second one, patches 1 to 3 decode beside it."""
    scenario = {0: dict(window=8, commit=4, weight=0, runs=[dict(start=0x1800, rounds=24, window=8, commit=4),
                                                           dict(start=0x1A00, rounds=12, window=8, commit=4)])}
    for p in range(1, 4):
        scenario[p] = dict(window=8, commit=4, weight=0, runs=[dict(start=0x1800 + 0x40 * p, rounds=24, window=8,
                                                                    commit=4)])
    return {"flush_in_flight": scenario}


def credit_cap():
    """The rounds of aligned_final_flush with every patch at the largest weight, so every credit stays at its cap."""
    return {"aligned_final_flush_capped": {p: dict(window=8, commit=4, weight=WEIGHT_MAX, runs=[run])
                                           for p, run in enumerate(experiments(8, 0x700, 21))}}


def gating():
    """Jobs that reach an idle engine, for the one-engine build.

    Patch 0 of gated_wake_revoke never converges at the largest weight, so its first job reserves
    extras that patch 1's only job, a final one, must revoke.
    """
    return {
        "gated_first_flit": {0: dict(window=2, commit=1, weight=0, runs=[
            dict(start=0x1C00, rounds=10, window=2, commit=1)])},
        "gated_wake_revoke": {
            0: dict(window=8, commit=4, weight=WEIGHT_MAX, runs=[
                dict(start=0x1D00, rounds=16, window=8, commit=4, fill="unconverged"),
                dict(start=0x1E00, rounds=9, window=8, commit=4)]),
            1: dict(window=8, commit=4, weight=0, runs=[dict(start=0x1D40, rounds=8, window=8, commit=4)])},
    }


def gating_slots():
    """Patch 0 on the profile that the test writes into slot 1, patch 1 on slot 0."""
    return {"gated_profile_load": {
        0: dict(window=8, commit=4, weight=0, slot=1, phase=0, runs=[
            dict(start=0x1F00, rounds=12, window=8, commit=4)]),
        1: dict(window=4, commit=2, weight=0, slot=0, phase=0, runs=[
            dict(start=0x1F40, rounds=9, window=4, commit=2)])}}


def round_bursts():
    """Eight patches at W = 2 and C = 1, one experiment of eight rounds each, which the test sends in pairs."""
    return {"round_bursts": {p: dict(window=2, commit=1, weight=0, runs=[
        dict(start=0x2400 + 0x40 * p, rounds=8, window=2, commit=1)]) for p in range(8)}}


def first_job_extras():
    """Eight patches at the largest weight with one window and an end round, random syndromes that never converge."""
    return {"first_job_extras": {p: dict(window=8, commit=4, weight=WEIGHT_MAX, runs=[
        dict(start=0x2600 + 0x40 * p, rounds=9, window=8, commit=4, fill="dense")]) for p in range(8)}}


def own_extras():
    """Patch 4 with a weight and one window before its end round, beside patches 0 to 3 without one.

    Patch 4's random syndromes never converge. The tests time the rounds so that its job holds
    extras before its end round or is placed after it, and the jobs of patches 0 to 3 take every
    engine before its final job enters.
    """
    scenarios = {}
    for name, start, weight in (("own_extras_before_end", 0x2800, 20), ("own_extras_after_end", 0x2A00, WEIGHT_MAX)):
        scenario = {k: dict(window=8, commit=4, weight=0, runs=[dict(start=start + 0x40 * k, rounds=16, window=8,
                                                                     commit=4)]) for k in range(4)}
        scenario[4] = dict(window=8, commit=4, weight=weight, runs=[dict(start=start + 0x100, rounds=9, window=8,
                                                                         commit=4, fill="dense")])
        scenarios[name] = scenario
    return scenarios


SHARE_PATCH = 7
SHARE_ROUNDS = 80


def share_spacing():
    """Eight patches at W = 8 with experiments of eight rounds, each committed by one final job.

    Patch p's first experiment has p + 1 rounds, so that the experiments of different patches end in
    different rounds and their final jobs spread over the engines. The patch under test sends
    SHARE_ROUNDS rounds and the others four more, so that they still load the former at its last round.
    """
    scenario = {}
    for p in range(8):
        total = SHARE_ROUNDS + (0 if p == SHARE_PATCH else 4)
        lengths = [p + 1]
        while sum(lengths) < total:
            lengths.append(min(8, total - sum(lengths)))
        runs, start = [], 0x3000 + 0x100 * p
        for length in lengths:
            runs.append(dict(start=start, rounds=length, window=8, commit=4))
            start += length
        scenario[p] = dict(window=8, commit=4, weight=0, runs=runs)
    return {"share_spacing": scenario}


def ending_experiments():
    """Patch 7 ends an experiment and then sends a new one of one or two rounds before its final job is placed.

    Patches 0 to 6 never converge at the largest weight. Patch 7 sends a round with start and end,
    or a start round and an end round, after its end round, and the test times them so that both
    arrive while its final job waits.
    """
    scenarios = {}
    for name, base, first_rounds, second_rounds in (("ending_experiment_single", 0x3000, 9, 1),
                                                    ("ending_experiment_pair", 0x3400, 13, 2)):
        scenario = {p: dict(window=8, commit=4, weight=WEIGHT_MAX, runs=[
            dict(start=base + 0x40 * p, rounds=20, window=8, commit=4, fill="unconverged")]) for p in range(7)}
        scenario[7] = dict(window=8, commit=4, weight=WEIGHT_MAX, runs=[
            dict(start=base + 0x200, rounds=first_rounds, window=8, commit=4),
            dict(start=base + 0x300, rounds=second_rounds, window=8, commit=4)])
        scenarios[name] = scenario
    return scenarios


def worst_case():
    """Eight patches that never converge at the largest weight, seven windows each."""
    return {"worst_case": {p: dict(window=8, commit=4, weight=WEIGHT_MAX, runs=[dict(run, fill="unconverged")])
                           for p, run in enumerate(experiments(8, 0xA00, 32))}}


# parameter range and color-code scenarios

COLOR_SLOT = 2
PHASE_COUNT = 6
HONEYCOMB_SLOT = 0


def add_color_profile(builder, seed):
    """Compile the period-6 color code into slot 2 beside the two honeycomb profiles."""
    from fbp_model import codes, compiler
    schedule = codes.floquet_color(*SIZE)
    model = builder.noise.build_error_model(schedule, P, Q)
    profile = compiler.compile_profile(model, alpha=ALPHA, seed=seed)
    builder.words[COLOR_SLOT] = compiler.image_words(profile, COLOR_SLOT)
    builder.profiles = compiler.read_image([w for slot in sorted(builder.words) for w in builder.words[slot]])
    builder.code_models = {0: builder.models[0], 1: builder.models[1], COLOR_SLOT: model}


def selected_rounds(spec, selection):
    """Slot and phase of every round, and the selection that is active after the experiment.

    The experiment starts at the active selection, a swap gives the rest of it the new slot from its
    starting phase, and that selection stays active for the next experiment.
    """
    slot, first_phase = selection
    rounds = []
    swap = spec.get("swap")
    for k in range(spec["rounds"]):
        if swap and k == swap[0]:
            slot, first_phase = swap[1], swap[2]
            origin = k
        elif k == 0:
            origin = 0
        rounds.append((slot, (first_phase + k - origin) % PHASE_COUNT, origin))
    return rounds, (slot, first_phase)


def code_outcomes(builder, rounds, fill, rng):
    """Check outcomes of each round from the error model of its slot's code."""
    outcomes = np.zeros((len(rounds), CHECKS), np.uint8)
    start = 0
    while start < len(rounds):
        slot = rounds[start][0]
        end = start
        while end < len(rounds) and rounds[end][0] == slot:
            end += 1
        model = builder.code_models[slot]
        phases = [phase for _, phase, _ in rounds[start:end]]
        if fill == "zero":
            pass
        elif fill == "dense":
            for k, phase in enumerate(phases):
                count = model.schedule.check_count(phase)
                outcomes[start + k, :count] = rng.random(count) < 0.5
        else:
            outcomes[start:end] = builder.noise.sample_rounds(model, phases, rng).outcomes
        start = end
    return outcomes


def param_experiment(builder, patch, index, spec, selection, msg_width, rng):
    """Packet, swap and record lines of one experiment with its own slot and starting phase."""
    start, count = spec["start"], spec["rounds"]
    rounds, after = selected_rounds(spec, selection)
    outcomes = code_outcomes(builder, rounds, spec.get("fill", "sampled"), rng)
    chosen = [(start + k, slot, phase, start + origin) for k, (slot, phase, origin) in enumerate(rounds)]
    formed = builder.detectors.form_rounds(builder.profiles, chosen, {start + k: outcomes[k] for k in range(count)},
                                           start)
    decoder = builder.window.Decoder(builder.profiles, msg_width, GUARANTEED)
    levels = builder.window.outcome_tree(decoder, formed, spec["window"], spec["commit"], GUARANTEED, patch=patch)
    lines = []
    swap = spec.get("swap")
    if swap:
        lines.append(f"S {patch:x} {index:x} {(start + swap[0]) & 0xFFFF:x} {swap[1]:x} {swap[2]:x} {swap[0]:x}")
    for k in range(count):
        words = packet_words(outcomes[k])
        lines.append(f"R {patch:x} {index:x} {(start + k) & 0xFFFF:x} {int(k == 0)} {int(k == count - 1)} "
                     + " ".join(f"{w:x}" for w in words))
    for r in builder.window.guaranteed_path(levels, patch):
        lines.append(f"E {patch:x} {index:x} {r.first_round & 0xFFFF:x} {r.rounds:x} {r.observables:x} "
                     f"{int(r.failed)} {r.iterations:x} {int(r.final)}")

    # weight 0, so every job has exactly one outcome, its guaranteed iterations
    for job, level in enumerate(levels):
        for node, listed in enumerate(level.nodes):
            for o in listed:
                lines.append(f"O {patch:x} {index:x} {job:x} {node:x} {o.iterations:x} {int(o.failed)} "
                             f"{o.observables:x} {o.next:x}")
    return lines, after


def in_passes(items, patches):
    """Items spread over the patches, one per patch and pass."""
    return [items[k:k + patches] for k in range(0, len(items), patches)]


def param_scenarios(patches, window):
    """Scenarios of the parameter range for a build with the given patches and largest window.

    Each patch gets window, commit, weight, slot, phase and its experiments. A name with a pass
    number is one of several scenarios that a test runs in turn without reset.
    """
    s = {}
    depth = max(1, window // 2)

    load = {}
    for p in range(patches):
        runs = [dict(start=0x2000 + 0x123 * p, rounds=4 * window + 3, window=window, commit=depth),
                dict(start=0x6000 + 0x45 * p, rounds=window + 1, window=window, commit=depth)]
        # dense syndromes do not converge, so their records show the message width
        if p == patches - 1:
            runs[0]["fill"] = "dense"
        load[p] = dict(window=window, commit=depth, weight=0, slot=0, phase=0, runs=runs)
    s["param_load"] = load

    # every commit depth of every window length, with normal windows and a final job
    pairs = [(w, c) for w in range(2, window + 1) for c in range(1, w)]
    for number, group in enumerate(in_passes(pairs, patches)):
        s[f"window_sweep_{number}"] = {
            p: dict(window=w, commit=c, weight=0, slot=0, phase=0,
                    runs=[dict(start=0x3000 + 0x100 * number + 0x20 * p, rounds=2 * w + c + 1, window=w, commit=c)])
            for p, (w, c) in enumerate(group)}

    # honeycomb and color-code patches side by side, each starting at its own phase
    mix = {}
    for p in range(patches):
        slot = COLOR_SLOT if p % 2 else HONEYCOMB_SLOT
        mix[p] = dict(window=window, commit=depth, weight=0, slot=slot, phase=p % PHASE_COUNT, runs=[
            dict(start=0xFFC0 + 0x31 * p, rounds=5 * window + 2, window=window, commit=depth)])
    s["color_mix"] = mix

    # each patch swaps to the other code in mid-run and starts its next experiment there
    swap = {}
    for p in range(patches):
        first, second = (HONEYCOMB_SLOT, COLOR_SLOT) if p % 2 == 0 else (COLOR_SLOT, HONEYCOMB_SLOT)
        offset = 2 * window + 3 + p % 3
        rounds = offset + 2 * window + 1
        swap[p] = dict(window=window, commit=depth, weight=0, slot=first, phase=(3 * p) % PHASE_COUNT, runs=[
            dict(start=0x700 + 0x80 * p, rounds=rounds, window=window, commit=depth,
                 swap=(offset, second, (p + 1) % PHASE_COUNT)),
            dict(start=0x7A00 + 0x80 * p, rounds=window + 4, window=window, commit=depth)])
    s["code_swap"] = swap

    # a color-code experiment from each of the six starting phases, with commit depths that
    # move the window starts through every phase
    length = min(window, PHASE_COUNT)
    items = [(phase, 1 + phase % (length - 1)) for phase in range(PHASE_COUNT)]
    for number, group in enumerate(in_passes(items, patches)):
        s[f"color_phases_{number}"] = {
            p: dict(window=length, commit=c, weight=0, slot=COLOR_SLOT, phase=phase,
                    runs=[dict(start=0x1100 + 0x40 * phase, rounds=2 * PHASE_COUNT + length, window=length,
                               commit=c)])
            for p, (phase, c) in enumerate(group)}

    # swaps to each starting phase other than 0, none of them at a window start
    if patches >= 5 and window == 8:
        swaps = [(13, 2, 1), (14, 1, 2), (15, 2, 3), (17, 1, 4), (18, 2, 5)]
        s["swap_phases"] = {
            p: dict(window=8, commit=4, weight=0, slot=HONEYCOMB_SLOT, phase=p, runs=[
                dict(start=0x5100 + 0x80 * p, rounds=offset + 17, window=8, commit=4, swap=(offset, slot, phase))])
            for p, (offset, slot, phase) in enumerate(swaps)}
    return s


def write_param_scenarios(builder, args, out, title, chosen=None):
    listed = param_scenarios(args.patches, args.window) if chosen is None else chosen
    for name, patches in listed.items():
        if args.only and name not in args.only and name.rsplit("_", 1)[0] not in args.only:
            continue
        if chosen is not None and not fits(patches, args):
            continue
        lines = []
        for patch, setting in sorted(patches.items()):
            lines.append(f"C {patch:x} {setting['window']:x} {setting['commit']:x} {setting['weight']:x} "
                         f"{setting['slot']:x} {setting['phase']:x}")
            rng = np.random.default_rng([args.seed, patch, 0x5A])
            selection = (setting["slot"], setting["phase"])
            for index, spec in enumerate(setting["runs"]):
                experiment, selection = param_experiment(builder, patch, index, spec, selection, args.msg_width, rng)
                lines += experiment
        with open(out / f"{name}.txt", "w") as f:
            f.write(f"# {title}\n")
            f.write("\n".join(lines) + "\n")
        records = sum(1 for line in lines if line.startswith("E"))
        print(f"{out / name}.txt: {len(patches)} patches, {records} records")


# full-size profiles, written to the folder full of the vectors

FULL_SIZE = (12, 18)
FULL_COLOR_SIZE = (12, 24)
FULL_STEPS = 400000
FULL_IMAGE = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases" / "honeycomb_12x18_profile.txt"


def read_words(path, slot):
    """Address and data pairs of a stored image, moved to the given slot."""
    words = []
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        address, data = (int(field, 16) for field in line.split())
        words.append(((address & ~(3 << 20)) | (slot << 20), data))
    return words


def compile_full_profile(model_dir, seed, path, limit=None, banks=None):
    """Compile the 12x18 honeycomb profile once and store it, because the annealing takes minutes."""
    sys.path.insert(0, str(model_dir))
    from fbp_model import codes, compiler, noise
    limit = limit or compiler.MAX_BEATS
    banks = banks or compiler.BANKS
    start = time.time()
    model = noise.build_error_model(codes.honeycomb(*FULL_SIZE), P, Q)
    profile = compiler.compile_profile(model, alpha=ALPHA, seed=seed, steps=FULL_STEPS, limit=limit, banks=banks,
                                       log=print)
    beats = sorted({len(phase.beats) for phase in profile.phases})
    print(f"{path.name}: {'/'.join(map(str, beats))} beats a slice in {time.time() - start:.0f} s")

    options = f" --seed {seed}"
    if banks != compiler.BANKS:
        options += f" --banks {banks}"
    if limit != compiler.MAX_BEATS:
        options += f" --beat-limit {limit}"
    if path.resolve() != FULL_IMAGE:
        options += f" --profile-file {os.path.relpath(path.resolve(), FULL_IMAGE.parents[3])}"
    with open(path, "w") as f:
        f.write(f"# generated by python3 dv/tb/gen_top.py --full-profile{options}, the reference model's "
                f"compiler on the honeycomb code of the {FULL_SIZE[0]}x{FULL_SIZE[1]} torus "
                f"(q {Q}, alpha {ALPHA}, {banks} posterior banks, {FULL_STEPS} annealing steps), slot 0\n")
        for address, data in compiler.image_words(profile, 0):
            f.write(f"{address:08x} {data:016x}\n")


class FullBuilder(Builder):
    """The 12x18 honeycomb torus in slot 0 and the 12x24 color-code torus in slot 2.

    Every honeycomb round fills the 7 beats of a round slice, so a window of 8 rounds takes the
    56 beats that the scheduler charges. The color code's torus is the largest whose rounds stay within 96
    detectors and 288 checks.
    """

    def __init__(self, model_dir, seed):
        sys.path.insert(0, str(model_dir))
        from fbp_model import codes, compiler, detectors, noise, window
        self.detectors, self.noise, self.window = detectors, noise, window
        self.schedule = codes.honeycomb(*FULL_SIZE)
        color = noise.build_error_model(codes.floquet_color(*FULL_COLOR_SIZE), P, Q)
        self.models = {HONEYCOMB_SLOT: noise.build_error_model(self.schedule, P, Q)}
        self.code_models = {HONEYCOMB_SLOT: self.models[HONEYCOMB_SLOT], COLOR_SLOT: color}
        self.words = {HONEYCOMB_SLOT: read_words(FULL_IMAGE, HONEYCOMB_SLOT),
                      COLOR_SLOT: compiler.image_words(compiler.compile_profile(color, alpha=ALPHA, seed=seed),
                                                       COLOR_SLOT)}
        self.profiles = compiler.read_image(self.words[HONEYCOMB_SLOT] + self.words[COLOR_SLOT])
        self.period = self.schedule.period
        self.decoders = {}
        self.cache = {}

        # the stored image must still match the schedule that the round packets are sampled from
        for phase, stored in enumerate(self.profiles[HONEYCOMB_SLOT].phases):
            expected = [[(t.offset, t.check) for t in terms] for terms in self.schedule.detectors[phase]]
            if [[(t.offset, t.check) for t in terms] for terms in stored.detectors] != expected:
                raise ValueError(f"{FULL_IMAGE}: phase {phase} differs from the schedule, run --full-profile")
            if len(stored.beats) != compiler.MAX_BEATS:
                raise ValueError(f"{FULL_IMAGE}: phase {phase} has {len(stored.beats)} beats, "
                                 f"not the {compiler.MAX_BEATS} of a full round slice")


def full_scenarios():
    """The worst case, final flush, revocation, isolation, first jobs and color-code mix at full size."""
    s = {"aligned_final_flush": {p: dict(window=8, commit=4, weight=0, runs=[run])
                                 for p, run in enumerate(experiments(8, 0x700, 21))}}
    s.update(worst_case())
    s.update(revocation())
    s.update(noisy_isolation(experiments(8, 0x900, 24)))
    s.update(credit_cap())
    s.update(first_job_extras())
    return s


def write_full_size(args, out, title):
    """Profile images and scenarios of the full-size tests, all files written once all are made."""
    builder = FullBuilder(pathlib.Path(args.model), args.seed)
    files = {f"profile{slot}": [f"{address:08x} {data:016x}" for address, data in words]
             for slot, words in builder.words.items()}
    for name, patches in full_scenarios().items():
        lines = []
        for patch, setting in sorted(patches.items()):
            lines.append(f"C {patch:x} {setting['window']:x} {setting['commit']:x} {setting['weight']:x}")
            rng = np.random.default_rng([args.seed, patch])
            for index, spec in enumerate(setting["runs"]):
                maximum = MAXIMUM if setting["weight"] else spec.get("guaranteed", GUARANTEED)
                lines += builder.experiment(patch, index, spec, rng, maximum)
        files[name] = lines
        print(f"{out / name}.txt: {len(patches)} patches, {sum(1 for line in lines if line.startswith('E'))} records")

    # weight 0, so param_experiment's single outcome per job is the whole tree
    lines = []
    for patch, setting in sorted(param_scenarios(8, 8)["color_mix"].items()):
        lines.append(f"C {patch:x} {setting['window']:x} {setting['commit']:x} {setting['weight']:x} "
                     f"{setting['slot']:x} {setting['phase']:x}")
        rng = np.random.default_rng([args.seed, patch, 0x5A])
        selection = (setting["slot"], setting["phase"])
        for index, spec in enumerate(setting["runs"]):
            experiment, selection = param_experiment(builder, patch, index, spec, selection, MSG_WIDTH, rng)
            lines += experiment
    files["color_mix"] = lines
    print(f"{out / 'color_mix'}.txt: {sum(1 for line in lines if line.startswith('E'))} records")

    out.mkdir(parents=True, exist_ok=True)
    for name, lines in files.items():
        with open(out / f"{name}.txt", "w") as f:
            f.write(f"# {title}\n")
            f.write("\n".join(lines) + "\n")


def full_size_wanted(args):
    """The full-size tests run on the default build only."""
    if (args.patches, args.window, args.msg_width) != (8, 8, 6):
        return False
    return not args.only or any(name == "full" or name.startswith("full_") for name in args.only)


def fits(patches, args):
    """A scenario fits a build when its patches and windows are inside the build's sizes."""
    return all(p < args.patches and s["window"] <= args.window for p, s in patches.items())


def main():
    global MSG_WIDTH
    parser = argparse.ArgumentParser(description="Vectors of the top-level testbench.")
    parser.add_argument("--out", default="build/toptb/vectors")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--model", default=str(DEFAULT_MODEL), help="folder that holds the fbp_model package")
    parser.add_argument("--only", nargs="*", help="scenario names, all when left out")
    parser.add_argument("--msg-width", type=int, default=MSG_WIDTH, help="message width of the build")
    parser.add_argument("--patches", type=int, default=8, help="patches of the build")
    parser.add_argument("--window", type=int, default=8, help="largest window of the build")
    parser.add_argument("--full-profile", action="store_true", help=f"compile {FULL_IMAGE.name} and stop")
    parser.add_argument("--beat-limit", type=int,
                        help="most beats a round of the compiled full-size profile may take (the store's limit)")
    parser.add_argument("--banks", type=int, help="posterior banks the full-size profile is compiled for")
    parser.add_argument("--profile-file", default=str(FULL_IMAGE), help="where --full-profile writes the image")
    args = parser.parse_args()
    MSG_WIDTH = args.msg_width
    if args.full_profile:
        compile_full_profile(pathlib.Path(args.model), args.seed, pathlib.Path(args.profile_file), args.beat_limit,
                             args.banks)
        return

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    title = "generated by python3 dv/tb/gen_top.py " + " ".join(shlex.quote(a) for a in sys.argv[1:])
    full = None
    if full_size_wanted(args):
        full = multiprocessing.Process(target=write_full_size, args=(args, out / "full", title))
        full.start()
    builder = Builder(pathlib.Path(args.model), args.seed)
    add_color_profile(builder, args.seed)

    for slot, words in builder.words.items():
        with open(out / f"profile{slot}.txt", "w") as f:
            f.write(f"# {title}\n")
            for address, data in words:
                f.write(f"{address:08x} {data:016x}\n")

    # every file is written once all are made, so that a failure leaves none half new
    files = {}
    for name, patches in scenarios().items():
        if args.only and name not in args.only and name.rsplit("_", 1)[0] not in args.only:
            continue
        if not fits(patches, args):
            continue
        lines = []
        for patch, setting in sorted(patches.items()):
            lines.append(f"C {patch:x} {setting['window']:x} {setting['commit']:x} {setting['weight']:x}")
            # noise of each patch depends on its own seed only, so two runs of a scenario differ only where asked
            rng = np.random.default_rng([args.seed, patch])
            for index, spec in enumerate(setting["runs"]):
                maximum = MAXIMUM if setting["weight"] else spec.get("guaranteed", GUARANTEED)
                lines += builder.experiment(patch, index, spec, rng, maximum)
        files[name] = lines
        records = sum(1 for line in lines if line.startswith("E"))
        outcomes = sum(1 for line in lines if line.startswith("O"))
        print(f"{out / name}.txt: {len(patches)} patches, {records} records, {outcomes} outcomes")
    for name, lines in files.items():
        with open(out / f"{name}.txt", "w") as f:
            f.write(f"# {title}\n")
            f.write("\n".join(lines) + "\n")

    write_param_scenarios(builder, args, out, title)
    write_param_scenarios(builder, args, out, title, gating_slots())
    if full:
        full.join()
        if full.exitcode:
            sys.exit(f"full-size vectors failed with exit code {full.exitcode}")


if __name__ == "__main__":
    main()
