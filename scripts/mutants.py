#!/usr/bin/env python3
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

FIELDS = ["id", "file", "line", "old", "new", "test", "seed", "status"]
MAX_WAIVED = 2
EQUIV_DIR = "dv/mutants/equiv"

# fault operators, in the order in which a row picks them
OPERATORS = [
    ("eq to ne", re.compile(r"(?<![=!<>])==(?![=?])"), lambda m: "!="),
    ("ne to eq", re.compile(r"!=(?![=?])"), lambda m: "=="),
    ("and to or", re.compile(r"&&"), lambda m: "||"),
    ("or to and", re.compile(r"\|\|"), lambda m: "&&"),
    ("bit and to or", re.compile(r"(?<![&])&(?![&=])"), lambda m: "|"),
    ("bit or to and", re.compile(r"(?<![|])\|(?![|=\-])"), lambda m: "&"),
    ("plus to minus", re.compile(r"(?<![+])\+(?![+:=])"), lambda m: "-"),
    ("minus to plus", re.compile(r"(?<![\-])-(?![\-:>=])"), lambda m: "+"),
    ("lt to le", re.compile(r"(?<![<])<(?![<=\-])"), lambda m: "<="),
    ("gt to ge", re.compile(r"(?<![>\-=])>(?![>=])"), lambda m: ">="),
    ("ge to gt", re.compile(r"(?<![>])>="), lambda m: ">"),
    ("constant plus one", re.compile(r"(\d+'[dD])(\d+)|(?<![\w'$.])(\d+)(?![\w'.])"),
     lambda m: m.group(1) + str(int(m.group(2)) + 1) if m.group(1) else str(int(m.group(3)) + 1)),
    ("invert condition", re.compile(r"\bif\s*\("), None),
    ("swap 0 and 1", re.compile(r"(?<![\w])(1'b|')([01])(?![\w])"),
     lambda m: m.group(1) + ("1" if m.group(2) == "0" else "0")),
]

CONTROL = re.compile(r"\b(if|else|case|casez|unique|priority)\b|state|valid|ready|enable"
                     r"|\b\w*_en\b|\ben_\w*", re.IGNORECASE)
SKIP_START = re.compile(r"^(input|output|inout|parameter|localparam|typedef|import|module|endmodule"
                        r"|package|endpackage|function|endfunction|logic|wire|reg|bit|int|integer"
                        r"|genvar|assert|assume|cover|property|endproperty|`)\b")
DECLARATION = re.compile(r"^[A-Za-z_]\w*(::\w+)?(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*[;,]$"
                         r"|^[A-Z][A-Z0-9_]*\s*=")
SKIP_ANY = re.compile(r"\$(display|error|fatal|warning|info)|\bassert\b|\brst_ni\b")


def read_table(path):
    if not path.exists():
        return []
    with path.open(newline="") as handle:
        reader = csv.DictReader(handle)
        if reader.fieldnames != FIELDS:
            sys.exit(f"{path}: columns must be {','.join(FIELDS)}, found {reader.fieldnames}")
        return list(reader)


