#!/usr/bin/env python3

import argparse
import concurrent.futures
import csv
import hashlib
import re
import shutil
import subprocess
import sys
import tempfile
import threading
from pathlib import Path
from types import SimpleNamespace

# Keep the bytecode cache out of the source tree
sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

UNITS = ["regs", "doorbell", "arb", "fetch", "cmd", "xlat", "dma", "buf", "pi", "cpl", "irq", "fw"]
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
MAX_WAIVED = 2
TABLE = Path("dv/mutants/table.csv")
ENABLED = Path("dv/mutants/enabled.txt")
RANDOM_SOURCE_SEED = b"unv-mutants"

# FAULT OPERATORS
# Each takes the code part of a line and returns it changed, or None where it does not apply.


def _sub_first(pattern, replacement, outside_selects=False):
    def operator(code):
        for match in re.finditer(pattern, code):
            prefix = code[:match.start()]
            if outside_selects and prefix.count("[") > prefix.count("]"):
                continue
            return prefix + match.expand(replacement) + code[match.end():]
        return None
    return operator


def _invert_condition(code):
    match = re.search(r"\b(if|while)\s*\(", code)
    if not match:
        return None
    start = match.end()
    depth = 1
    for index in range(start, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return f"{code[:start]}!({code[start:index]}){code[index:]}"
    return None


OPERATORS = [
    ("invert condition", _invert_condition),
    ("== to !=", _sub_first(r"(?<![=!<>])==(?!=)", "!=")),
    ("!= to ==", _sub_first(r"!=(?!=)", "==")),
    ("< to <=", _sub_first(r"(?<=\s)<(?=\s)", "<=")),
    ("> to >=", _sub_first(r"(?<=\s)>(?=\s)", ">=")),
    ("+ 1 to + 0", _sub_first(r"\+\s*1\b(?!')", "+ 0", outside_selects=True)),
    ("- 1 to - 0", _sub_first(r"(?<![-\[:])-\s*1\b(?!')", "- 0", outside_selects=True)),
    ("&& to ||", _sub_first(r"&&", "||")),
    ("|| to &&", _sub_first(r"\|\|", "&&")),
    ("& to |", _sub_first(r"(?<![&|])&(?![&|=])(?=\s)", "|")),
    ("| to &", _sub_first(r"(?<![&|])\|(?![&|=])(?=\s)", "&")),
    ("swap a constant bit", lambda code: _swap_bit(code)),
    ("drop a term", _sub_first(r"\s*(&&|\|\|)\s*!?[A-Za-z_][\w.\[\]]*(?=\s*[);])", "")),
    ("drop a negation", _sub_first(r"(?<![!=])!(?=[A-Za-z_(])", "")),
]


def _swap_bit(code):
    match = re.search(r"1'b([01])", code)
    if not match:
        return None
    flipped = "1" if match.group(1) == "0" else "0"
    return code[:match.start()] + f"1'b{flipped}" + code[match.end():]


def split_comment(line):
    index = line.find("//")
    return (line, "") if index < 0 else (line[:index], line[index:])


def mutate(line, start):
    code, comment = split_comment(line)
    if not code.strip():
        return None
    for step in range(len(OPERATORS)):
        name, operator = OPERATORS[(start + step) % len(OPERATORS)]
        changed = operator(code)
        if changed is not None and changed != code:
            return name, changed + comment
    return None


# CANDIDATE LINES
def unit_files(root):
    files = []
    for unit in UNITS:
        files += sorted(path for path in (root / "rtl" / unit).glob(f"unv_{unit}*.sv")
                        if not path.name.endswith("_pkg.sv"))
    return files


def classify(path):
    lines = path.read_text().splitlines()
    kinds = []
    depth = 0
    in_block = False
    single = False
    for text in lines:
        code, _ = split_comment(text)
        starts = re.search(r"\balways_(ff|comb)\b", code)
        if starts and not in_block:
            in_block = True
            depth = 0
            single = "begin" not in code
        if in_block:
            depth += len(re.findall(r"\bbegin\b|\bcase\b|\bcasez\b|\bunique\s+case\b", code))
            depth -= len(re.findall(r"\bend\b|\bendcase\b", code))
            assigns = re.search(r"(<=|(?<![=!<>])=(?!=))", code) and not re.search(r"\bfor\s*\(", code)
            condition = re.search(r"\b(if|case)\s*\(|\?", code)
            kinds.append("control" if (assigns or condition) else "")
            if (single and ";" in code) or (not single and depth <= 0 and not starts):
                in_block = False
            elif not single and depth <= 0 and starts and "begin" in code and "end" in code:
                in_block = False
        else:
            stripped = code.strip()
            data = stripped.startswith("assign ")
            kinds.append("data" if data else "")
    return lines, kinds


def candidates(root):
    pools = {"control": [], "data": []}
    for path in unit_files(root):
        lines, kinds = classify(path)
        for number, (text, kind) in enumerate(zip(lines, kinds), start=1):
            if kind and mutate(text, 0) is not None:
                pools[kind].append(f"{path.relative_to(root)}:{number}")
    return pools


def random_source(directory):
    path = directory / "random-source"
    block = RANDOM_SOURCE_SEED
    with open(path, "wb") as handle:
        for _ in range(4096):
            block = hashlib.sha256(block).digest()
            handle.write(block)
    return path


def shuf(items, count, source):
    if not items or count <= 0:
        return []
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(items) + "\n", text=True, capture_output=True,
                            check=True)
    return result.stdout.split()


