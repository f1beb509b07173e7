#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

VIOLATORS = "finish report_check_types -max_slew -max_cap -max_fanout -violators"
FINISH_SECTIONS = [
    "finish report_tns",
    "finish report_wns",
    "finish report_worst_slack",
    "finish report_checks -path_delay min",
    "finish report_checks -path_delay max",
    VIOLATORS,
]
VIOLATION_COUNTS = ("max slew violation count", "max cap violation count", "max fanout violation count")
NUMBER = r"-?(?:[\d.]+|inf)"
CORNER_LINE = re.compile(rf"^corner (\S+) setup ({NUMBER}) hold ({NUMBER}) recovery ({NUMBER}|none) removal ({NUMBER}|none)$")
VIOLATOR_KIND = re.compile(r"^max (slew|capacitance|fanout)$")
VIOLATOR_HEADING = re.compile(r"^Pin\s+Limit\s+(Slew|Cap|Fanout)\s+Slack$")
VIOLATOR_ROW = re.compile(rf"^(\S+)\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})(\s+\(VIOLATED\))?$")


# rows of the violator section, and the lines that are neither rows nor headings
def violators(text):
    lines = text.splitlines()
    start = lines.index(VIOLATORS)
    rows, unread, kind = [], [], None
    for line in lines[start + 1:]:
        line = line.strip()
        if line.startswith("====="):
            break
        if not line or set(line) == {"-"} or VIOLATOR_HEADING.match(line):
            continue
        match = VIOLATOR_KIND.match(line)
        if match:
            kind = match.group(1)
            continue
        match = VIOLATOR_ROW.match(line)
        if match and kind:
            rows.append(f"max {kind} at {match.group(1)}: {match.group(3)} against {match.group(2)}")
        else:
            unread.append(line)
    return rows, unread


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: pnr_check.py WORK_DIR DESIGN CORNERS")
    work, design, corners = Path(sys.argv[1]), sys.argv[2], sys.argv[3].split()
    logs = work / "logs" / "asap7" / design / "base"
    reports = work / "reports" / "asap7" / design / "base"
    results = work / "results" / "asap7" / design / "base"
    problems = []

    def metrics(name):
        path = logs / name
        try:
            return json.loads(path.read_text())
        except (OSError, ValueError) as error:
            problems.append(f"{path} cannot be read ({error})")
            return {}

    def report(name):
        path = reports / name
        try:
            return path.read_text()
        except OSError as error:
            problems.append(f"{path} cannot be read ({error})")
            return None

    # route
    route = metrics("5_2_route.json")
    for key in ("detailedroute__route__drc_errors", "detailedroute__antenna__violating__nets"):
        if key not in route:
            problems.append(f"{key} is missing from 5_2_route.json")
        elif route[key] != 0:
            problems.append(f"{key} is {route[key]}")
        else:
            print(f"  {key} {route[key]}")
    drc = report("5_route_drc.rpt")
    if drc is not None and "violation type" in drc:
        problems.append(f"5_route_drc.rpt lists {drc.count('violation type')} violations")
    finish = metrics("6_report.json")

    # size, without fill cells
    size_keys = ("finish__design__instance__count__stdcell", "finish__design__instance__area__stdcell",
                 "finish__design__instance__count__macros", "finish__design__instance__area__macros",
                 "finish__design__core__area")
    missing = [key for key in size_keys if key not in finish]
    if missing:
        problems.append(f"{', '.join(missing)} missing from 6_report.json")
    else:
        cells, cell_area, macros, macro_area, core = (finish[key] for key in size_keys)
        print(f"  cells {cells} ({cell_area:.1f} um2), macros {macros} ({macro_area:.1f} um2), "
              f"core {core:.1f} um2")

    # timing over all corners, then each corner
    for key, good in (("finish__timing__setup__ws", lambda value: value >= 0),
                      ("finish__timing__hold__ws", lambda value: value >= 0),
                      ("finish__timing__setup__tns", lambda value: value == 0),
                      ("finish__timing__hold__tns", lambda value: value == 0)):
        if key not in finish:
            problems.append(f"{key} is missing from 6_report.json")
        elif not good(finish[key]):
            problems.append(f"{key} is {finish[key]}")
        else:
            print(f"  {key} {finish[key]:.1f}")
    text = report("6_finish.rpt")
    if text is not None:
        missing = [section for section in FINISH_SECTIONS if section not in text.splitlines()]
        for section in missing:
            problems.append(f"6_finish.rpt has no section '{section}'")
        if VIOLATORS not in missing:
            rows, unread = violators(text)
            problems.extend(f"6_finish.rpt: {row}" for row in rows)
            problems.extend(f"6_finish.rpt: unparsed line '{line}' among the violators" for line in unread)
            if not rows and not unread:
                print("  no max-slew, max-capacitance or max-fanout violator")
        for name in VIOLATION_COUNTS:
            counts = re.findall(rf"^{name} (\S+)$", text, re.MULTILINE)
            if len(counts) != 1 or not counts[0].isdigit():
                problems.append(f"6_finish.rpt has no single line '{name} N'")
            elif int(counts[0]):
                problems.append(f"6_finish.rpt: {name} {counts[0]}")
    text = report("6_corner_slack.rpt")
    if text is not None:
        seen = {}
        for line in text.splitlines():
            match = CORNER_LINE.match(line.strip())
            annotation = re.match(r"^unannotated (\d+) partial (\d+) unloaded \d+$", line)
            if match:
                seen[match.group(1)] = match.groups()[1:]
            elif annotation:
                seen["unannotated"] = (int(annotation.group(1)), int(annotation.group(2)))
            elif re.match(r"^unrouted \d+$", line):
                seen["unrouted"] = int(line.split()[1])
            elif re.match(r"^nets \d+$", line):
                seen["nets"] = int(line.split()[1])
            elif line.startswith("parasitics "):
                seen["parasitics"] = line.split(" ", 1)[1]
            else:
                problems.append(f"6_corner_slack.rpt: unparsed line '{line}'")
        if seen.get("parasitics") != "extracted 6_final.spef":
            problems.append(f"6_corner_slack.rpt was not timed on the extracted 6_final.spef "
                            f"(parasitics {seen.get('parasitics', 'not given')})")
        elif not (results / "6_final.spef").is_file() or not (results / "6_final.spef").stat().st_size:
            problems.append("6_corner_slack.rpt names 6_final.spef, which is missing or empty")
        else:
            print("  parasitics extracted 6_final.spef")
        if "unannotated" not in seen:
            problems.append("6_corner_slack.rpt has no count of drivers without parasitics")
        elif any(seen["unannotated"]):
            problems.append("drivers with loads and without parasitics: {} unannotated, {} partially"
                            .format(*seen["unannotated"]))
        if "unrouted" not in seen or "nets" not in seen:
            problems.append("6_corner_slack.rpt has no count of signal or unrouted nets")
        elif seen["unrouted"]:
            problems.append(f"{seen['unrouted']} of {seen['nets']} signal nets have no wire")
        elif not seen["nets"]:
            problems.append("6_corner_slack.rpt counts no signal nets")
        else:
            print(f"  routed nets {seen['nets']} of {seen['nets']}")
        for corner in corners:
            if corner not in seen:
                problems.append(f"6_corner_slack.rpt has no corner {corner}")
                continue
            checks = dict(zip(("setup", "hold", "recovery", "removal"), seen[corner]))
            print(f"  corner {corner} " + " ".join(f"{check} {value}" + (" ps" if value != "none" else "")
                                                 for check, value in checks.items()))
            for check, value in checks.items():
                if value == "none":
                    problems.append(f"no {check} check at {corner}, so the reset is not timed to the clock")
                elif float(value) < 0:
                    problems.append(f"negative {check} slack at {corner}: {value} ps")
    if not (results / "6_final.gds").exists():
        problems.append("no 6_final.gds")
    if not (results / "6_final.v").exists():
        problems.append("no 6_final.v")

    if problems:
        for problem in problems:
            print(f"  FAIL  {problem}")
        print(f"pnr: {design} fails its sign-off checks")
        return 1
    print(f"pnr: {design} routed with no router DRC, no violator and no negative setup, hold, recovery "
          f"or removal slack at {' and '.join(corners)} on extracted parasitics")
    return 0


if __name__ == "__main__":
    sys.exit(main())
