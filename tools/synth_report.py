#!/usr/bin/env python3

import argparse
import re
import sys
from collections import Counter
from pathlib import Path

MARGIN = 0.10  # share of the period that synthesis must leave free for layout
MEMORY_BITS = 4096  # arrays above this must be macros

ESTIMATE_MODULE = re.compile(r"^Module (\S+): period ([\d.]+)(?:, of which the aim leaves ([\d.]+) unused)?")
ESTIMATE_PATH = re.compile(r"^Path from (\S+) to (\S+): .*slack (-?[\d.]+)")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)")
STARTPOINT = re.compile(r"^Startpoint (\S+),")
CELLS_MODULE = re.compile(r"^=== (\S+) ===")
CELLS_TOTAL = re.compile(r"^\s*(\d+)\s+([\d.]+) cells$")
MEMORY = re.compile(r"^\S+ (\S+): .*= (\d+) bits")
WHOLE = re.compile(r"\[FLOW-040\] (.*)")


class Report:
    def __init__(self, folder):
        self.folder = Path(folder)
        self.failures = []

    def text(self, name):
        path = self.folder / name
        try:
            return path.read_text()
        except OSError as error:
            self.fail(f"{path} cannot be read ({error.__class__.__name__})")
            return ""

    def fail(self, message):
        self.failures.append(message)


def parse_checks(report):
    registers = clocked = margin = pin_trees = aim = None
    units = []
    untimed = []
    for line in report.text("checks.txt").splitlines():
        words = line.split()
        if words[:1] == ["margin"]:
            margin = float(words[1])
        elif words[:1] == ["pin_trees"]:
            pin_trees = int(words[1])
        elif words[:1] == ["aim"]:
            aim = float(words[1])
        elif words[:1] == ["registers"]:
            registers = int(words[1])
        elif words[:1] == ["registers_clocked"]:
            clocked = int(words[1])
        elif words[:1] == ["unit"]:
            units.append((words[1], words[2], int(words[3])))
        elif words[:1] == ["untimed_port"]:
            untimed.append((words[1], words[2], int(words[3])))
        elif words:
            report.fail(f"checks.txt: unparsed line '{line}'")
    if registers is None or clocked is None:
        report.fail("checks.txt: register counts missing")
    elif registers != clocked:
        report.fail(f"{registers - clocked} of {registers} registers have no clock")
    if margin is None or margin < MARGIN:
        report.fail(f"synthesis was not given the margin of {MARGIN:.0%} in its constraints")
    if pin_trees is None:
        report.fail("checks.txt: pin_trees missing")
    elif pin_trees < 1:
        report.fail("wide nets to data pins were left unbuffered, so the whole-design timing "
                    "would be taken before buffering")
    # An aim past the period would build for a slower clock than the one reported
    if aim is None:
        report.fail("checks.txt: aim missing")
    elif aim > 1.0:
        report.fail(f"synthesis aimed at {aim:.0%} of the period, past the period itself")
    if not units:
        report.fail("checks.txt: no unit listed")
    for module, instance, count in units:
        if count == 0:
            report.fail(f"{instance} ({module}) has no registers before synthesis")
    for port, direction, paths in untimed:
        # An unread input or a constant output has no path to time
        if paths:
            report.fail(f"port {port} ({direction}) has {paths} paths and is not timed")
    return units, untimed


def parse_cells(report):
    cells = {}
    module = None
    for line in report.text("cells.txt").splitlines():
        match = CELLS_MODULE.match(line)
        if match:
            module = match.group(1)
            continue
        match = CELLS_TOTAL.match(line)
        if match and module and module not in cells:
            cells[module] = (int(match.group(1)), float(match.group(2)))
    return cells


def parse_estimate(report):
    period = None
    paths = {}
    module = None
    unused = 0.0
    for line in report.text("estimate.txt").splitlines():
        match = ESTIMATE_MODULE.match(line)
        if match:
            module = match.group(1)
            period = float(match.group(2))
            paths.setdefault(module, [])
            if match.group(3) is None:
                report.fail(f"estimate.txt: {module} gives no share left unused by the aim")
                unused = 0.0
            else:
                unused = float(match.group(3))
            continue
        # Paths to and from the ports of a unit end at a budget, and the whole-design timing
        # covers them, so only paths between cells inside the unit are kept. Synthesis aims
        # short of the period, and the time that the aim leaves unused is given back, so that
        # the slack is taken at the period itself.
        match = ESTIMATE_PATH.match(line)
        if match and module and "/" in match.group(1) and "/" in match.group(2):
            paths[module].append((float(match.group(3)) + unused, match.group(1), match.group(2)))
    return period, paths


