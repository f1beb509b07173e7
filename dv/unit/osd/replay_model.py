#!/usr/bin/env python3
"""Replay the systems that tb_osd writes with +dump=FILE through the reference model's pass."""
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from fbp_model import osd  # noqa: E402

STRIDE = 289


def window_index(linear):
    slot, mech = divmod(linear, STRIDE)
    return osd.MECHS_PER_ROUND * slot + mech


def read_cases(path):
    case = None
    for line in Path(path).read_text().splitlines():
        word, _, rest = line.partition(" ")
        if word == "case":
            case = {"name": rest, "checks": []}
        elif word == "window":
            numbers = [int(x) for x in rest.split()]
            case["window"], case["mechs"] = numbers[0], numbers[1:]
        elif word == "posterior":
            case["posterior"] = [int(x) for x in rest.split()]
        elif word == "check":
            fields = rest.split()
            active = [int(x[1:]) for x in fields[2:] if x[0] == "a"]
            history = [int(x[1:]) for x in fields[2:] if x[0] == "h"]
            case["checks"].append((int(fields[0]), int(fields[1]), active, history))
        elif word == "expect":
            fields = rest.split()
            case["outcome"], case["rows"], case["kept"] = fields[0], int(fields[1]), int(fields[2])
            case["decision"] = sorted(window_index(int(x)) for x in fields[3:])
            yield case


def replay(case):
    window = case["window"]
    size = window * osd.MECHS_PER_ROUND
    posterior = np.zeros(size, np.int64)
    candidate = np.zeros(size, bool)
    for linear, value in enumerate(case["posterior"]):
        slot, mech = divmod(linear, STRIDE)
        if slot < window and mech < osd.MECHS_PER_ROUND:
            posterior[window_index(linear)] = value
            candidate[window_index(linear)] = mech < case["mechs"][slot]
    checks, syndrome, enable = [], [], []
    for enabled, raw, active, history in case["checks"]:
        checks.append([window_index(g) for g in active])
        syndrome.append(raw ^ (sum(history) & 1))
        enable.append(enabled)
    result = osd.solve(osd.System(posterior, candidate, checks, np.array(syndrome), np.array(enable)))
    rows = min(result.rows, osd.OSD_ROWS + 1)
    decision = sorted(np.flatnonzero(result.decision).tolist()) if result.found else []
    return osd.OUTCOME_NAMES[result.outcome], rows, result.kept, decision


def main():
    agree = differ = 0
    for case in read_cases(sys.argv[1]):
        got = replay(case)
        want = (case["outcome"], case["rows"], case["kept"], case["decision"])
        if got == want:
            agree += 1
        else:
            differ += 1
            print(f"{case['name']}: testbench {want[:3]}, model {got[:3]}, "
                  f"decisions {'equal' if got[3] == want[3] else 'differ'}")
    print(f"{agree} passes agree with the reference model, {differ} differ")
    return 1 if differ or not agree else 0


if __name__ == "__main__":
    sys.exit(main())
