#!/usr/bin/env python3
"""Line and branch coverage of the design by unit, from merged Verilator coverage data, with waivers."""

import argparse
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

# EXCLUSIONS
# Files that are not counted at all. The bound checkers are assertions, the macro models stand in
# for hard macros, the packages and interfaces hold no statements, and the ROMs are generated
# constant tables that lint/coverage.vlt leaves uninstrumented.
EXCLUDED = {
    "rtl/checkers/": "bound checkers, assertions only",
    "rtl/macros/": "simulation models of the SRAM macros",
    "rtl/hdp_pkg.sv": "package, no statements",
    "rtl/hdp_solve_pkg.sv": "package, no statements",
    "rtl/hdp_cfr_rsqrt_rom.sv": "generated constant table, not instrumented",
    "rtl/hdp_solve_rom.sv": "generated constant tables, not instrumented",
}
INTERFACE = re.compile(r"rtl/hdp_\w+_if\.sv$")

# Files named after a helper rather than the unit that owns them
UNIT_OF = {"fma": "solve", "cfma": "solve", "ram": "common", "fifo": "common"}

BRANCH_POINTS = {"if", "else", "cond_then", "cond_else", "case"}
WAIVER_KINDS = {
    "defensive": "defensive default that no legal state reaches",
    "build": "unreachable in the builds that are simulated",
    "unreachable": "unreachable by construction of the surrounding logic",
    "reset": "reset or power-up branch that the bench cannot reach",
    "elaboration": "constant function, evaluated only while the design elaborates",
    "limit": "counter limit that takes more events than any simulation gives",
    "return": "if branch whose body is a return, which Verilator never counts; the reason names the test that takes it",
}


def unit_of(name):
    stem = name.split("/")[-1].removesuffix(".sv").removeprefix("hdp_")
    first = stem.split("_")[0]
    return UNIT_OF.get(first, first)


def excluded(name):
    return any(name.startswith(prefix) for prefix in EXCLUDED) or bool(INTERFACE.search(name))


def share(hit, total):
    return 100.0 * hit / total if total else 100.0


def expand(ranges):
    lines = []
    for part in ranges.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines += range(int(low), int(high or low) + 1)
    return lines


def read_data(path):
    """Lines and branches of every source, each the highest count over the instances that share it."""
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    with open(path, encoding="utf-8", errors="replace") as data:
        for record in data:
            if not record.startswith("C '"):
                continue
            key, _, count = record[3:].rpartition("' ")
            fields = dict(part.split("\x02", 1) for part in key.split("\x01") if "\x02" in part)
            source = fields.get("f", "")
            number = int(fields.get("l", 0))
            kind = fields.get("t", "")
            point = fields.get("o", "")
            hits = int(count)
            if kind == "line":
                for line in expand(fields.get("S", "")) or [number]:
                    lines[source][line] = max(lines[source][line], hits)
            if kind == "branch" or point == "case":
                item = (number, int(fields.get("n", 0)), point)
                branches[source][item] = max(branches[source][item], hits)
    return lines, branches


def read_waivers(path):
    """Entries of file:line or file:first-last, the points they take, their kind and reason."""
    waivers = []
    problems = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 3)
        if len(parts) < 4:
            problems.append(f"{path}:{number}: expected file:lines, points, kind and reason")
            continue
        where, points, kind, reason = parts
        match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?", where)
        if not match:
            problems.append(f"{path}:{number}: cannot read {where}")
            continue
        if points != "all" and points != "line" and points not in BRANCH_POINTS:
            problems.append(f"{path}:{number}: points must be all, line or one of {sorted(BRANCH_POINTS)}")
            continue
        if kind not in WAIVER_KINDS:
            problems.append(f"{path}:{number}: kind must be one of {sorted(WAIVER_KINDS)}")
            continue
        first = int(match.group(2))
        last = int(match.group(3) or first)
        waivers.append(dict(entry=number, source=match.group(1), first=first, last=last, points=points,
                            kind=kind, reason=reason))
    return waivers, problems


def apply_waivers(waivers, lines, branches, path):
    """Marks the waived items. A waiver that meets no item, or an item that was reached, is an error."""
    waived_lines = defaultdict(set)
    waived_branches = defaultdict(set)
    problems = []
    for waiver in waivers:
        source = waiver["source"]
        label = f"{path}:{waiver['entry']}: {source}:{waiver['first']}"
        span = range(waiver["first"], waiver["last"] + 1)
        if source not in lines and source not in branches:
            problems.append(f"{label}: no coverage data for this file")
            continue
        met_lines = []
        if waiver["points"] in ("all", "line"):
            met_lines = [line for line in span if line in lines[source]]
        met_branches = [item for item in branches[source]
                        if item[0] in span and waiver["points"] in ("all", item[2])]
        if not met_lines and not met_branches:
            problems.append(f"{label}: no {waiver['points']} point on these lines")
            continue
        reached = [f"line {line}" for line in met_lines if lines[source][line]]
        reached += [f"{item[2]} on line {item[0]}" for item in met_branches if branches[source][item]]
        if reached:
            problems.append(f"{label}: waived but covered ({', '.join(reached)})")
            continue
        waived_lines[source].update(met_lines)
        waived_branches[source].update(met_branches)
    return waived_lines, waived_branches, problems


