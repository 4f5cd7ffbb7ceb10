#!/usr/bin/env python3
"""Reads the metrics of a finished layout and fails on router DRC faults or negative slack."""

import json
import sys
from pathlib import Path


def main():
    logs = Path(sys.argv[1])
    route = json.loads((logs / "5_2_route.json").read_text())
    final = json.loads((logs / "6_report.json").read_text())
    figures = {
        "router DRC violations": route.get("detailedroute__route__drc_errors"),
        "setup worst slack (ps)": final.get("finish__timing__setup__ws"),
        "setup total negative slack (ps)": final.get("finish__timing__setup__tns"),
        "hold worst slack (ps)": final.get("finish__timing__hold__ws"),
        "hold total negative slack (ps)": final.get("finish__timing__hold__tns"),
    }
    # PER CORNER
    corners = Path(str(logs).replace("/logs/", "/reports/")) / "6_corners.rpt"
    if corners.is_file():
        corner = None
        for line in corners.read_text().splitlines():
            words = line.split()
            if line.startswith("corner "):
                corner = f"{words[1]} {'setup' if words[3] == 'max' else 'hold'}"
            elif corner and len(words) == 2 and words[1].lstrip("-").replace(".", "", 1).isdigit():
                figures[f"{corner} worst slack, {words[0]} (ps)"] = float(words[1])
    else:
        print(f"no corner report at {corners}")

    failed = False
    for name, value in figures.items():
        print(f"{name}: {value}")
        if value is None:
            failed = True
    if not failed:
        failed = (
            figures["router DRC violations"] > 0
            or figures["setup worst slack (ps)"] < 0
            or figures["hold worst slack (ps)"] < 0
            or any(value < 0 for name, value in figures.items() if "slack," in name)
        )
    print("layout: FAILED" if failed else "layout: clean")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
