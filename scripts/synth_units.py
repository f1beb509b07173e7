#!/usr/bin/env python3
import gzip
import re
import sys
from collections import defaultdict

CELL = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)")
AREA = re.compile(r"^\s*area\s*:\s*([\d.]+)")
FLOP = re.compile(r"^\s*ff\s*\(")
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")


def read_liberty(paths):
    areas, flops, macros = {}, set(), set()
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        name = None
        with opener(path, "rt") as text:
            for line in text:
                match = CELL.match(line)
                if match:
                    name = match.group(1)
                    if name.startswith("fake"):
                        macros.add(name)
                    continue
                match = AREA.match(line)
                if match and name and name not in areas:
                    areas[name] = float(match.group(1))
                    continue
                if name and FLOP.match(line):
                    flops.add(name)
    return areas, flops, macros


def unit_of(instance):
    # the path down to the first instance of a module, so generate blocks stay with their unit
    parts = instance.lstrip("\\").split(".")
    for depth, part in enumerate(parts[:-1]):
        if part.startswith("u_"):
            return ".".join(parts[:depth + 1])
    return "(top)"


def main():
    netlist, top, libraries = sys.argv[1], sys.argv[2], sys.argv[3:]
    areas, flops, macros = read_liberty(libraries)
    counts = defaultdict(lambda: [0, 0.0, 0, 0])
    unknown = set()
    inside = False
    with open(netlist) as text:
        for line in text:
            if line.startswith("module "):
                inside = line.split()[1].split("(")[0] == top
                continue
            if not inside:
                continue
            match = INSTANCE.match(line)
            if not match or match.group(1) in ("module", "input", "output", "wire", "assign"):
                continue
            cell, instance = match.groups()
            if cell not in areas:
                unknown.add(cell)
                continue
            entry = counts[unit_of(instance)]
            entry[0] += 1
            entry[1] += areas[cell]
            entry[2] += cell in flops
            entry[3] += cell in macros
    if unknown:
        sys.exit(f"synth_units: cells without a Liberty model: {' '.join(sorted(unknown)[:10])}")
    if not counts:
        sys.exit(f"synth_units: no cell of module {top} in {netlist}")
    total = [sum(entry[i] for entry in counts.values()) for i in range(4)]
    print(f"{'unit':40} {'cells':>9} {'area um2':>11} {'flops':>8} {'macros':>7}")
    for unit, (cells, area, flop_count, macro_count) in sorted(counts.items(), key=lambda item: -item[1][1]):
        print(f"{unit:40} {cells:9d} {area:11.1f} {flop_count:8d} {macro_count:7d}")
    print(f"{'total':40} {total[0]:9d} {total[1]:11.1f} {total[2]:8d} {total[3]:7d}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
