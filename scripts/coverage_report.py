#!/usr/bin/env python3
"""Line and branch coverage of the design from a merged lcov file, by unit, judged against a minimum."""

import argparse
import re
import sys
from collections import defaultdict

# EXCLUSIONS
# The bound checkers are assertions, not design, and the macro models stand in for hard macros
# that are not ours to cover. The package and the interfaces hold no statements.
EXCLUDED = ("rtl/checkers/", "rtl/macros/", "rtl/hdp_pkg.sv", "rtl/hdp_solve_pkg.sv")
EXCLUDED_PATTERN = re.compile(r"rtl/hdp_\w+_if\.sv$")

# Files named after a helper rather than the unit that owns them
UNIT_OF = {"fma": "solve", "cfma": "solve", "ram": "common", "fifo": "common"}


def unit_of(name):
    stem = name.split("/")[-1].removesuffix(".sv").removeprefix("hdp_")
    first = stem.split("_")[0]
    return UNIT_OF.get(first, first)


def share(hit, total):
    return 100.0 * hit / total if total else 100.0


def read_info(path):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    with open(path) as info:
        for record in info:
            record = record.strip()
            if record.startswith("SF:"):
                source = record[3:]
            elif record.startswith("DA:"):
                number, count = record[3:].split(",")[:2]
                lines[source][number] = max(lines[source].get(number, 0), int(count))
            elif record.startswith("BRDA:"):
                number, block, branch, count = record[5:].split(",")
                key = (number, block, branch)
                hits = 0 if count == "-" else int(count)
                branches[source][key] = max(branches[source].get(key, 0), hits)
    return lines, branches


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("info")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--files", action="store_true", help="also list every file")
    args = parser.parse_args()

    lines, branches = read_info(args.info)
    design = sorted(
        name
        for name in set(lines) | set(branches)
        if name.startswith("rtl/") and not name.startswith(EXCLUDED) and not EXCLUDED_PATTERN.search(name)
    )
    if not design:
        print("coverage: no design sources in the coverage data")
        return 1

    # PER FILE AND UNIT
    units = defaultdict(lambda: [0, 0, 0, 0])
    for name in design:
        figures = (
            sum(1 for count in lines[name].values() if count),
            len(lines[name]),
            sum(1 for count in branches[name].values() if count),
            len(branches[name]),
        )
        if args.files:
            print(f"{name:40} lines {figures[0]:6}/{figures[1]:<6} branches {figures[2]:6}/{figures[3]:<6}")
        for index, value in enumerate(figures):
            units[unit_of(name)][index] += value

    print(f"{'unit':10} {'lines':>22} {'branches':>22}")
    totals = [0, 0, 0, 0]
    for unit, figures in sorted(units.items()):
        totals = [total + value for total, value in zip(totals, figures)]
        print(
            f"{unit:10} {figures[0]:7}/{figures[1]:<7} {share(figures[0], figures[1]):5.1f}% "
            f"{figures[2]:7}/{figures[3]:<7} {share(figures[2], figures[3]):5.1f}%"
        )
    line_share = share(totals[0], totals[1])
    branch_share = share(totals[2], totals[3])
    print(f"lines {line_share:.1f}%, branches {branch_share:.1f}% (minimum {args.min:.0f}%)")
    return 0 if line_share >= args.min and branch_share >= args.min else 1


if __name__ == "__main__":
    sys.exit(main())
