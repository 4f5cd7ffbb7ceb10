#!/usr/bin/env python3
"""Runs every cocotb bench under dv/ on one simulator and judges the run against the known failures."""

import argparse
import concurrent.futures
import fnmatch
import json
import os
import re
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

BENCH_PATTERNS = ("dv/unit/*", "dv/top")


def find_benches(explicit):
    if explicit:
        folders = [Path(folder) for folder in explicit]
    else:
        folders = []
        for pattern in BENCH_PATTERNS:
            folders += sorted(path for path in Path().glob(pattern) if path.is_dir())
    benches = {}
    problems = []
    for folder in folders:
        modules = sorted(path.stem for path in folder.glob("test_*.py"))
        if not modules:
            continue
        if not (folder / "bench.mk").is_file():
            problems.append(f"{folder}: test modules but no bench.mk")
            continue
        benches[folder] = modules
    return benches, problems


def read_known(path):
    known = {}
    if not Path(path).is_file():
        return known
    for line in Path(path).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        test_id, _, reason = line.partition(" ")
        known[test_id] = reason.strip()
    return known


def test_regex(pattern):
    """cocotb searches its filter in module.test, so the name is anchored by the dot and a word end."""
    return r"\." + "".join(r"\w*" if char == "*" else re.escape(char) for char in pattern) + r"\b"


def make(target, bench, sim, coverage, extra=()):
    command = ["make", "-s", "--no-print-directory", target, f"BENCH={bench}", f"SIM={sim}"]
    if coverage:
        command.append("LINE_COVERAGE=1")
    command += list(extra)
    return subprocess.run(command, capture_output=True, text=True)


def build(bench, sim, coverage):
    result = make("bench-build", bench, sim, coverage)
    return bench, result.returncode, result.stdout + result.stderr


def list_tests(bench, module):
    source = (bench / f"{module}.py").read_text()
    return re.findall(r"@cocotb\.test\([^)]*\)\s*\nasync def (\w+)", source)


def run(bench, module, sim, coverage, out, test_filter, part=""):
    run_out = out / bench.name / module / part if part else out / bench.name / module
    extra = [f"MODULE={module}", f"RUN_OUT={run_out}"]
    if test_filter:
        extra.append(f"TEST_FILTER={test_filter}")
    result = make("bench-run", bench, sim, coverage, extra)
    cases = []
    results_file = run_out / "results.xml"
    if results_file.is_file():
        try:
            root = ElementTree.parse(results_file).getroot()
        except ElementTree.ParseError:
            root = None
        for case in root.iter("testcase") if root is not None else ():
            failed = case.find("failure") is not None or case.find("error") is not None
            skipped = case.find("skipped") is not None
            outcome = "skipped" if skipped else ("failed" if failed else "passed")
            # The module that ran names the case, because a bench may reuse another bench's tests.
            cases.append((f"{module}.{case.get('name')}", outcome))
    # A simulator that ends with an error (a failed concurrent assertion, a time-out, a crash) fails
    # the module even where every cocotb test passed.
    exit_file = run_out / "exit_code"
    exit_code = int(exit_file.read_text()) if exit_file.is_file() else result.returncode
    status = "ran"
    if exit_code == 124:
        status = "timeout"
    elif result.returncode != 0 or not cases:
        status = "error"
    return {
        "bench": str(bench),
        "module": f"{module}.{part}" if part else module,
        "status": status,
        "exit": exit_code,
        "cases": cases,
        "log": str(run_out / "sim.log"),
        "message": (result.stdout + result.stderr).strip()[-2000:],
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--bench", action="append", default=[])
    parser.add_argument("--only", help="module or module.test patterns, comma separated")
    parser.add_argument("--coverage", action="store_true")
    args = parser.parse_args()

    benches, problems = find_benches(args.bench)
    for problem in problems:
        print(f"ERROR {problem}")
    modules = [(bench, module) for bench, names in benches.items() for module in names]
    names = [module for _, module in modules]
    for duplicate in sorted({name for name in names if names.count(name) > 1}):
        problems.append(f"test module {duplicate} exists in more than one bench")
        print(f"ERROR test module {duplicate} exists in more than one bench")

    # SELECTION
    filters = {}
    if args.only:
        chosen = []
        for pattern in args.only.split(","):
            module_pattern, _, test_pattern = pattern.strip().partition(".")
            for bench, module in modules:
                if fnmatch.fnmatch(module, module_pattern):
                    if (bench, module) not in chosen:
                        chosen.append((bench, module))
                    if test_pattern:
                        filters.setdefault(module, []).append(test_regex(test_pattern))
        modules = chosen
    if not modules:
        print("ERROR no test modules found")
        print("0 passed, 1 failed")
        return 1

    args.out.mkdir(parents=True, exist_ok=True)
    used = sorted({bench for bench, _ in modules})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        built = list(pool.map(lambda bench: build(bench, args.sim, args.coverage), used))
    broken = {}
    for bench, code, output in built:
        if code != 0:
            broken[bench] = output.strip()[-3000:]
            print(f"BUILD FAILED {bench}\n{broken[bench]}")

    # The closed-loop tests of the top-level bench are long, so each runs in a simulation of its own
    # and the whole run takes about as long as its longest test.
    runnable = []
    for bench, module in modules:
        if bench in broken:
            continue
        if bench.name == "top" and module not in filters:
            for test in list_tests(bench, module):
                runnable.append((bench, module, test_regex(test), test))
        else:
            runnable.append((bench, module, "|".join(filters.get(module, [])), ""))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = list(
            pool.map(
                lambda item: run(item[0], item[1], args.sim, args.coverage, args.out, item[2], item[3]),
                runnable,
            )
        )
    for bench, module in modules:
        if bench in broken:
            runs.append(
                {"bench": str(bench), "module": module, "status": "build", "exit": 1, "cases": [],
                 "log": "", "message": broken[bench]}
            )

    # JUDGEMENT
    known = read_known(args.known)
    passed = failed = 0
    unlisted = []
    known_failed = []
    known_passed = []
    for entry in sorted(runs, key=lambda entry: (entry["bench"], entry["module"])):
        for test_id, outcome in entry["cases"]:
            if outcome == "skipped":
                print(f"SKIP {test_id}")
                continue
            if outcome == "passed":
                passed += 1
                print(f"PASS {test_id}")
                if test_id in known:
                    known_passed.append(test_id)
                continue
            failed += 1
            print(f"FAIL {test_id}")
            (known_failed if test_id in known else unlisted).append(test_id)
        if entry["status"] != "ran":
            failed += 1
            test_id = entry["module"]
            reason = {"timeout": "wall-clock time-out", "build": "build failed"}.get(
                entry["status"], f"simulator exit {entry['exit']}, see {entry['log']}"
            )
            print(f"FAIL {test_id} ({reason})")
            (known_failed if test_id in known else unlisted).append(test_id)
    failed += len(problems)

    (args.out / "summary.json").write_text(json.dumps(runs, indent=1))
    for test_id in known_failed:
        print(f"known failure: {test_id} ({known[test_id]})")
    for test_id in known_passed:
        print(f"listed as failing but passed: {test_id}")
    for test_id in unlisted:
        print(f"unlisted failure: {test_id}")
    print(f"{passed} passed, {failed} failed")
    return 1 if unlisted or problems else 0


if __name__ == "__main__":
    sys.exit(main())
