#!/usr/bin/env python3
import argparse
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from fbp_model import compiler, detectors, noise, osd, window  # noqa: E402
from gen_vectors import build_code  # noqa: E402

NEEDED_BINS = [(0, 0), (1, 16), (17, 32), (33, 64), (65, 96), (97, 128), (129, 192), (193, 288)]
CANDIDATE_STEPS = range(128, 289, 16)


def sample(args):
    """Experiments and their sampled observables, drawn in the order of gen_vectors.py accuracy."""
    rng = np.random.default_rng(args.seed)
    schedule = build_code(args.code, args.size)
    model = noise.build_error_model(schedule, args.p, args.q)
    profiles = {0: compiler.compile_profile(model, alpha=args.alpha, seed=args.seed)}
    period = schedule.period
    phases = [k % period for k in range(args.rounds)]
    selection = [(k, 0, phases[k], 0) for k in range(args.rounds)]
    experiments, truths = [], []
    for _ in range(args.experiments):
        drawn = noise.sample_rounds(model, phases, rng)
        experiments.append(detectors.form_rounds(profiles, selection, dict(enumerate(drawn.outcomes)), 0))
        truth = 0
        for r in range(args.rounds):
            for mech in np.flatnonzero(drawn.mechanisms[r]):
                truth ^= model.mechanisms[phases[r]][mech].observables
        truths.append(truth)
    return profiles, experiments, truths


def failures(records, truths):
    failed = 0
    for truth, rows in zip(truths, records):
        decoded = 0
        for record in rows:
            decoded ^= record.observables
        failed += decoded != truth
    return failed


def spread(values):
    if not values:
        return "none"
    v = np.asarray(values)
    return (f"min {v.min()}, median {int(np.median(v))}, 90th percentile {int(np.percentile(v, 90))}, "
            f"99th percentile {int(np.percentile(v, 99))}, max {v.max()}")


def histogram(values):
    v = np.asarray(values)
    parts = []
    for low, high in NEEDED_BINS:
        count = int(np.count_nonzero((v >= low) & (v <= high)))
        parts.append(f"{low}" + (f"-{high}" if high != low else "") + f": {count}")
    return ", ".join(parts)


