#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

from test_summary import read_known

ARMS = {"all", "if", "else", "elsif", "cond_then", "cond_else", "case", "block"}


def read_points(path):
    points = []
    for number, raw in enumerate(open(path, encoding="utf-8", errors="replace"), 1):
        if raw.startswith("#") or not raw.strip():
            continue
        if not raw.startswith("C '") or "' " not in raw:
            sys.exit(f"{path}:{number}: unparsed line {raw[:80]!r}")
        body, count = raw[3:].rsplit("' ", 1)
        fields = {}
        for item in body.split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        points.append((fields, int(count)))
    return points


def span_lines(span, first):
    lines = set()
    for part in (span or str(first)).split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path):
    exclusions = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 4 or not all(fields):
            sys.exit(f"{path}:{number}: expected 'file | text | points | reason': {raw!r}")
        target, text, arm, reason = fields
        if target != "cover" and arm not in ARMS:
            sys.exit(f"{path}:{number}: points must be one of {sorted(ARMS)}: {raw!r}")
        exclusions.append({"where": f"{path}:{number}", "file": target, "text": text, "arm": arm,
                           "reason": reason, "lines": 0, "branches": 0, "bins": 0})
    return exclusions


class Sources:
    def __init__(self):
        self.cache = {}

    def text(self, name, line):
        if name not in self.cache:
            try:
                self.cache[name] = Path(name).read_text(errors="replace").splitlines()
            except OSError:
                self.cache[name] = []
        lines = self.cache[name]
        return lines[line - 1].strip() if 0 < line <= len(lines) else ""


