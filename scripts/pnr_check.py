#!/usr/bin/env python3

import argparse
import json
import sys
from pathlib import Path

# Metric, test, stage log: the worst slacks cover every corner the flow was given
CHECKS = [
    ("detailedroute__route__drc_errors", lambda value: value == 0, "5_2_route.json"),
    ("finish__timing__setup__ws", lambda value: value >= 0, "6_report.json"),
    ("finish__timing__hold__ws", lambda value: value >= 0, "6_report.json"),
]


def main():
    parser = argparse.ArgumentParser(description="Check the layout metrics of the stock flow.")
    parser.add_argument("logs", help="the flow's log folder of the design")
    args = parser.parse_args()

    failed = 0
    for metric, test, name in CHECKS:
        path = Path(args.logs) / name
        try:
            value = json.loads(path.read_text())[metric]
        except (OSError, ValueError, KeyError) as error:
            print(f"FAIL  {metric}: not found in {path} ({error.__class__.__name__})")
            failed += 1
            continue
        ok = isinstance(value, (int, float)) and test(value)
        print(f"{'PASS' if ok else 'FAIL'}  {metric} = {value}")
        failed += 0 if ok else 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
