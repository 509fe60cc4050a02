#!/usr/bin/env python3

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class Check:
    def __init__(self):
        self.failed = 0
        self.figures = {}

    def result(self, ok, text):
        print(f"{'PASS' if ok else 'FAIL'}  {text}")
        if not ok:
            self.failed += 1

    def missing(self, text):
        self.result(False, text)


def read_metrics(check, path, names):
    try:
        metrics = json.loads(path.read_text())
    except (OSError, ValueError) as error:
        check.missing(f"{path}: cannot read ({error.__class__.__name__})")
        return {}
    found = {}
    for name in names:
        value = metrics.get(name)
        if not isinstance(value, (int, float)) or isinstance(value, bool):
            check.missing(f"{path.name}: metric {name} missing or not a number ({value!r})")
        else:
            found[name] = value
    return found


# The router's DRC report holds one block per violation, each opening with its type
def count_drc_report(check, path):
    try:
        text = path.read_text()
    except OSError as error:
        check.missing(f"{path}: cannot read ({error.__class__.__name__})")
        return None
    return len(re.findall(r"^\s*violation type:", text, re.MULTILINE))


def read_signoff(check, path):
    try:
        lines = path.read_text().splitlines()
    except OSError as error:
        check.missing(f"{path}: cannot read ({error.__class__.__name__})")
        return {}
    sections = {}
    current = None
    for number, line in enumerate(lines, 1):
        words = line.split()
        if not words:
            continue
        if words[0] == "section":
            current = tuple(words[1:])
            sections[current] = {}
        elif current is None or len(words) < 2:
            check.missing(f"{path.name}:{number}: cannot read '{line}'")
        else:
            sections[current][words[0]] = words[1:]
    return sections


def number(check, sections, section, key):
    words = sections.get(section, {}).get(key)
    if words is None:
        check.missing(f"6_signoff.rpt: section {' '.join(section)} has no {key}")
        return None
    try:
        return float(words[0])
    except ValueError:
        check.missing(f"6_signoff.rpt: {' '.join(section)} {key} is '{words[0]}'")
        return None


def main():
    parser = argparse.ArgumentParser(description="Check the reports of one layout run.")
    parser.add_argument("logs", help="the flow's log folder of the design")
    parser.add_argument("reports", help="the flow's report folder of the design")
    parser.add_argument("--figures", help="write the figures found as JSON to this file")
    args = parser.parse_args()
    logs = Path(args.logs)
    reports = Path(args.reports)
    check = Check()

    # ROUTING
    route = read_metrics(check, logs / "5_2_route.json",
                         ["detailedroute__route__drc_errors", "detailedroute__route__wirelength"])
    if "detailedroute__route__drc_errors" in route:
        count = route["detailedroute__route__drc_errors"]
        check.result(count == 0, f"router DRC violations = {count}")
        check.figures["drc"] = count
    listed = count_drc_report(check, reports / "5_route_drc.rpt")
    if listed is not None:
        check.result(listed == 0, f"violations listed in 5_route_drc.rpt = {listed}")
    if "detailedroute__route__wirelength" in route:
        check.figures["wirelength_um"] = route["detailedroute__route__wirelength"]

    # SIGN-OFF REPORT
    sections = read_signoff(check, reports / "6_signoff.rpt")
    unrouted = number(check, sections, ("nets",), "unrouted")
    routed = number(check, sections, ("nets",), "routed")
    if unrouted is not None and routed is not None:
        check.result(unrouted == 0 and routed > 0, f"nets unrouted = {unrouted:.0f} of "
                     f"{unrouted + routed:.0f}")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            slack = number(check, sections, (kind, corner), "worst_slack_ps")
            if slack is not None:
                check.result(slack >= 0, f"worst {kind} slack at {corner} = {slack:.1f} ps")
                check.figures[f"{kind}_{corner}_ps"] = slack
    for key in ("cells", "macros", "cell_area_um2"):
        value = number(check, sections, ("size",), key)
        if value is not None:
            check.figures[key] = value

    # Figures go out even when a check fails, so that a miss has its best value
    if args.figures:
        Path(args.figures).write_text(json.dumps(check.figures, indent=1) + "\n")
    print(f"{'layout check failed' if check.failed else 'layout check passed'}: "
          f"{check.failed} failure(s)")
    return 1 if check.failed else 0


if __name__ == "__main__":
    sys.exit(main())
