#!/usr/bin/env python3
import json
import sys
from pathlib import Path


def main():
    work, design = Path(sys.argv[1]), sys.argv[2]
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

    route = metrics("5_2_route.json")
    finish = metrics("6_report.json")
    if not (results / "6_final.gds").exists():
        problems.append("no 6_final.gds")
    drc = reports / "5_route_drc.rpt"
    if not drc.exists():
        problems.append(f"{drc} is missing")
    elif drc.stat().st_size:
        problems.append(f"router DRC violations in {drc}")
    checks = [
        (route, "detailedroute__route__drc_errors", lambda value: value == 0),
        (route, "detailedroute__antenna__violating__nets", lambda value: value == 0),
        (finish, "finish__timing__setup__ws", lambda value: value >= 0),
        (finish, "finish__timing__hold__ws", lambda value: value >= 0),
        (finish, "finish__timing__setup__tns", lambda value: value == 0),
        (finish, "finish__timing__hold__tns", lambda value: value == 0),
    ]
    for table, key, good in checks:
        if key not in table:
            problems.append(f"{key} is missing")
        elif not good(table[key]):
            problems.append(f"{key} is {table[key]}")
        else:
            print(f"  {key} {table[key]}")
    route_log = logs / "5_2_route.log"
    if route_log.exists():
        errors = [line for line in route_log.read_text().splitlines() if line.startswith("[ERROR")]
        problems += errors[:5]

    if problems:
        for problem in problems:
            print(f"  FAIL  {problem}")
        print(f"pnr: {design} fails its sign-off checks")
        return 1
    print(f"pnr: {design} routed with no router DRC and no negative slack at WC and BC")
    return 0


if __name__ == "__main__":
    sys.exit(main())
