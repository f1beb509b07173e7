#!/usr/bin/env python3
import sys
from collections import defaultdict


def main():
    info, prefix, goal = sys.argv[1], sys.argv[2], float(sys.argv[3])
    listed = []
    if len(sys.argv) > 4:
        for raw in open(sys.argv[4]):
            path = raw.split("#", 1)[0].split("//", 1)[0].strip()
            if path.startswith(prefix) and not path.endswith("_pkg.sv"):
                listed.append(path)
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for raw in open(info):
        record = raw.strip()
        if record.startswith("SF:"):
            source = record[3:]
        elif record.startswith("DA:") and source:
            number, count = record[3:].split(",")[:2]
            lines[source][number] = max(lines[source].get(number, 0), int(count))
        elif record.startswith("BRDA:") and source:
            number, block, branch, count = record[5:].split(",")
            key = (number, block, branch)
            hits = 0 if count == "-" else int(count)
            branches[source][key] = max(branches[source].get(key, 0), hits)

    sources = sorted(name for name in set(lines) | set(branches) if name.startswith(prefix))
    if not sources:
        print(f"coverage: no data for files under {prefix}")
        return 1

    def share(table):
        total = len(table)
        hit = sum(1 for count in table.values() if count > 0)
        return hit, total

    print(f"{'file':40} {'lines':>16} {'branches':>16}")
    totals = [0, 0, 0, 0]
    for name in sources:
        line_hit, line_total = share(lines[name])
        branch_hit, branch_total = share(branches[name])
        totals = [totals[0] + line_hit, totals[1] + line_total,
                  totals[2] + branch_hit, totals[3] + branch_total]
        print(f"{name:40} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):>3}"
              f" {branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):>3}")
    missing = [path for path in listed if path not in sources]
    for path in missing:
        print(f"{path:40} no coverage data from any test run")
    line_share = 100.0 * totals[0] / max(totals[1], 1)
    branch_share = 100.0 * totals[2] / max(totals[3], 1)
    print(f"coverage: lines {line_share:.1f}%, branches {branch_share:.1f}%, goal {goal:.0f}%")
    if missing:
        print(f"coverage: {len(missing)} files of {sys.argv[4]} have no data, so the goal is not met")
        return 1
    return 0 if line_share >= goal and branch_share >= goal else 1


def percent(hit, total):
    return f"{round(100 * hit / total)}%" if total else "-"


if __name__ == "__main__":
    sys.exit(main())
