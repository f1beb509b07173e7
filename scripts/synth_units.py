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


def read_netlist(path):
    modules, current = {}, None
    with open(path) as text:
        for line in text:
            if line.startswith("module "):
                current = modules.setdefault(line.split()[1].split("(")[0], [])
                continue
            if line.startswith("endmodule"):
                current = None
                continue
            match = INSTANCE.match(line) if current is not None else None
            if match and match.group(1) not in ("module", "input", "output", "inout", "wire", "assign"):
                current.append(match.groups())
    return modules


def main():
    netlist, top, libraries = sys.argv[1], sys.argv[2], sys.argv[3:]
    areas, flops, macros = read_liberty(libraries)
    modules = read_netlist(netlist)
    if top not in modules:
        sys.exit(f"synth_units: no module {top} in {netlist}")
    unknown = set()
    sums = {}

    def totals(module):
        if module not in sums:
            entry = [0, 0.0, 0, 0]
            for cell, _ in modules[module]:
                part = totals(cell) if cell in modules else cell_figures(cell)
                entry = [a + b for a, b in zip(entry, part)]
            sums[module] = entry
        return sums[module]

    def cell_figures(cell):
        if cell not in areas:
            unknown.add(cell)
            return [0, 0.0, 0, 0]
        return [1, areas[cell], int(cell in flops), int(cell in macros)]

    counts = defaultdict(lambda: [0, 0.0, 0, 0])
    for cell, instance in modules[top]:
        part = totals(cell) if cell in modules else cell_figures(cell)
        unit = unit_of(instance)
        counts[unit] = [a + b for a, b in zip(counts[unit], part)]
    if unknown:
        sys.exit(f"synth_units: cells without a Liberty model: {' '.join(sorted(unknown)[:10])}")
    total = [sum(entry[i] for entry in counts.values()) for i in range(4)]
    print(f"{'unit':40} {'cells':>9} {'area um2':>11} {'flops':>8} {'macros':>7}")
    for unit, (cells, area, flop_count, macro_count) in sorted(counts.items(), key=lambda item: -item[1][1]):
        print(f"{unit:40} {cells:9d} {area:11.1f} {flop_count:8d} {macro_count:7d}")
    print(f"{'total':40} {total[0]:9d} {total[1]:11.1f} {total[2]:8d} {total[3]:7d}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
