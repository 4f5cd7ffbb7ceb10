#!/usr/bin/env python3
"""Copies a gate netlist for an equivalence job, without the cells that have no connection and
optionally with one gate changed, for the control run that the job must refuse."""

import argparse
import re
import sys
from pathlib import Path

# A cell instance with an empty pin list, as layout writes tap, fill and decap cells.
UNCONNECTED = re.compile(r"^\s*[A-Za-z_]\w*\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*\)\s*;\s*$")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=Path)
    parser.add_argument("copy", type=Path)
    parser.add_argument("--drop-unconnected", action="store_true")
    parser.add_argument("--plant", action="store_true", help="change the first gate of --cell into --to")
    parser.add_argument("--cell", default="AND2x2_ASAP7_75t_R")
    parser.add_argument("--to", default="OR2x2_ASAP7_75t_R")
    options = parser.parse_args()

    # The two cells must share their pin names, so that only the function of the gate changes.
    gate = re.compile(r"^(\s*)" + re.escape(options.cell) + r"(\s+)(\S+)")
    dropped = 0
    planted = None
    with options.netlist.open() as source, options.copy.open("w") as copy:
        for line in source:
            if options.drop_unconnected and UNCONNECTED.match(line):
                dropped += 1
                continue
            if options.plant and planted is None:
                match = gate.match(line)
                if match:
                    planted = match.group(3)
                    line = match.group(1) + options.to + line[match.end(1) + len(options.cell):]
            copy.write(line)

    if options.drop_unconnected:
        print(f"{options.netlist.name}: {dropped} cells without connections left out")
    if options.plant:
        if planted is None:
            sys.exit(f"netlist_copy: no {options.cell} in {options.netlist}")
        print(f"{options.netlist.name}: {planted} changed from {options.cell} to {options.to}")


if __name__ == "__main__":
    main()