def write_table(path, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    with path.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def read_list(path):
    names = []
    if path.exists():
        for raw in path.read_text().splitlines():
            line = raw.split("#", 1)[0].split("//", 1)[0].strip()
            if line and not line.startswith(("-", "+")):
                names.append(line.split()[0])
    return names


def code_part(line):
    return line.split("//", 1)[0]


def candidate_lines(path):
    lines = path.read_text().splitlines()
    in_comment = False
    conditionals = []
    for number, line in enumerate(lines, 1):
        text = line
        if in_comment:
            if "*/" not in text:
                continue
            text = text.split("*/", 1)[1]
            in_comment = False
        if "/*" in text:
            before, after = text.split("/*", 1)
            in_comment = "*/" not in after
            text = before
        stripped = code_part(text).strip()
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifdef", "ifndef"):
                conditionals.append((kind, name))
            elif kind == "else" and conditionals:
                kind_open, name_open = conditionals.pop()
                conditionals.append(("ifdef" if kind_open == "ifndef" else "ifndef", name_open))
            elif kind == "endif" and conditionals:
                conditionals.pop()
            continue
        if ("ifndef", "SYNTHESIS") in conditionals:
            continue
        if not stripped or SKIP_START.match(stripped) or SKIP_ANY.search(stripped) \
                or DECLARATION.match(stripped):
            continue
        if any(pattern.search(stripped) for _, pattern, _ in OPERATORS):
            yield number, line


def invert_condition(line, start):
    open_at = line.index("(", start)
    depth = 0
    for index in range(open_at, len(line)):
        if line[index] == "(":
            depth += 1
        elif line[index] == ")":
            depth -= 1
            if depth == 0:
                inner = line[open_at + 1:index]
                return line[:open_at] + "(!(" + inner + "))" + line[index + 1:]
    return None


def mutate(line, row_number):
    # the first operator that applies, counting from the row's own place in the list
    code = code_part(line)
    for step in range(len(OPERATORS)):
        _, pattern, replace = OPERATORS[(row_number + step) % len(OPERATORS)]
        match = pattern.search(code)
        if not match:
            continue
        if replace is None:
            new = invert_condition(line, match.start())
            if new is None:
                continue
            return new
        return line[:match.start()] + replace(match) + line[match.end():]
    return None


def shuffle(items, count, seed, work):
    if count <= 0 or not items:
        return []
    listing = Path(work) / "pool.txt"
    listing.write_text("".join(f"{item}\n" for item in items))
    result = subprocess.run(
        ["bash", "-c", 'shuf -n "$1" --random-source=<(yes "$2") "$3"', "shuf",
         str(count), str(seed), str(listing)],
        check=True, stdout=subprocess.PIPE, text=True)
    return result.stdout.split()


def catching_test(path):
    stem = Path(path).stem
    tests = []
    for sources in sorted(Path("dv/unit").glob("*/sources.f")):
        listed = read_list(sources)
        if path in listed:
            tests.append((len(listed), sources.parent.name))
    for _, name in tests:
        if f"fbp_{name}" == stem:
            return name
    return min(tests)[1] if tests else ""


def draw(args):
    table_path = Path(args.table)
    rows = read_table(table_path)
    taken = {(row["file"], int(row["line"])) for row in rows}
    files = [path for path in read_list(Path(args.list))
             if path.endswith((".sv", ".v")) and not path.endswith("_pkg.sv")]
    if not files:
        sys.exit(f"mutants: {args.list} lists no RTL unit")

    control, other = [], []
    texts = {}
    for path in files:
        for number, line in candidate_lines(Path(path)):
            if (path, number) in taken:
                continue
            key = f"{path}:{number}"
            texts[key] = line
            (control if CONTROL.search(code_part(line)) else other).append(key)

    if args.kind == "control":
        want_control, want_other = args.count, 0
    elif args.kind == "other":
        want_control, want_other = 0, args.count
    else:
        want_control = args.count // 2
        want_other = args.count - want_control
        if len(control) < want_control:
            want_other += want_control - len(control)
        if len(other) < want_other:
            want_control += want_other - len(other)
    with tempfile.TemporaryDirectory() as work:
        picked = shuffle(control, want_control, args.seed, work) + \
            shuffle(other, want_other, args.seed, work)

    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    added = 0
    for key in picked:
        path, number = key.rsplit(":", 1)
        old = texts[key]
        new = mutate(old, next_id + added)
        if new is None or new == old:
            continue
        test = catching_test(path)
        rows.append({"id": f"M{next_id + added:02d}", "file": path, "line": number, "old": old,
                     "new": new, "test": test, "seed": "", "status": "open" if test else "no-test"})
        added += 1
    write_table(table_path, rows)
    print(f"mutants: drew {added} rows with seed {args.seed}, kind {args.kind} "
          f"({len(control)} control and {len(other)} other lines to draw from)")
    return 0


def locate(row):
    # a row is found by its old text, so edits elsewhere in the file leave it in place; where the
    # text occurs more than once the recorded line number picks the nearest occurrence
    path = Path(row["file"])
    if not path.exists():
        return None
    lines = path.read_text().splitlines()
    wanted = row["old"].strip()
    matches = [index + 1 for index, line in enumerate(lines) if line.strip() == wanted]
    if not matches:
        return None
    hint = int(row["line"]) if row["line"].isdigit() else 0
    return min(matches, key=lambda number: (abs(number - hint), number))


def follow(row, number):
    # take over the file's indentation, which formatting may have changed
    line = Path(row["file"]).read_text().splitlines()[number - 1]
    indent = line[:len(line) - len(line.lstrip())]
    row["line"] = str(number)
    row["old"] = indent + row["old"].strip()
    row["new"] = indent + row["new"].strip()


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    subprocess.run(
        f"tar -C . --exclude=./build --exclude=./.git -cf - . | tar -C '{destination}' -xf -",
        shell=True, check=True)


def run_test(tree, test, seeds, log, timeout, cache, stop_at_fail=True):
    environment = dict(os.environ, TEST_BUILD="build/test", UNIT_VFLAGS="-Wno-fatal",
                       UNIT_SEEDS=" ".join(seeds), STOP_AT_FIRST_FAIL="1" if stop_at_fail else "0",
                       CCACHE_DIR=str(cache), CCACHE_BASEDIR=str(Path(tree).resolve()))
    try:
        result = subprocess.run(["scripts/unit_test.sh", test], cwd=tree, env=environment,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                stdin=subprocess.DEVNULL, timeout=timeout)
        log.write_text(result.stdout)
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        log.write_text(output if isinstance(output, str) else output.decode(errors="replace"))
        code = 3
    return code, seed_results(Path(tree) / "build/test" / test / "result.txt")


def seed_results(path):
    # pass or fail of each seed that ran, from the test's own result file
    found = {}
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split()
            if len(fields) >= 3 and fields[1].isdigit():
                found[fields[1]] = fields[2]
    return found


def test_seeds(test):
    path = Path("dv/unit") / test / "seeds"
    if not path.exists():
        return ["1", "2", "3"]
    return re.sub(r"#.*", "", path.read_text()).split()


def build_size(test_build, test):
    # megabytes of C++ in the test step's build of the test, where that build exists
    log = test_build / test / "build.log"
    if log.exists():
        found = re.search(r"into ([0-9.]+) MB in", log.read_text(errors="replace"))
        if found:
            return float(found.group(1))
    return 0.0


def mutant_copy(row, number, tree):
    copy_tree(tree)
    target = tree / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    ending = "\n" if lines[number - 1].endswith("\n") else ""
    lines[number - 1] = row["new"] + ending
    target.write_text("".join(lines))


def prove(row, number, build, timeout, keep):
    # gold and gate copies side by side, read by the row's own proof: an eqy configuration for a
    # change that keeps every register, a SymbiYosys miter for one that only the reset tells apart
    configs = [Path(EQUIV_DIR) / f"{row['id']}.{kind}" for kind in ("eqy", "sby")]
    configs = [config for config in configs if config.exists()]
    log = build / f"{row['id']}.log"
    if len(configs) != 1:
        log.write_text(f"{EQUIV_DIR} must hold exactly one proof of {row['id']}\n")
        return "no-proof"
    config = configs[0]
    work = build / row["id"]
    if work.exists():
        shutil.rmtree(work)
    copy_tree(work / "gold")
    mutant_copy(row, number, work / "gate")
    tool = os.environ.get("EQY", "eqy") if config.suffix == ".eqy" else os.environ.get("SBY", "sby")
    command = [tool, "-f"] + (["-j", "1"] if config.suffix == ".eqy" else []) + \
        ["-d", "proof", str(config.resolve())]
    try:
        result = subprocess.run(command, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, stdin=subprocess.DEVNULL, timeout=timeout)
        output = result.stdout
        proved = result.returncode == 0 and "DONE (PASS" in output
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        output = output if isinstance(output, str) else output.decode(errors="replace")
        proved = False
    log.write_text(output)
    if not keep:
        shutil.rmtree(work, ignore_errors=True)
    return "equivalent" if proved else "not-proved"


def run(args):
    table_path = Path(args.table)
    rows = read_table(table_path)
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    joined = set(read_list(Path(args.joined))) if args.joined else None
    if joined is not None and not joined:
        print(f"mutants: {args.joined} lists no unit, so no mutant ran")
        print("mutants: 0 passed, 0 failed")
        return 0

    selected = [row for row in rows
                if joined is None or row["file"] in joined or Path(row["file"]).stem in joined]
    if args.ids:
        selected = [row for row in selected if row["id"] in args.ids.split(",")]
    if not selected:
        print("mutants: no row of the table belongs to a joined unit")
        print("mutants: 0 passed, 0 failed")
        return 0

    cache = Path(os.environ.get("CCACHE_DIR", build.resolve().parent / "ccache"))
    timeout = args.timeout
    outcome = {}
    located = {}
    for row in selected:
        number = locate(row)
        if row["status"].startswith("waived"):
            outcome[row["id"]] = "waived"
        elif number is None:
            outcome[row["id"]] = "line-gone"
        elif row["status"].startswith("equivalent"):
            located[row["id"]] = number
        elif not row["test"]:
            outcome[row["id"]] = "no-test"
        else:
            located[row["id"]] = number

    # A row with a killing seed runs that seed alone. A row without one, or with a seed that its
    # test no longer lists, runs every seed of the test up to the first that fails, and that seed
    # goes into the table.
    def row_seeds(row):
        listed = test_seeds(row["test"])
        return [row["seed"]] if row["seed"] in listed else listed

    # Each test once on an unchanged copy, at every seed that one of its rows runs. Within CI the
    # test step has already built and run the same tree with the same options, so its seed results
    # (--baseline) stand for that copy, and a seed it did not run is run here.
    baseline_logs = {}

    def baseline_of(test, seeds):
        earlier = {seed: seed_results(Path(args.baseline) / test / f"seed{seed}.result").get(seed)
                   for seed in seeds} if args.baseline else {}
        if earlier and all(earlier.values()):
            baseline_logs[test] = Path(args.baseline) / test
            return {seed: status == "pass" for seed, status in earlier.items()}
        baseline_logs[test] = build / f"baseline_{test}.log"
        tree = build / f"baseline_{test}"
        copy_tree(tree)
        code, found = run_test(tree, test, seeds, build / f"baseline_{test}.log", timeout, cache,
                               stop_at_fail=False)
        shutil.rmtree(tree, ignore_errors=True)
        return {seed: code in (0, 1) and found.get(seed) == "pass" for seed in seeds}

    def run_row(row):
        number = located[row["id"]]
        if row["status"].startswith("equivalent"):
            return prove(row, number, build, timeout, args.keep), ""
        tree = build / row["id"]
        mutant_copy(row, number, tree)
        seeds = row_seeds(row)
        code, found = run_test(tree, row["test"], seeds, build / f"{row['id']}.log", timeout, cache)
        if not args.keep:
            shutil.rmtree(tree, ignore_errors=True)
        killer = next((seed for seed in seeds if found.get(seed) == "fail"), "")
        status = {0: "survived", 1: "killed", 2: "build-error", 3: "timeout"}.get(code, "killed")
        return status, killer if status == "killed" else ""

    for row in selected:
        if row["id"] in located:
            follow(row, located[row["id"]])

    # Baselines and rows start together, the largest test builds first, and a row counts only once
    # the baseline of its test has passed at the seeds it ran.
    wanted = {}
    for row in selected:
        if row["id"] in located and not row["status"].startswith("equivalent"):
            wanted.setdefault(row["test"], set()).update(row_seeds(row))
    tests = sorted(wanted)
    pending = [row for row in selected if row["id"] in located]
    pending.sort(key=lambda row: -build_size(build.parent / "test", row["test"]))
    tests.sort(key=lambda test: -build_size(build.parent / "test", test))
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        baselines = {test: pool.submit(baseline_of, test, sorted(wanted[test], key=int))
                     for test in tests}
        results = {row["id"]: pool.submit(run_row, row) for row in pending}
        baseline = {test: future.result() for test, future in baselines.items()}
        for row in pending:
            result, killer = results[row["id"]].result()
            if not row["status"].startswith("equivalent"):
                if not all(baseline[row["test"]].get(seed) for seed in row_seeds(row)):
                    result = "baseline-fail"
                elif killer:
                    row["seed"] = killer
            outcome[row["id"]] = result
    for test, good in sorted(baseline.items()):
        failing = [seed for seed, passed in good.items() if not passed]
        if failing:
            print(f"  test {test} fails without a mutant at seed {', '.join(failing)} "
                  f"(see {baseline_logs[test]})")

    # survivors listed as known issues, one "mutant:<id> <reason>" line each
    known = {}
    if args.known and Path(args.known).exists():
        for raw in Path(args.known).read_text().splitlines():
            fields = raw.split("#", 1)[0].split(None, 1)
            if fields and fields[0].startswith("mutant:"):
                if len(fields) < 2:
                    sys.exit(f"mutants: {args.known}: {fields[0]} needs a reason")
                known[fields[0][len("mutant:"):]] = fields[1]

    counts = {}
    for row in selected:
        status = outcome[row["id"]]
        if status in ("killed", "survived", "build-error", "timeout", "line-gone", "no-test"):
            row["status"] = status
        counts[status] = counts.get(status, 0) + 1
        shown = row["status"] if status in ("waived", "equivalent") else status
        seed = f" seed {row['seed']}" if row["seed"] and status != "equivalent" else ""
        print(f"  {row['id']}  {shown:13} {row['file']}:{row['line']}  {row['test']}{seed}")
        if status == "survived" and row["id"] in known:
            print(f"        known survivor ({known[row['id']]})")
        elif row["id"] in known:
            print(f"        listed as a known survivor but {status} now (remove it from {args.known})")
    write_table(table_path, rows)
    excused = sum(1 for row in selected if outcome[row["id"]] == "survived" and row["id"] in known)

    waived = sum(1 for row in rows if row["status"].startswith("waived"))
    passed = sum(counts.get(name, 0) for name in ("killed", "equivalent", "waived"))
    failed = sum(counts.get(name, 0) for name in
                 ("survived", "timeout", "no-test", "baseline-fail", "no-proof", "not-proved")) - excused
    leaving = counts.get("build-error", 0) + counts.get("line-gone", 0)
    print("mutants: " + ", ".join(f"{count} {name}" for name, count in sorted(counts.items())))
    if leaving:
        print(f"mutants: {leaving} rows do not build or lost their line; make mutants-prune removes them")
    if waived > MAX_WAIVED:
        print(f"mutants: {waived} rows are waived, at most {MAX_WAIVED} may be")
        failed += 1
    if excused:
        print(f"mutants: {excused} survivors listed as known issues in {args.known}, not counted below")
    print(f"mutants: {passed} passed, {failed} failed")
    return 1 if failed else 0


def prune(args):
    table_path = Path(args.table)
    rows = read_table(table_path)
    kept = [row for row in rows if row["status"] not in ("build-error", "line-gone")]
    for row in rows:
        if row not in kept:
            print(f"  removed {row['id']} ({row['status']})")
    write_table(table_path, kept)
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--table", required=True)
    drawing.add_argument("--list", required=True)
    drawing.add_argument("--seed", type=int, required=True)
    drawing.add_argument("--count", type=int, default=30)
    drawing.add_argument("--kind", choices=["both", "control", "other"], default="both")
    running = commands.add_parser("run")
    running.add_argument("--table", required=True)
    running.add_argument("--build", required=True)
    running.add_argument("--joined")
    running.add_argument("--ids")
    running.add_argument("--timeout", type=int, default=int(os.environ.get("MUTANT_TIMEOUT", "2400")))
    running.add_argument("--keep", action="store_true")
    running.add_argument("--jobs", type=int, default=1)
    running.add_argument("--known")
    running.add_argument("--baseline")
    pruning = commands.add_parser("prune")
    pruning.add_argument("--table", required=True)
    args = parser.parse_args()
    return {"draw": draw, "run": run, "prune": prune}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