def matches(exclusion, name, text, arm):
    if exclusion["file"] != name:
        return False
    if exclusion["arm"] not in ("all", arm):
        return False
    return exclusion["text"] == "*" or exclusion["text"] in text


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("--goal", type=float, required=True)
    parser.add_argument("--list")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--known", help="known failures: coverage_points and coverage_goal excuse a miss")
    args = parser.parse_args()

    exclusions = read_exclusions(args.exclusions)
    sources = Sources()
    line_counts = defaultdict(lambda: defaultdict(int))
    branch_counts = defaultdict(lambda: defaultdict(int))
    bins = defaultdict(int)
    bin_lines = {}

    for fields, count in read_points(args.data):
        kind = fields.get("t")
        name = fields.get("f", "")
        if kind == "covergroup":
            if fields.get("bin_type") in ("ignore", "illegal"):
                continue
            key = fields.get("h", "")
            bins[key] += count
            bin_lines[key] = f"{name}:{fields.get('l')}"
            continue
        if not name.startswith(args.prefix) or kind not in ("line", "branch"):
            continue
        first = int(fields.get("l", "0"))
        if kind == "line":
            for line in span_lines(fields.get("S"), first):
                line_counts[name][line] = max(line_counts[name][line], count)
        else:
            key = (first, fields.get("n", ""), fields.get("o", ""))
            branch_counts[name][key] += count

    # exclusions
    missed = []
    status = 0
    known = read_known(Path(args.known)) if args.known else {}
    notes = []

    def miss(name, what):
        if name in known:
            notes.append(f"known failure: {name}: {what} ({known[name]})")
            return 0
        return 1

    for name in sorted(set(line_counts) | set(branch_counts)):
        for line in sorted(line_counts[name]):
            text = sources.text(name, line)
            hit = [e for e in exclusions if matches(e, name, text, "block")]
            if hit:
                hit[0]["lines"] += 1
                del line_counts[name][line]
        for key in sorted(branch_counts[name]):
            line, _, arm = key
            text = sources.text(name, line)
            hit = [e for e in exclusions if matches(e, name, text, arm)]
            if hit:
                hit[0]["branches"] += 1
                del branch_counts[name][key]
    for key in sorted(bins):
        hit = [e for e in exclusions if e["file"] == "cover" and e["text"] == key]
        if hit:
            hit[0]["bins"] += 1
            del bins[key]

    # lines and branches per file
    out = []
    out.append(f"{'file':34} {'lines':>15} {'branches':>15}")
    totals = [0, 0, 0, 0]
    for name in sorted(set(line_counts) | set(branch_counts)):
        lines = line_counts[name]
        branches = branch_counts[name]
        line_hit = sum(1 for count in lines.values() if count)
        branch_hit = sum(1 for count in branches.values() if count)
        totals = [totals[0] + line_hit, totals[1] + len(lines),
                  totals[2] + branch_hit, totals[3] + len(branches)]
        out.append(f"{name:34} {line_hit:>4}/{len(lines):<4}{percent(line_hit, len(lines))}"
                   f" {branch_hit:>4}/{len(branches):<4}{percent(branch_hit, len(branches))}")
        for line in sorted(lines):
            if not lines[line]:
                missed.append(f"{name}:{line}: line not reached: {sources.text(name, line)}")
        for (line, column, arm), count in sorted(branches.items()):
            if not count:
                missed.append(f"{name}:{line}: {arm} branch (column {column}) not taken: "
                              f"{sources.text(name, line)}")

    listed = []
    if args.list:
        for raw in open(args.list):
            path = raw.split("#", 1)[0].split("//", 1)[0].strip()
            if path.startswith(args.prefix) and not path.endswith("_pkg.sv"):
                listed.append(path)
    # a file of instances and generate blocks alone has no point to count
    covered = set(line_counts) | set(branch_counts)
    for path in listed:
        if path in covered:
            continue
        text = Path(path).read_text(errors="replace") if Path(path).exists() else ""
        if re.search(r"\balways|\bfunction\b|\btask\b|\?", text):
            out.append(f"{path:34} no coverage data from any run")
            status = 1
        else:
            out.append(f"{path:34} structural, no line or branch point")

    line_share = 100.0 * totals[0] / max(totals[1], 1)
    branch_share = 100.0 * totals[2] / max(totals[3], 1)

    # exclusions, each with its reason
    out.append("")
    out.append("exclusions:")
    for exclusion in exclusions:
        removed = exclusion["lines"] + exclusion["branches"] + exclusion["bins"]
        what = (f"{exclusion['bins']} bins" if exclusion["file"] == "cover" else
                f"{exclusion['lines']} lines, {exclusion['branches']} branches")
        out.append(f"  {exclusion['file']} '{exclusion['text']}' ({exclusion['arm']}): {what}: "
                   f"{exclusion['reason']}")
        if removed == 0:
            out.append(f"  {exclusion['where']}: this exclusion matches nothing")
            status = 1

    # cover points
    out.append("")
    groups = defaultdict(list)
    for key, count in bins.items():
        group, _, rest = key.partition(".")
        point, _, name = rest.partition(".")
        groups[(group, point)].append((name, count))
    bins_hit = sum(1 for count in bins.values() if count)
    out.append(f"cover points: {bins_hit} of {len(bins)} bins reached")
    for (group, point), entries in sorted(groups.items()):
        reached = sum(1 for _, count in entries if count)
        out.append(f"  {group}.{point}: {reached}/{len(entries)}")
        for name, count in sorted(entries):
            if not count:
                out.append(f"    not reached: {group}.{point}.{name}")
    if not bins:
        out.append("cover points: no covergroup bin in the data")
        status = 1
    elif bins_hit < len(bins):
        status |= miss("coverage_points", f"{len(bins) - bins_hit} cover-point bins not reached")

    out.append("")
    out.append(f"coverage: lines {line_share:.1f}% ({totals[0]}/{totals[1]}), "
               f"branches {branch_share:.1f}% ({totals[2]}/{totals[3]}), goal {args.goal:.0f}%, "
               f"cover points {bins_hit}/{len(bins)}")
    if line_share < args.goal or branch_share < args.goal:
        status |= miss("coverage_goal", f"lines or branches below {args.goal:.0f}%")
    out += notes
    print("\n".join(out))
    Path(args.report).write_text("\n".join(out + ["", "lines and branches not reached:"] + missed) + "\n")
    print(f"coverage: {len(missed)} lines and branches not reached are listed in {args.report}")
    return status


if __name__ == "__main__":
    sys.exit(main())
