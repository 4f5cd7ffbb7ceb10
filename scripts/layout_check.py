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
        )
    print("layout: FAILED" if failed else "layout: clean")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
