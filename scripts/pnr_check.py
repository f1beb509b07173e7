#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

FINISH_SECTIONS = [
    "finish report_tns",
    "finish report_wns",
    "finish report_worst_slack",
    "finish report_checks -path_delay min",
    "finish report_checks -path_delay max",
    "finish report_check_types -max_slew -max_cap -max_fanout -violators",
]
CORNER_LINE = re.compile(r"^corner (\S+) setup (-?[\d.]+|-?inf) hold (-?[\d.]+|-?inf)$")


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
        for section in FINISH_SECTIONS:
            if section not in text:
                problems.append(f"6_finish.rpt has no section '{section}'")
    text = report("6_corner_slack.rpt")
    if text is not None:
        seen = {}
        for line in text.splitlines():
            match = CORNER_LINE.match(line.strip())
            if match:
                seen[match.group(1)] = (float(match.group(2)), float(match.group(3)))
            elif line.startswith("unrouted "):
                seen["unrouted"] = int(line.split()[1])
            elif line.startswith("nets "):
                seen["nets"] = int(line.split()[1])
            elif not line.startswith("parasitics "):
                problems.append(f"6_corner_slack.rpt: unparsed line '{line}'")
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
            setup, hold = seen[corner]
            print(f"  corner {corner} setup {setup:.1f} ps hold {hold:.1f} ps")
            if setup < 0 or hold < 0:
                problems.append(f"negative slack at {corner}: setup {setup:.1f} ps, hold {hold:.1f} ps")
    if not (results / "6_final.gds").exists():
        problems.append("no 6_final.gds")
    if not (results / "6_final.v").exists():
        problems.append("no 6_final.v")

    if problems:
        for problem in problems:
            print(f"  FAIL  {problem}")
        print(f"pnr: {design} fails its sign-off checks")
        return 1
    print(f"pnr: {design} routed with no router DRC and no negative slack at {' and '.join(corners)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
