#!/usr/bin/env python3
"""Profile images, round packets and expected frame-update records for the top-level testbench.

Every scenario file lists, in hexadecimal without prefix:
  C patch window commit weight             patch settings the test writes to P_CTRL and P_WEIGHT
  R patch experiment round start end d0..d4   one round packet, check 64 b + i in bit i of d<b>
  E patch experiment first rounds observables failed iterations final   one expected record
  S patch experiment round slot phase index   a swap to slot and phase at round, the index-th of the experiment
Packets and records of one patch are listed in order.
"""
import argparse
import pathlib
import shlex
import sys

import numpy as np

DEFAULT_MODEL = pathlib.Path(__file__).resolve().parents[1] / "model"

SIZE = (9, 12)
P = 0.0
Q = 0.004
ALPHA = 12
GUARANTEED = 12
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

    def experiment(self, patch, index, spec, rng):
        """Packet and record lines of one experiment."""
        start, count = spec["start"], spec["rounds"]
        window, commit = spec["window"], spec["commit"]
        outcomes = self.outcomes(count, spec.get("fill", "sampled"), rng)
        swap = spec.get("swap")
        selection = []
        profile, boundary = 0, start
        for k in range(count):
            if swap and k == swap[0]:
                profile, boundary = swap[1], start + k
            selection.append((start + k, profile, k % self.period, boundary))
        formed = self.detectors.form_rounds(self.profiles, selection, {start + k: outcomes[k] for k in range(count)},
                                            start)
        decoder = self.window.Decoder(self.profiles, MSG_WIDTH, GUARANTEED)
        _, _, records = self.window.run_experiment(decoder, formed, window, commit, patch=patch)
        lines = []
        if swap:
            lines.append(f"S {patch:x} {index:x} {(start + swap[0]) & 0xFFFF:x} {swap[1]:x} {swap[0] % self.period:x} "
                         f"{swap[0]:x}")
        for k in range(count):
            words = packet_words(outcomes[k])
            lines.append(f"R {patch:x} {index:x} {(start + k) & 0xFFFF:x} {int(k == 0)} {int(k == count - 1)} "
                         + " ".join(f"{w:x}" for w in words))
        for r in records:
            lines.append(f"E {patch:x} {index:x} {r.first_round & 0xFFFF:x} {r.rounds:x} {r.observables:x} "
                         f"{int(r.failed)} {r.iterations:x} {int(r.final)}")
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

    calm = {p: dict(window=8, commit=4, weight=1, runs=[dict(run)]) for p, run in enumerate(base)}
    calm[0] = dict(window=8, commit=4, weight=0, runs=[dict(base[0])])
    s["noisy_patch_isolation_a"] = calm
    loud = {p: dict(v, runs=[dict(r) for r in v["runs"]]) for p, v in calm.items()}
    loud[0] = dict(window=8, commit=4, weight=32, runs=[dict(base[0], fill="dense")])
    s["noisy_patch_isolation_b"] = loud

    plain = {p: dict(window=8, commit=4, weight=0, runs=[dict(run)]) for p, run in enumerate(base)}
    s["profile_swap_isolation_a"] = plain
    swapped = {p: dict(v, runs=[dict(r) for r in v["runs"]]) for p, v in plain.items()}
    swapped[0] = dict(window=8, commit=4, weight=0, runs=[dict(base[0], swap=(12, 1))])
    s["profile_swap_isolation_b"] = swapped
    return s


def main():
    parser = argparse.ArgumentParser(description="Vectors of the top-level testbench.")
    parser.add_argument("--out", default="build/toptb/vectors")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--model", default=str(DEFAULT_MODEL), help="folder that holds the fbp_model package")
    parser.add_argument("--only", nargs="*", help="scenario names, all when left out")
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    title = "generated by python3 dv/tb/gen_top.py " + " ".join(shlex.quote(a) for a in sys.argv[1:])
    builder = Builder(pathlib.Path(args.model), args.seed)

    for slot, words in builder.words.items():
        with open(out / f"profile{slot}.txt", "w") as f:
            f.write(f"# {title}\n")
            for address, data in words:
                f.write(f"{address:08x} {data:016x}\n")

    for name, patches in scenarios().items():
        if args.only and name not in args.only and name.rsplit("_", 1)[0] not in args.only:
            continue
        lines = []
        for patch, setting in sorted(patches.items()):
            lines.append(f"C {patch:x} {setting['window']:x} {setting['commit']:x} {setting['weight']:x}")
            # noise of each patch depends on its own seed only, so two runs of a scenario differ only where asked
            rng = np.random.default_rng([args.seed, patch])
            for index, spec in enumerate(setting["runs"]):
                lines += builder.experiment(patch, index, spec, rng)
        with open(out / f"{name}.txt", "w") as f:
            f.write(f"# {title}\n")
            f.write("\n".join(lines) + "\n")
        records = sum(1 for line in lines if line.startswith("E"))
        print(f"{out / name}.txt: {len(patches)} patches, {records} records")


if __name__ == "__main__":
    main()
