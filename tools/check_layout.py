#!/usr/bin/env python3
# ==============================================================================
# check_layout.py : pass or fail of a routed layout
# ==============================================================================

import argparse
import re
import sys
from pathlib import Path


def read_figures(path, figures, failures):
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip():
            continue
        fields = line.split()
        if len(fields) != 3:
            failures.append(f"{path.name}:{number}: cannot read '{line}'")
            continue
        name, scope, text = fields
        if (name, scope) in figures:
            failures.append(f"{path.name}:{number}: {name} {scope} is given twice")
            continue
        try:
            figures[(name, scope)] = float(text)
        except ValueError:
            failures.append(f"{path.name}:{number}: '{text}' is not a number")


# The router writes one entry per violation, each opened by its type
def count_violations(path, failures):
    text = path.read_text()
    count = len(re.findall(r"^\s*violation type:", text, flags=re.MULTILINE))
    if count == 0 and text.strip():
        failures.append(f"{path.name}: holds text but no violation entry it can count")
    return count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--corner", action="append", required=True)
    parser.add_argument("--drc", type=Path, required=True)
    parser.add_argument("figures", type=Path, nargs="+")
    options = parser.parse_args()

    failures = []
    for path in (*options.figures, options.drc):
        if not path.is_file():
            failures.append(f"{path}: report is missing")
    if failures:
        print("\n".join(f"check_layout: FAIL {failure}" for failure in failures))
        return 1

    figures = {}
    for path in options.figures:
        read_figures(path, figures, failures)
    violations = count_violations(options.drc, failures)

    # Every figure must be present, then within its limit
    limits = [("unrouted", "all", "==", 0), ("cells", "all", ">", 0), ("area", "all", ">", 0)]
    for corner in options.corner:
        limits += [("setup", corner, ">=", 0), ("hold", corner, ">=", 0)]
    for name, scope, relation, limit in limits:
        if (name, scope) not in figures:
            failures.append(f"{name} {scope}: section is missing")
            continue
        value = figures[(name, scope)]
        passed = {"==": value == limit, ">": value > limit, ">=": value >= limit}[relation]
        print(f"check_layout: {name:9s} {scope:4s} {value:12.2f}  {'pass' if passed else 'FAIL'}")
        if not passed:
            failures.append(f"{name} {scope} is {value}, must be {relation} {limit}")

    print(f"check_layout: {'drc':9s} {'all':4s} {violations:12d}  {'pass' if violations == 0 else 'FAIL'}")
    if violations:
        failures.append(f"{violations} routing violations in {options.drc.name}")

    for failure in failures:
        print(f"check_layout: FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
