#!/usr/bin/env python3
"""Fails unless a cocotb results file exists and every test case in it passed."""

import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def main():
    results, label = Path(sys.argv[1]), sys.argv[2]
    if not results.is_file():
        print(f"{label}: no results file, the simulation did not start the tests")
        return 1
    cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    failed = [case.get("name") for case in cases if case.find("failure") is not None or case.find("error") is not None]
    if not cases:
        print(f"{label}: no test case ran")
        return 1
    for name in failed:
        print(f"{label}: {name} FAILED")
    print(f"{label}: {len(cases) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