# TABLE
def read_table(path):
    if not path.exists():
        return []
    with open(path, newline="") as handle:
        rows = list(csv.DictReader(handle))
    for row in rows:
        if list(row) != COLUMNS:
            raise SystemExit(f"{path}: columns must be {','.join(COLUMNS)}")
    return rows


def write_table(path, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    root = Path(args.root).resolve()
    table = root / TABLE
    rows = read_table(table)
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    pools = candidates(root)
    free = {kind: [item for item in pool if item not in taken] for kind, pool in pools.items()}

    # Half in control logic; a short data pool is made up from control lines
    data_count = min(args.count - args.count // 2, len(free["data"]))
    wanted = {"control": args.count - data_count, "data": data_count}
    if len(free["control"]) < wanted["control"]:
        raise SystemExit(f"only {len(free['control'])} control and {len(free['data'])} data "
                         f"lines to draw from, {args.count} wanted")
    with tempfile.TemporaryDirectory() as scratch:
        source = random_source(Path(scratch))
        picked = []
        for kind in ("control", "data"):
            picked += [(kind, item) for item in shuf(free[kind], wanted[kind], source)]
    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    for offset, (kind, item) in enumerate(picked):
        name, _, number = item.rpartition(":")
        text = (root / name).read_text().splitlines()[int(number) - 1]
        operator, changed = mutate(text, next_id + offset)
        unit = Path(name).parts[1]
        rows.append({"id": str(next_id + offset), "unit": unit, "file": name, "line": number,
                     "kind": f"{kind}: {operator}", "old": text.strip(), "new": changed.strip(),
                     "test": ""})
    write_table(table, rows)
    print(f"{len(picked)} rows added to {TABLE}, {len(rows)} in all")
    return 0


# RUN
def copy_tree(root, target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for name in ("rtl", "dv", "scripts"):
        shutil.copytree(root / name, target / name, ignore=shutil.ignore_patterns("build"))


def find_test(root, ident):
    suite, _, name = ident.partition("/")
    problems = []
    for test in run_tests.discover(root, problems):
        if test.suite == suite and test.name == name:
            return test
    return None


def compiles(root, test, log):
    command = ["verilator", "--lint-only", "--timing", "-Wno-fatal", "-f", test.files,
               "--top-module", test.top]
    result = subprocess.run(command, cwd=root, capture_output=True, text=True)
    log.write_text(result.stdout + result.stderr)
    return result.returncode == 0


def run(args):
    root = Path(args.root).resolve()
    rows = read_table(root / TABLE)
    if args.enabled:
        enabled = run_tests.read_list(root / args.enabled) if (root / args.enabled).exists() else []
        if not enabled:
            print("no unit is enabled for mutants in CI")
            return 0
        rows = [row for row in rows if row["unit"] in enabled]
        print(f"units enabled for mutants: {' '.join(enabled)}")
    if not rows:
        print("the mutant table has no row to run")
        return 0 if args.enabled else 1

    simulators = dict(entry.partition("=")[::2] for entry in args.sim)
    sim = next(iter(simulators), "verilator")
    build = Path(args.build).resolve()

    def options_for(folder):
        return SimpleNamespace(sim=simulators, seed=args.seed, max_cycles=args.max_cycles, jobs=1,
                               timeout=args.timeout, build=folder)

    # The named test must pass on the unchanged tree first, once a test
    baseline = {}
    baseline_runners = []
    baseline_locks = {}
    guard = threading.Lock()

    def baseline_of(test_name, test):
        with guard:
            lock = baseline_locks.setdefault(test_name, threading.Lock())
        with lock:
            if test_name not in baseline:
                runner = run_tests.Runner(options_for(build / "baseline" / test_name), root)
                passed, reason, _, _ = runner.execute(sim, test)
                baseline[test_name] = (passed, reason)
                baseline_runners.append(runner)
            return baseline[test_name]

    def run_row(row):
        ident = row["id"]
        test_name = row["test"].strip()
        path = root / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        number = int(row["line"])
        if number > len(lines) or lines[number - 1].strip() != row["old"]:
            # Edits above the line move it; an old text found exactly once still counts
            places = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
            if len(places) != 1:
                return ident, "line gone", "remove the row"
            number = places[0]
        if not test_name:
            return ident, "no test", "the test column is empty"
        # A waived row's reason is in the table's notes
        if test_name == "waived":
            return ident, "waived", "see the table's notes"
        test = find_test(root, test_name)
        if test is None:
            return ident, "no test", f"{test_name} is not in any test list"
        passed, reason = baseline_of(test_name, test)
        if not passed:
            return ident, "no result", f"{test_name} fails unchanged: {reason}"

        copy = build / f"m{ident}"
        copy_tree(root, copy)
        target = copy / row["file"]
        text = target.read_text().splitlines(keepends=True)
        original = text[number - 1]
        indent = original[:len(original) - len(original.lstrip())]
        text[number - 1] = indent + row["new"] + "\n"
        target.write_text("".join(text))

        if not compiles(copy, test, copy / "compile.log"):
            return ident, "build error", f"remove the row, see {copy / 'compile.log'}"
        runner = run_tests.Runner(options_for(copy / "build"), copy)
        passed, reason, log, _ = runner.execute(sim, test)
        # The copy's compiled image is not needed once its run is over
        runner.drop_images(sim)
        if passed:
            return ident, "survived", test_name
        if reason == "wall-clock time-out":
            return ident, "time-out", f"not a kill, {log}"
        return ident, "killed", f"{test_name}: {reason}"

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(run_row, rows))
    # The unchanged tree's images are not needed past the last row either
    for runner in baseline_runners:
        runner.drop_images(sim)

    for ident, status, detail in results:
        print(f"mutant {ident:>3}  {status:11} {detail}")
    killed = sum(1 for _, status, _ in results if status == "killed")
    waived = sum(1 for _, status, _ in results if status == "waived")
    print(f"{killed} killed, {waived} waived, {len(results) - killed - waived} not killed")
    if sum(1 for row in read_table(root / TABLE) if row["test"].strip() == "waived") > MAX_WAIVED:
        print(f"more than {MAX_WAIVED} rows of the table are waived")
        return 1
    return 0 if killed + waived == len(results) else 1


def main():
    parser = argparse.ArgumentParser(description="Draw and run the mutant table.")
    parser.add_argument("--root", default=".")
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--count", type=int, default=30)
    running = commands.add_parser("run")
    running.add_argument("--build", default="build/mutants")
    running.add_argument("--sim", action="append", default=[], metavar="NAME=COMMAND")
    running.add_argument("--enabled", default="")
    running.add_argument("--seed", type=int, default=1)
    running.add_argument("-j", "--jobs", type=int, default=1, help="mutants run at once")
    running.add_argument("--max-cycles", type=int, default=2_000_000)
    running.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
