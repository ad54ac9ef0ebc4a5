#!/usr/bin/env python3

import re
import sys
from pathlib import Path

# FIELDS
# Every field must appear exactly once. A limit of None is only shown.
FIELDS = {
    "design": None,
    "clock period (ps)": None,
    "cells": None,
    "macros": None,
    "die width (um)": None,
    "die height (um)": None,
    "routed nets": None,
    "unrouted nets": ("max", 0),
    "router drc violations": ("max", 0),
    "reset pins": ("min", 1),
    "reference pin": None,
    "reference clock WC (ps)": None,
    "earliest register clock WC (ps)": None,
    "latest register clock WC (ps)": None,
    "reference clock BC (ps)": None,
    "earliest register clock BC (ps)": None,
    "latest register clock BC (ps)": None,
    "setup slack WC (ps)": ("min", 0.0),
    "hold slack WC (ps)": ("min", 0.0),
    "input hold slack WC (ps)": ("min", 0.0),
    "recovery slack WC (ps)": ("min", 0.0),
    "removal slack WC (ps)": ("min", 0.0),
    "setup slack BC (ps)": ("min", 0.0),
    "hold slack BC (ps)": ("min", 0.0),
    "input hold slack BC (ps)": ("min", 0.0),
    "recovery slack BC (ps)": ("min", 0.0),
    "removal slack BC (ps)": ("min", 0.0),
}
TEXT_FIELDS = ("design", "reference pin")
CLOCK_PERIOD = 2604.0

# The port delays must be measured from the register that the clock reaches
# first at BC, to within this many picoseconds.
REFERENCE_TOLERANCE = 1.0
LINE = re.compile(r"^(?P<name>[a-zA-Z][a-zA-Z ()]*?) {2,}(?P<value>\S+)$")


def check(path):
    """Return the problems found in one report."""
    problems = []
    if not path.is_file():
        return [f"{path}: no report"]
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        match = LINE.match(line)
        if not match or match["name"] not in FIELDS:
            problems.append(f"{path}:{number}: line not understood: {line!r}")
            continue
        if match["name"] in values:
            problems.append(f"{path}:{number}: {match['name']} given twice")
        values[match["name"]] = match["value"]

    for name, limit in FIELDS.items():
        if name not in values:
            problems.append(f"{path}: no {name}")
            continue
        if name in TEXT_FIELDS:
            continue
        try:
            value = float(values[name])
        except ValueError:
            problems.append(f"{path}: {name} is not a number: {values[name]!r}")
            continue
        values[name] = value
        if name == "clock period (ps)" and value != CLOCK_PERIOD:
            problems.append(f"{path}: clock period {value} ps, not {CLOCK_PERIOD}")
        if limit is None:
            continue
        kind, bound = limit
        if (kind == "max" and value > bound) or (kind == "min" and value < bound):
            problems.append(f"{path}: {name} is {values[name]}")

    reference = values.get("reference clock BC (ps)")
    earliest = values.get("earliest register clock BC (ps)")
    if isinstance(reference, float) and isinstance(earliest, float):
        if reference > earliest + REFERENCE_TOLERANCE:
            problems.append(
                f"{path}: port reference clock {reference} ps at BC, "
                f"after the earliest register at {earliest} ps"
            )
    return problems


def main():
    if len(sys.argv) < 2:
        print("usage: pnr_check.py REPORT...", file=sys.stderr)
        return 2
    failed = False
    for name in sys.argv[1:]:
        problems = check(Path(name))
        if problems:
            failed = True
            print(f"FAIL  {name}")
            for problem in problems:
                print(f"    {problem}")
        else:
            print(f"PASS  {name}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
