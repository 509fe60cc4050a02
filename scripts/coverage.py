#!/usr/bin/env python3

import argparse
import fnmatch
import re
import sys
from pathlib import Path

TARGET = 90.0  # per cent of lines and of branches, whole design and each unit
RECORD = re.compile(r"^C '(.*)' (\d+)$")
COVER_NAME = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property\b", re.MULTILINE)


def read_points(path, points, problems):
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not raw or raw.startswith("#"):
            continue
        match = RECORD.match(raw)
        if not match:
            problems.append(f"{path}:{number}: cannot read the line")
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        kind = fields.get("page", "").partition("/")[0]
        # Points merge over instances and testbenches: a point is hit when any run hit it
        key = (kind, fields.get("f", ""), int(fields.get("l", "0")), int(fields.get("n", "0")),
               fields.get("o", ""))
        entry = points.setdefault(key, [0, fields.get("S", ""), fields.get("h", "")])
        entry[0] += int(match.group(2))


def span(text, first):
    lines = set()
    for part in text.split(","):
        low, _, high = part.partition("-")
        if low.isdigit():
            lines.update(range(int(low), int(high or low) + 1))
    return lines or {first}


def read_exclusions(path, problems):
    rules = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 1)
        if len(words) < 2:
            problems.append(f"{path.name}:{number}: an exclusion needs its reason")
            continue
        pattern, _, lines = words[0].partition(":")
        if lines and not re.fullmatch(r"\d+(-\d+)?", lines):
            problems.append(f"{path.name}:{number}: cannot read '{words[0]}'")
            continue
        rules.append((pattern, span(lines, 0) if lines else None, words[1]))
    return rules


def excluded(rules, file, lines):
    for pattern, only, _ in rules:
        if fnmatch.fnmatch(file, pattern) and (only is None or lines <= only):
            return True
    return False


# A unit is a folder of rtl/; any other file counted stands as its own unit
def unit_of(file):
    parts = Path(file).parts
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else file


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def read_known(path):
    known = {}
    if path.exists():
        for raw in path.read_text().splitlines():
            line = raw.strip()
            if line and not line.startswith("#"):
                ident, _, reason = line.partition(" ")
                known[ident] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover point report of "
                                                 "the Verilator coverage runs.")
    parser.add_argument("--build", required=True, help="the runner's --build of the runs")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--covers", default="dv/tb/unv_tb_covers.svh")
    parser.add_argument("--known", default="dv/tests/known_failures.txt")
    parser.add_argument("--annotate", default="", help="folder for the per-file listings")
    args = parser.parse_args()

    root = Path(__file__).resolve().parent.parent
    problems = []
    files = sorted((Path(args.build) / "tests" / "verilator").glob("**/coverage.dat"))
    if not files:
        print(f"FAIL  no coverage.dat under {args.build}/tests/verilator")
        print("0 passed, 1 failed")
        return 1
    points = {}
    for path in files:
        read_points(path, points, problems)
    rules = read_exclusions(root / args.exclusions, problems)
    known = read_known(root / args.known)

    # LINES AND BRANCHES BY UNIT
    lines = {}  # (file, line) -> hit
    branches = {}  # unit -> [hit, total]
    missed_branches = {}
    for (kind, file, line, column, comment), (count, lines_text, _) in points.items():
        covered = span(lines_text, line)
        if kind == "v_line":
            if excluded(rules, file, covered):
                continue
            for number in covered:
                lines[(file, number)] = lines.get((file, number), False) or count > 0
        elif kind == "v_branch":
            if excluded(rules, file, {line}):
                continue
            entry = branches.setdefault(unit_of(file), [0, 0])
            entry[1] += 1
            if count > 0:
                entry[0] += 1
            else:
                missed_branches.setdefault(file, []).append(f"{line}:{comment}")
    line_units = {}
    for (file, number), hit in lines.items():
        entry = line_units.setdefault(unit_of(file), [0, 0])
        entry[1] += 1
        entry[0] += hit

    results = []
    print(f"{'unit':10} {'lines':>17} {'branches':>17}")
    for unit in sorted(set(line_units) | set(branches)):
        line_hit, line_total = line_units.get(unit, [0, 0])
        branch_hit, branch_total = branches.get(unit, [0, 0])
        print(f"{unit:10} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):5.1f}% "
              f"{branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):5.1f}%")
        results.append((f"coverage/{unit}",
                        percent(line_hit, line_total) >= TARGET and
                        percent(branch_hit, branch_total) >= TARGET))
    line_hit = sum(hit for hit, _ in line_units.values())
    line_total = sum(total for _, total in line_units.values())
    branch_hit = sum(hit for hit, _ in branches.values())
    branch_total = sum(total for _, total in branches.values())
    print(f"{'design':10} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):5.1f}% "
          f"{branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):5.1f}%")
    results.append(("coverage/design_lines", percent(line_hit, line_total) >= TARGET))
    results.append(("coverage/design_branches", percent(branch_hit, branch_total) >= TARGET))
    if not line_total or not branch_total:
        problems.append("no line or branch point of the design was found")

    # COVER POINTS
    names = COVER_NAME.findall((root / args.covers).read_text())
    if not names:
        problems.append(f"{args.covers} names no cover point")
    hits = {}
    for (kind, file, line, column, comment), (count, _, hier) in points.items():
        if kind == "v_user":
            label = comment.rpartition(".")[2] if comment else hier.rpartition(".")[2]
            hits[label] = hits.get(label, 0) + count
    print()
    for name in names:
        count = next((value for label, value in hits.items() if label == name or
                      label.endswith(name)), None)
        if count is None:
            problems.append(f"cover point {name} is not in the coverage data")
            continue
        print(f"cover {name:28} {count}")
        results.append((f"coverage/{name}", count > 0))

    # LISTINGS OF WHAT IS MISSED
    if args.annotate:
        folder = Path(args.annotate)
        folder.mkdir(parents=True, exist_ok=True)
        by_file = {}
        for (file, number), hit in lines.items():
            by_file.setdefault(file, {})[number] = hit
        for file, marks in sorted(by_file.items()):
            source = (root / file).read_text().splitlines() if (root / file).exists() else []
            out = []
            for number, text in enumerate(source, 1):
                mark = {True: "   ", False: "-->"}.get(marks.get(number), "   ")
                out.append(f"{mark} {number:5} {text}")
            for item in missed_branches.get(file, []):
                out.append(f"branch never taken: {item}")
            (folder / (file.replace("/", "__") + ".txt")).write_text("\n".join(out) + "\n")
        print(f"\nlistings of missed lines in {folder}")

    print()
    passed = failed = 0
    for ident, ok in results:
        listed = ident in known
        if ok:
            passed += 1
            if listed:
                print(f"PASS  {ident} (listed as a known failure: remove it)")
        elif listed:
            print(f"KNOWN FAIL {ident} ({known[ident]})")
            passed += 0
        else:
            print(f"FAIL  {ident}")
            failed += 1
    for problem in problems:
        print(f"FAIL  {problem}")
    failed += len(problems)
    print(f"coverage report from {len(files)} runs, target {TARGET:.0f} % of lines and of "
          f"branches")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
