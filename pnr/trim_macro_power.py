#!/usr/bin/env python3
"""Writes copies of macro LEFs whose power stripes stop short of the pin edges.

The platform's fake register files draw their M4 power stripes from 48 nm inside
the macro edge, next to signal pins that sit at the edge on every M4 track, so
every pin beside a stripe breaks the M4 corner and end-of-line spacing before a
wire is drawn. The copies pull each stripe back by CLEARANCE on both ends. The
stripes still reach the M5 straps of the power grid, and the blockages and pins
are unchanged.
"""
import re
import sys
from pathlib import Path

CLEARANCE = 0.2
RECT = re.compile(r"^(\s*RECT\s+)([-\d.]+)\s+([-\d.]+)\s+([-\d.]+)\s+([-\d.]+)(\s*;.*)$")


def trim(text):
    size = re.search(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)", text, re.M)
    if not size:
        raise ValueError("no SIZE statement")
    width = float(size.group(1))
    lines, power, trimmed = [], False, 0
    for line in text.splitlines():
        if re.match(r"^\s*PIN\s+(VDD|VSS)\b", line):
            power = True
        elif re.match(r"^\s*END\s+(VDD|VSS)\b", line):
            power = False
        match = RECT.match(line) if power else None
        if match:
            x1, y1, x2, y2 = (float(match.group(i)) for i in range(2, 6))
            if x2 - x1 > 2 * CLEARANCE + 0.1:
                x1 = max(x1, CLEARANCE)
                x2 = min(x2, width - CLEARANCE)
                line = f"{match.group(1)}{x1:.3f} {y1:.3f} {x2:.3f} {y2:.3f}{match.group(6)}"
                trimmed += 1
        lines.append(line)
    if not trimmed:
        raise ValueError("no power stripe found")
    return "\n".join(lines) + "\n", trimmed


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    for source in map(Path, sys.argv[2:]):
        try:
            text, count = trim(source.read_text())
        except (OSError, ValueError) as error:
            sys.exit(f"trim_macro_power: {source}: {error}")
        (out / source.name).write_text(text)
        print(f"trim_macro_power: {source.name}, {count} power stripes trimmed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
