#!/usr/bin/env python3
"""Runs every cocotb bench under dv/ on one simulator and judges the run against the known failures."""

import argparse
import concurrent.futures
import fnmatch
import heapq
import json
import os
import re
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

BENCH_PATTERNS = ("dv/unit/*", "dv/top", "dv/params/*")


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


def build(bench, sim, coverage, extra=()):
    result = make("bench-build", bench, sim, coverage, extra)
    return bench, result.returncode, result.stdout + result.stderr


def defined_tests(path):
    """Names of the functions under @cocotb.test, whatever the decorator's arguments hold."""
    return re.findall(r"^@cocotb\.test\b(?:(?!^(?:async )?def ).)*?^async def (\w+)", path.read_text(), re.M | re.S)


def list_tests(bench, module):
    """Tests of a module, with those it imports by name from a test module beside or above it."""
    path = bench / f"{module}.py"
    tests = defined_tests(path)
    for source, names in re.findall(r"^from (\w+) import (\([^)]*\)|[^\n#]*)", path.read_text(), re.M):
        siblings = sorted(entry for entry in bench.parent.iterdir() if entry.is_dir())
        for folder in [bench, bench.parent] + siblings + [Path("dv/top")]:
            origin = folder / f"{source}.py"
            if origin.is_file():
                found = set(defined_tests(origin)) | set(list_tests(folder, source)) - {module}
                tests += [name for name in re.findall(r"\w+", names) if name in found]
                break
    return tests


def previous_times(path):
    """Seconds that each test took in the run that wrote the summary."""
    try:
        entries = json.loads(Path(path).read_text())
    except (OSError, ValueError):
        return {}
    return {entry["module"]: entry.get("seconds", 0.0) for entry in entries}


def run(bench, module, sim, coverage, out, test_filter, part=""):
    run_out = out / bench.name / module / part if part else out / bench.name / module
    extra = [f"MODULE={module}", f"RUN_OUT={run_out}"]
    if test_filter:
        extra.append(f"TEST_FILTER={test_filter}")
    started = time.monotonic()
    result = make("bench-run", bench, sim, coverage, extra)
    seconds = time.monotonic() - started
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
        "seconds": round(seconds, 1),
    }


def pipelined(used, tests, history, args):
    """Builds and tests on one pool of single-core workers, each test queued as soon as its bench is built.

    The instrumented builds take minutes each, so building every bench before the first test would
    leave most cores idle. The bench with the most test time (or the most tests) builds first, and
    while others are still to build, one worker builds and the rest run the longest tests ready."""
    def test_time(bench):
        return sum(history.get(f"{module}.{name}", 0.0) for b, module, name in tests if b == bench)

    def test_count(bench):
        return sum(1 for b, _, _ in tests if b == bench)

    order = sorted(used, key=lambda bench: (-test_time(bench), -test_count(bench), str(bench)))
    builds = list(order)
    queue = []
    waiting = len(order)
    building = 0
    broken = {}
    runs = []
    ready = threading.Condition()

    def worker():
        nonlocal waiting, building
        while True:
            with ready:
                while not queue and not builds and waiting:
                    ready.wait()
                # One worker builds while the others run the tests of the benches already built.
                if builds and (not queue or not building):
                    kind, item = "build", builds.pop(0)
                    building += 1
                elif queue:
                    _, _, (kind, item) = heapq.heappop(queue)
                else:
                    return
            if kind == "build":
                try:
                    bench, code, output = build(item, args.sim, args.coverage, ["JOBS=1"])
                except OSError as error:
                    bench, code, output = item, 1, str(error)
                with ready:
                    if code != 0:
                        broken[bench] = output.strip()[-3000:]
                        print(f"BUILD FAILED {bench}\n{broken[bench]}", flush=True)
                    else:
                        # Without a history the benches take turns, so that a run cut short still
                        # has data from every bench.
                        turn = 0
                        for b, module, name in tests:
                            if b == bench:
                                seconds = history.get(f"{module}.{name}", 0.0)
                                rank = (-seconds, turn, order.index(bench))
                                heapq.heappush(queue, (rank, len(runs) + len(queue), ("run", (b, module, name))))
                                turn += 1
                    waiting -= 1
                    building -= 1
                    ready.notify_all()
            else:
                bench, module, name = item
                entry = run(bench, module, args.sim, args.coverage, args.out, test_regex(name) if name else "", name)
                with ready:
                    runs.append(entry)

    threads = [threading.Thread(target=worker) for _ in range(args.jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    return runs, broken


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--bench", action="append", default=[])
    parser.add_argument("--only", help="module or module.test patterns, comma separated")
    parser.add_argument("--skip", help="module.test patterns to leave out, comma separated")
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
    # Every test runs in a simulation of its own, so the run takes about as long as its longest test.
    # A module whose tests cannot be listed from its source runs whole.
    tests = []
    for bench, module in modules:
        names = list_tests(bench, module)
        tests += [(bench, module, name) for name in names] or [(bench, module, "")]

    def matches(bench, module, name, patterns):
        for pattern in patterns:
            module_pattern, _, test_pattern = pattern.strip().partition(".")
            if fnmatch.fnmatch(module, module_pattern) and (not test_pattern or not name
                                                            or fnmatch.fnmatch(name, test_pattern)):
                return True
        return False

    if args.only:
        tests = [test for test in tests if matches(*test, args.only.split(","))]
    if args.skip:
        tests = [test for test in tests if not (test[2] and matches(*test, args.skip.split(",")))]
    modules = [(bench, module) for bench, module in modules if any(t[:2] == (bench, module) for t in tests)]
    if not modules:
        print("ERROR no test modules found")
        print("0 passed, 1 failed")
        return 1

    args.out.mkdir(parents=True, exist_ok=True)
    used = sorted({bench for bench, _ in modules})
    history = previous_times(args.out / "summary.json")
    if args.coverage:
        runs, broken = pipelined(used, tests, history, args)
    else:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            built = list(pool.map(lambda bench: build(bench, args.sim, args.coverage), used))
        broken = {}
        for bench, code, output in built:
            if code != 0:
                broken[bench] = output.strip()[-3000:]
                print(f"BUILD FAILED {bench}\n{broken[bench]}")

        # The longest tests of the last run start first. Without one, the benches of the whole block do.
        runnable = [(bench, module, test_regex(name) if name else "", name)
                    for bench, module, name in tests if bench not in broken]
        runnable.sort(key=lambda item: (-history.get(f"{item[1]}.{item[3]}", 0.0),
                                        str(item[0]).startswith("dv/unit")))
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
