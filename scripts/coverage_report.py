#!/usr/bin/env python3
"""Line and branch coverage of the design from a merged lcov file, judged against a minimum."""

import argparse
import sys
from collections import defaultdict

EXCLUDED = ("rtl/checkers/", "rtl/macros/")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("info")
    parser.add_argument("--min", type=float, default=90.0)
    args = parser.parse_args()

    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    with open(args.info) as info:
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

    design = sorted(name for name in set(lines) | set(branches)
                    if name.startswith("rtl/") and not name.startswith(EXCLUDED))
    if not design:
        print("coverage: no design sources in the coverage data")
        return 1

    total_lines = hit_lines = total_branches = hit_branches = 0
    print(f"{'file':40} {'lines':>14} {'branches':>14}")
    for name in design:
        file_lines = len(lines[name])
        file_hit = sum(1 for count in lines[name].values() if count)
        file_branches = len(branches[name])
        file_branch_hit = sum(1 for count in branches[name].values() if count)
        total_lines += file_lines
        hit_lines += file_hit
        total_branches += file_branches
        hit_branches += file_branch_hit
        print(f"{name:40} {file_hit:6}/{file_lines:<7} {file_branch_hit:6}/{file_branches:<7}")

    line_share = 100.0 * hit_lines / total_lines if total_lines else 0.0
    branch_share = 100.0 * hit_branches / total_branches if total_branches else 100.0
    print(f"lines {line_share:.1f}%, branches {branch_share:.1f}% (minimum {args.min:.0f}%)")
    return 0 if line_share >= args.min and branch_share >= args.min else 1


if __name__ == "__main__":
    sys.exit(main())