def parse_timing(report, instance):
    end = None
    for line in report.text(f"timing_{instance}.txt").splitlines():
        match = ENDPOINT.match(line)
        if match and end is None:
            end = (float(match.group(2)), match.group(1))
            continue
        match = STARTPOINT.match(line)
        if match and end is not None:
            return end[0], match.group(1), end[1]
    report.fail(f"timing_{instance}.txt: no timed path")
    return None


def main():
    parser = argparse.ArgumentParser(description="Summarize a synthesis run by unit.")
    parser.add_argument("folder", help="the run's output folder")
    parser.add_argument("log", help="the run's log")
    args = parser.parse_args()
    report = Report(args.folder)

    units, untimed = parse_checks(report)
    cells = parse_cells(report)
    period, estimates = parse_estimate(report)
    log = Path(args.log).read_text() if Path(args.log).exists() else ""
    whole = WHOLE.search(log)
    if not whole:
        report.fail(f"{args.log}: no whole-design timing note")
    if not period:
        report.fail("estimate.txt: no period")
        period = 0.0

    macros = Counter()
    macro_units = {}
    for line in report.text("macros.txt").splitlines():
        instance, kind = line.split()
        macros[kind] += 1
        unit = instance.split("/")[0]
        macro_units.setdefault(unit, Counter())[kind] += 1
    if not macros:
        report.fail("macros.txt: no macro in the netlist")
    for line in report.text("memories.txt").splitlines():
        match = MEMORY.match(line)
        if match and int(match.group(2)) > MEMORY_BITS:
            report.fail(f"array {match.group(1)} of {match.group(2)} bits is built from registers")

    print(f"Period {period:.0f} ps. Slacks are taken with {MARGIN:.0%} of it held back, so a unit "
          "at zero or above leaves that margin for layout.")
    print(f"Whole design: {whole.group(1) if whole else 'not found'}")
    print()
    header = f"{'unit':12} {'cells':>8} {'area um2':>10} {'estimate':>9} {'whole':>9}  margin"
    print(header)
    print("-" * len(header))
    details = []
    short = []
    for module, instance, _ in units:
        count, area = cells.get(module, (0, 0.0))
        if count == 0:
            report.fail(f"{module}: no cells after synthesis")
        paths = sorted(estimates.get(module, []))
        if not paths:
            report.fail(f"estimate.txt: no path of {module}")
        timing = parse_timing(report, instance)
        slacks = [slack for slack in (paths[0][0] if paths else None,
                                      timing[0] if timing else None) if slack is not None]
        worst = min(slacks) if slacks else None
        if worst is None:
            status = "unknown"
        elif worst >= 0:
            status = "met"
        else:
            status = "short"
            short.append((module, worst))
        estimate_text = f"{paths[0][0]:9.1f}" if paths else f"{'-':>9}"
        timing_text = f"{timing[0]:9.1f}" if timing else f"{'-':>9}"
        print(f"{module:12} {count:8d} {area:10.1f} {estimate_text} {timing_text}  {status}")
        if paths:
            details.append(f"{module} estimate {paths[0][0]:.1f}: {paths[0][1]} -> {paths[0][2]}")
        if timing:
            details.append(f"{module} whole {timing[0]:.1f}: {timing[1]} -> {timing[2]}")

    print()
    print("Worst paths (slack in ps, start -> end)")
    for line in details:
        print(f"  {line}")
    print()
    print("Macros")
    for unit, kinds in sorted(macro_units.items()):
        listed = ", ".join(f"{number} {kind}" for kind, number in sorted(kinds.items()))
        print(f"  {unit}: {listed}")
    print(f"  total: {sum(macros.values())}")
    quiet = [port for port, _, paths in untimed if not paths]
    if quiet:
        print(f"Ports without a path (unread inputs, constant outputs): {' '.join(quiet)}")

    print()
    for message in report.failures:
        print(f"FAIL  {message}")
    for module, worst in short:
        print(f"FAIL  {module}: worst slack {worst:.1f} ps with the margin held back")
    if report.failures or short:
        return 1
    print("PASS  every unit meets the clock with its margin")
    return 0


if __name__ == "__main__":
    sys.exit(main())
