#!/usr/bin/env python3
import sys
from pathlib import Path


def read_known(path):
    known = {}
    if not path.exists():
        return known
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split(None, 1)
        if len(fields) < 2:
            sys.exit(f"{path}:{number}: a known failure needs a reason: {raw!r}")
        known[fields[0]] = fields[1]
    return known


def main():
    known_path = Path(sys.argv[1])
    known = read_known(known_path)
    runs = []
    for result in sys.argv[2:]:
        path = Path(result)
        if not path.exists():
            runs.append((path.parent.name, "-", "fail", "(no result file)"))
            continue
        lines = path.read_text().splitlines()
        if not lines:
            runs.append((path.parent.name, "-", "fail", "(empty result file)"))
        for line in lines:
            name, seed, status, detail = (line.split(None, 3) + ["", "", "", ""])[:4]
            runs.append((name, seed, status, detail))

    passed = failed = excused = 0
    excused_names = set()
    for name, seed, status, detail in runs:
        reason = known.get(f"{name}:{seed}", known.get(name))
        if status == "pass":
            passed += 1
            if reason is not None:
                print(f"known failure passes now: {name} seed {seed} (remove it from {known_path})")
        elif reason is not None:
            excused += 1
            excused_names.add(name)
            print(f"known failure: {name} seed {seed} {detail} ({reason})")
        else:
            failed += 1
            print(f"failed: {name} seed {seed} {detail}")
    if not runs:
        print("no test ran")
    if excused:
        print(f"known failures: {excused} runs of {len(excused_names)} tests, "
              f"listed in {known_path} and not counted below")
    print(f"test: {passed} passed, {failed} failed")
    return 1 if failed or not runs else 0


if __name__ == "__main__":
    sys.exit(main())