def main():
    parser = argparse.ArgumentParser(description="Ordered-statistics pass at the accuracy operating point.")
    parser.add_argument("--code", default="honeycomb", choices=["honeycomb", "color"])
    parser.add_argument("--experiments", type=int, default=3000)
    parser.add_argument("--q", type=float, default=0.01)
    parser.add_argument("--p", type=float, default=0.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--size", default="6x6")
    parser.add_argument("--rounds", type=int, default=24)
    parser.add_argument("--window", type=int, default=8)
    parser.add_argument("--commit", type=int, default=4)
    parser.add_argument("--alpha", type=int, default=12)
    parser.add_argument("--msg-width", type=int, default=6)
    parser.add_argument("--guaranteed", type=int, default=12)
    args = parser.parse_args()
    began = time.process_time()
    tag = f"{args.code}:"

    profiles, experiments, truths = sample(args)
    runs = {}
    for name, fixed in (("fixed", True), ("float", False)):
        decoder = window.Decoder(profiles, args.msg_width, args.guaranteed, fixed=fixed)
        runs[name] = failures(window.run_experiments(decoder, experiments, args.window, args.commit), truths)

    # fixed point with the pass, and beside it the unlimited pass on the same posteriors
    passes = []

    def fixed_probe(job, system, report):
        full = osd.solve(system, None, None)
        first = []
        for number, edges in enumerate(system.checks):
            ranks = [int(full.rank[e]) for e in edges]
            if system.enable[number] and ranks:
                first.append(min(ranks))
        passes.append((report.outcome, report.rows, report.last_pivot, full.found, full.last_pivot,
                       np.sort(np.asarray(first, np.int64))))

    decoder = window.Decoder(profiles, args.msg_width, args.guaranteed, osd_probe=fixed_probe)
    results = []
    records = window.run_experiments(decoder, experiments, args.window, args.commit, osd=True, results=results)
    runs["fixed_osd"] = failures(records, truths)
    windows = len(results)

    references = []
    decoder = window.Decoder(profiles, args.msg_width, args.guaranteed, fixed=False,
                             osd_probe=lambda job, system, report: references.append(report))
    runs["float_osd"] = failures(window.run_experiments(decoder, experiments, args.window, args.commit, osd=True),
                                 truths)

    # the pass against the unlimited pass on the same posteriors
    outcomes = [p[0] for p in passes]
    for outcome, rows, last, full_found, full_last, first in passes:
        needed = full_last + 1 if full_found else None
        agrees = (full_found and needed <= osd.OSD_CANDIDATES and np.count_nonzero(first < osd.OSD_CANDIDATES)
                  <= osd.OSD_ROWS)
        if agrees != (outcome == osd.OSD_FOUND):
            raise SystemExit(f"{tag} the pass and the unlimited pass disagree on a window")
    print(f"{tag} {args.experiments} experiments, {windows} windows, {len(passes)} unconverged with the pass reserved")
    print(f"{tag} pass outcomes: " + ", ".join(f"{osd.OUTCOME_NAMES[k]} {outcomes.count(k)}" for k in range(4)))
    solved_full = [p for p in passes if p[3]]
    cut = [p for p in solved_full if p[0] != osd.OSD_FOUND]
    share = len(cut) / max(len(solved_full), 1)
    print(f"{tag} unlimited pass on the same posteriors solves {len(solved_full)}, of which M = {osd.OSD_CANDIDATES} "
          f"and R = {osd.OSD_ROWS} cut off {len(cut)} ({100 * share:.1f}%)")
    found = [p for p in passes if p[0] == osd.OSD_FOUND]
    print(f"{tag} candidates needed (last pivot rank + 1), pass: {histogram([p[2] + 1 for p in found])}")
    print(f"{tag} candidates needed, unlimited pass: {histogram([p[4] + 1 for p in solved_full])}")
    print(f"{tag} rows reached, pass: {spread([p[1] for p in passes])}")
    print(f"{tag} rows reached, unlimited pass: {spread([int(p[5].size) for p in passes])}")
    for m in CANDIDATE_STEPS:
        lost = sum(1 for p in solved_full if p[4] + 1 > m or np.count_nonzero(p[5] < m) > osd.OSD_ROWS)
        print(f"{tag} M = {m}, R = {osd.OSD_ROWS}: cuts off {lost} of {len(solved_full)} "
              f"({100 * lost / max(len(solved_full), 1):.1f}%)")
        if lost <= 0.01 * len(solved_full):
            break

    # the floating-point reference
    solved = [r for r in references if r.found]
    print(f"{tag} floating point: {len(references)} unconverged, unlimited OSD-0 solves {len(solved)}")
    print(f"{tag} candidates needed, floating-point OSD-0: {histogram([r.needed for r in solved])}")
    over = sum(1 for r in solved if r.needed > osd.OSD_CANDIDATES)
    print(f"{tag} floating-point OSD-0 solutions needing more than M = {osd.OSD_CANDIDATES} candidates: {over} "
          f"({100 * over / max(len(solved), 1):.1f}%)")
    print(f"{tag} rows reached, floating-point OSD-0: {spread([r.rows for r in references])}")

    # logical failures
    print(f"{tag} logical failures in {args.experiments} experiments: fixed {runs['fixed']}, "
          f"fixed with the pass {runs['fixed_osd']}, float {runs['float']}, float with OSD-0 {runs['float_osd']}")
    lower = runs["fixed_osd"] < runs["fixed"]
    limit = 1.1 * runs["float_osd"]
    relative = (runs["fixed_osd"] - runs["float_osd"]) / max(runs["float_osd"], 1)
    verdict = "PASS" if lower and runs["fixed_osd"] <= limit else "FAIL"
    print(f"{tag} {args.experiments} experiments took {time.process_time() - began:.0f} CPU seconds")
    print(f"{verdict} {args.code} fixed with the pass {runs['fixed_osd']} against {runs['fixed']} without and "
          f"{runs['float_osd']} in floating point with OSD-0 ({100 * relative:+.1f}%, limit {limit:.1f})")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