def missing_data(summary):
    """Runs of the test summary that wrote no coverage file, and benches that did not build."""
    problems = []
    for entry in json.loads(Path(summary).read_text()):
        if entry.get("status") == "build":
            problems.append(f"{entry['bench']}: did not build, so {entry['module']} has no coverage data")
            continue
        folder = Path(entry["log"]).parent
        if not (folder / "coverage.dat").is_file():
            problems.append(f"{entry['module']}: no coverage data in {folder} ({entry.get('status')})")
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged coverage data of verilator_coverage --write")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--waivers", help="waiver file")
    parser.add_argument("--runs", help="summary.json of the test run whose data was merged")
    parser.add_argument("--out", help="also write the report here, with every uncovered point")
    parser.add_argument("--files", action="store_true", help="also list every file")
    args = parser.parse_args()

    problems = []
    if not Path(args.data).is_file():
        print(f"coverage: no data file {args.data}")
        return 1
    if args.runs:
        if Path(args.runs).is_file():
            problems += missing_data(args.runs)
        else:
            problems.append(f"no test summary {args.runs}")

    lines, branches = read_data(args.data)
    design = sorted(name for name in set(lines) | set(branches) if name.startswith("rtl/") and not excluded(name))
    if not design:
        print("coverage: no design sources in the coverage data")
        return 1

    waivers = []
    if args.waivers:
        if Path(args.waivers).is_file():
            waivers, found = read_waivers(args.waivers)
            problems += found
        else:
            problems.append(f"no waiver file {args.waivers}")
    for waiver in waivers:
        if not waiver["source"].startswith("rtl/") or excluded(waiver["source"]):
            problems.append(f"{args.waivers}:{waiver['entry']}: {waiver['source']} is not a counted design file")
    waived_lines, waived_branches, found = apply_waivers(waivers, lines, branches, args.waivers)
    problems += found

    # PER FILE AND UNIT
    # raw hit and total, then hit and total with the waived points left out
    report = []
    uncovered = []
    units = defaultdict(lambda: [0] * 8)
    for name in design:
        line_items = lines.get(name, {})
        branch_items = branches.get(name, {})
        figures = [
            sum(1 for count in line_items.values() if count),
            len(line_items),
            sum(1 for count in branch_items.values() if count),
            len(branch_items),
        ]
        figures += [figures[0], figures[1] - len(waived_lines[name]), figures[2],
                    figures[3] - len(waived_branches[name])]
        if args.files:
            report.append(f"{name:40} lines {figures[0]:6}/{figures[1]:<6} branches {figures[2]:6}/{figures[3]:<6}")
        for index, value in enumerate(figures):
            units[unit_of(name)][index] += value
        for line, count in sorted(line_items.items()):
            if not count and line not in waived_lines[name]:
                uncovered.append(f"{name}:{line} line")
        for item, count in sorted(branch_items.items()):
            if not count and item not in waived_branches[name]:
                uncovered.append(f"{name}:{item[0]} {item[2]} (column {item[1]})")

    report.append(f"{'unit':10} {'lines':>23} {'branches':>23} {'lines raw':>10} {'branches raw':>13}")
    failing = []
    for unit, figures in sorted(units.items()):
        line_share = share(figures[4], figures[5])
        branch_share = share(figures[6], figures[7])
        report.append(
            f"{unit:10} {figures[4]:7}/{figures[5]:<7} {line_share:5.1f}% {figures[6]:7}/{figures[7]:<7} "
            f"{branch_share:5.1f}% {share(figures[0], figures[1]):9.1f}% {share(figures[2], figures[3]):12.1f}%")
        if line_share < args.min or branch_share < args.min:
            failing.append(unit)
    totals = [sum(figures[index] for figures in units.values()) for index in range(8)]
    report.append(
        f"design: lines {share(totals[4], totals[5]):.1f}%, branches {share(totals[6], totals[7]):.1f}% "
        f"after waivers (raw {share(totals[0], totals[1]):.1f}%, {share(totals[2], totals[3]):.1f}%), "
        f"minimum {args.min:.0f}% per unit")
    kinds = defaultdict(int)
    for waiver in waivers:
        kinds[waiver["kind"]] += 1
    report.append(f"waivers: {len(waivers)} entries, {sum(len(v) for v in waived_lines.values())} lines and "
                  f"{sum(len(v) for v in waived_branches.values())} branches"
                  + "".join(f", {count} {kind}" for kind, count in sorted(kinds.items())))
    report.append("excluded files: " + "; ".join(f"{prefix} ({reason})" for prefix, reason in EXCLUDED.items())
                  + "; rtl/hdp_*_if.sv (interfaces, no statements)")
    if failing:
        report.append(f"below {args.min:.0f}%: {', '.join(failing)}")
    for problem in problems:
        report.append(f"ERROR {problem}")

    print("\n".join(report))
    if args.out:
        Path(args.out).write_text("\n".join(report + ["", f"uncovered and not waived ({len(uncovered)}):"]
                                            + uncovered) + "\n")
        print(f"uncovered points: {args.out}")
    return 1 if failing or problems else 0


if __name__ == "__main__":
    sys.exit(main())
