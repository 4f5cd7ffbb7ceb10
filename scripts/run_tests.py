#!/usr/bin/env python3
"""Runs every cocotb bench under dv/ on one simulator and judges the run against the known failures."""

import argparse
import concurrent.futures
import fnmatch
import heapq
import json
import os
import re
import signal
import subprocess
import sys
import tempfile
import threading
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

BENCH_PATTERNS = ("dv/unit/*", "dv/top", "dv/params/*")
ESTIMATE_CORES = (8, 2)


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


def read_checked(path):
    """Patterns (module or module.test) of the tests that must run in the checked build."""
    patterns = []
    if not path:
        return patterns
    for line in Path(path).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            patterns.append(line.split()[0])
    return patterns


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


class Finished:
    """Exit code, output and the wall and CPU seconds of one make call with all its children."""

    def __init__(self, returncode, output, wall, cpu):
        self.returncode = returncode
        self.output = output
        self.wall = wall
        self.cpu = cpu


# STOPPING
# Every simulation runs under timeout, which puts itself in a process group of its own, so a Ctrl-C
# at the terminal never reaches it. On SIGINT or SIGTERM the runner starts nothing more and signals
# the process group of everything below each make call it is waiting for, then exits.
_running = set()
_running_lock = threading.Lock()
_stopping = False


def _descendants(roots):
    """Process ids below the given ones, read from /proc."""
    children = {}
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            # The command name in parentheses may hold spaces, so the fields are counted from its end.
            fields = (entry / "stat").read_text().rpartition(")")[2].split()
        except OSError:
            continue
        children.setdefault(int(fields[1]), []).append(int(entry.name))
    found = []
    pending = list(roots)
    while pending:
        pid = pending.pop()
        for child in children.get(pid, []):
            found.append(child)
            pending.append(child)
    return found


def _stop(signum, _frame):
    global _stopping
    with _running_lock:
        _stopping = True
        roots = [process.pid for process in _running]
    print(f"\n{signal.Signals(signum).name}: stopping {len(roots)} runs", flush=True)
    # The tree is read before anything is signalled, because a child whose make has ended moves to init.
    tree = roots + _descendants(roots)
    groups = set()
    for pid in tree:
        try:
            groups.add(os.getpgid(pid))
        except ProcessLookupError:
            pass
    groups.discard(os.getpgrp())
    for pid in tree:
        try:
            os.kill(pid, signal.SIGTERM)
        except ProcessLookupError:
            pass
    for group in groups:
        try:
            os.killpg(group, signal.SIGTERM)
        except ProcessLookupError:
            pass

    # A simulation that has not ended within a few seconds is killed
    deadline = time.monotonic() + 5
    while groups and time.monotonic() < deadline:
        time.sleep(0.1)
        groups = {group for group in groups if _group_alive(group)}
    for group in groups:
        try:
            os.killpg(group, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + signum)


def _group_alive(group):
    try:
        os.killpg(group, 0)
    except ProcessLookupError:
        return False
    return True


def make(target, bench, sim, coverage, extra=(), flavour="checked"):
    command = ["make", "-s", "--no-print-directory", target, f"BENCH={bench}", f"SIM={sim}", f"FLAVOUR={flavour}"]
    if coverage:
        command.append("LINE_COVERAGE=1")
    command += list(extra)
    started = time.monotonic()
    with tempfile.TemporaryFile(mode="w+") as output:
        with _running_lock:
            if _stopping:
                return Finished(1, "stopped", 0.0, 0.0)
            process = subprocess.Popen(command, stdout=output, stderr=subprocess.STDOUT, text=True)
            _running.add(process)
        # wait4 gives the CPU time of make and of every process below it that was waited for.
        _, status, usage = os.wait4(process.pid, 0)
        with _running_lock:
            _running.discard(process)
        process.returncode = os.waitstatus_to_exitcode(status)
        output.seek(0)
        text = output.read()
    return Finished(process.returncode, text, time.monotonic() - started, usage.ru_utime + usage.ru_stime)


def build(unit, sim, coverage, extra=()):
    bench, flavour = unit
    result = make("bench-build", bench, sim, coverage, extra, flavour)
    return unit, result.returncode, result.output, result.wall, result.cpu


def bench_flavours(bench, sim):
    result = make("bench-flavours", bench, sim, False)
    return result.output.split() if result.returncode == 0 else ["checked"]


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


def run(bench, module, sim, coverage, out, test_filter, part="", flavour="checked", route="apb"):
    # A run on the register stand-in has ids and a folder of its own beside the run over APB.
    suffix = "" if route == "apb" else f"@{route}"
    if suffix:
        part = f"{part}{suffix}" if part else route
    run_out = out / bench.name / module / part if part else out / bench.name / module
    extra = [f"MODULE={module}", f"RUN_OUT={run_out}", f"CFG_ROUTE={route}"]
    if test_filter:
        extra.append(f"TEST_FILTER={test_filter}")
    result = make("bench-run", bench, sim, coverage, extra, flavour)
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
            cases.append((f"{module}.{case.get('name')}{suffix}", outcome))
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
        "message": result.output.strip()[-2000:],
        "flavour": flavour,
        "route": route,
        "seconds": round(result.wall, 1),
        "cpu_seconds": round(result.cpu, 1),
    }


def pipelined(used, tests, history, args):
    """Builds and tests on one pool of single-core workers, each test queued as soon as its build is done.

    The instrumented builds take minutes each, so building every bench before the first test would
    leave most cores idle. The build with the most test time (or the most tests) comes first, and
    while others are still to build, one worker builds and the rest run the longest tests ready."""
    def test_time(unit):
        return sum(history.get(summary_id(*test), 0.0) for test in tests if (test[0], test[3]) == unit)

    def test_count(unit):
        return sum(1 for test in tests if (test[0], test[3]) == unit)

    order = sorted(used, key=lambda unit: (-test_time(unit), -test_count(unit), str(unit)))
    builds = list(order)
    queue = []
    waiting = len(order)
    building = 0
    broken = {}
    runs = []
    builds_done = []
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
                    unit, code, output, wall, cpu = build(item, args.sim, args.coverage, ["JOBS=1"])
                except OSError as error:
                    unit, code, output, wall, cpu = item, 1, str(error), 0.0, 0.0
                with ready:
                    builds_done.append((wall, cpu))
                    if code != 0:
                        broken[unit] = output.strip()[-3000:]
                        print(f"BUILD FAILED {unit_name(unit)}\n{broken[unit]}", flush=True)
                    else:
                        # Without a history the benches take turns, so that a run cut short still
                        # has data from every bench.
                        turn = 0
                        for test in tests:
                            if (test[0], test[3]) == unit:
                                seconds = history.get(summary_id(*test), 0.0)
                                rank = (-seconds, turn, order.index(unit))
                                heapq.heappush(queue, (rank, len(runs) + len(queue), ("run", test)))
                                turn += 1
                    waiting -= 1
                    building -= 1
                    ready.notify_all()
            else:
                bench, module, name, flavour, route = item
                entry = run(bench, module, args.sim, args.coverage, args.out, test_regex(name) if name else "", name,
                            flavour, route)
                with ready:
                    runs.append(entry)

    threads = [threading.Thread(target=worker) for _ in range(args.jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    return runs, broken, builds_done


def summary_id(bench, module, name, flavour, route):
    """Id of a test as the summary records it."""
    part = name or ""
    if route != "apb":
        part = f"{part}@{route}" if part else route
    return f"{module}.{part}" if part else module


def unit_name(unit):
    bench, flavour = unit
    return f"{bench} ({flavour})"


def makespan(durations, cores):
    """Length of the longest-first schedule of the durations on the given number of cores."""
    loads = [0.0] * cores
    for duration in sorted(durations, reverse=True):
        heapq.heapreplace(loads, loads[0] + duration)
    return max(loads)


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
    parser.add_argument("--checked", help="tests that run in the checked build of a bench with a fast flavour")
    parser.add_argument("--flavour", choices=("split", "checked", "fast"), default="split",
                        help="split by --checked, or every test of such a bench in one build")
    parser.add_argument("--route", choices=("apb", "force"), default="apb",
                        help="register route of the tests of the benches with stand-ins")
    parser.add_argument("--forced", help="module.test patterns that also run on the register stand-in")
    args = parser.parse_args()
    signal.signal(signal.SIGINT, _stop)
    signal.signal(signal.SIGTERM, _stop)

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

    # FLAVOURS
    # A bench with a fast flavour runs the tests of --checked in its checked build and the rest in the
    # fast one. A pattern that names no test is an error, so that a renamed test cannot slip out of
    # the checked build unnoticed. With benches named on the command line, only the patterns whose
    # module is in the run are checked.
    checked = read_checked(args.checked)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        flavours = dict(zip(benches, pool.map(lambda bench: bench_flavours(bench, args.sim), benches)))
    fast_benches = {bench for bench in benches if "fast" in flavours[bench]}
    for pattern in checked:
        module_pattern = pattern.partition(".")[0]
        if args.bench and not any(fnmatch.fnmatch(module, module_pattern) for _, module, _ in tests):
            continue
        if not any(bench in fast_benches and matches(bench, module, name, [pattern]) for bench, module, name in tests):
            problems.append(f"{args.checked}: {pattern} names no test of a bench with a fast flavour")
            print(f"ERROR {problems[-1]}")

    def flavour_of(bench, module, name):
        if bench not in fast_benches or args.flavour == "checked":
            return "checked"
        if args.flavour == "fast":
            return "fast"
        return "checked" if matches(bench, module, name, checked) else "fast"

    tests = [(bench, module, name, flavour_of(bench, module, name), "apb") for bench, module, name in tests]
    listed = list(tests)

    if args.only:
        tests = [test for test in tests if matches(*test[:3], args.only.split(","))]
    if args.skip:
        tests = [test for test in tests if not (test[2] and matches(*test[:3], args.skip.split(",")))]

    # REGISTER ROUTE
    # The register stand-in forces, so its runs take the checked build. --route force moves the
    # selected tests of the benches with stand-ins onto it, and --forced runs the tests it names on
    # both routes. A pattern whose module is in the run but names none of its tests is an error.
    forced = [pattern.strip() for pattern in (args.forced or "").split(",") if pattern.strip()]
    for pattern in forced:
        module_pattern = pattern.partition(".")[0]
        in_run = any(fnmatch.fnmatch(test[1], module_pattern) for test in listed)
        if in_run and not any(test[0] in fast_benches and matches(*test[:3], [pattern]) for test in listed):
            problems.append(f"--forced: {pattern} names no test of a bench with stand-ins")
            print(f"ERROR {problems[-1]}")
    if args.route == "force":
        if not any(test[0] in fast_benches for test in tests):
            problems.append("--route force: no selected test of a bench with stand-ins")
            print(f"ERROR {problems[-1]}")
        tests = [(*test[:3], "checked", "force") if test[0] in fast_benches else test for test in tests]
    tests += [(*test[:3], "checked", "force") for test in tests
              if test[4] == "apb" and test[0] in fast_benches and matches(*test[:3], forced)]
    modules = [(bench, module) for bench, module in modules if any(t[:2] == (bench, module) for t in tests)]
    if not modules:
        print("ERROR no test modules found")
        print("0 passed, 1 failed")
        return 1

    args.out.mkdir(parents=True, exist_ok=True)
    used = sorted({(test[0], test[3]) for test in tests}, key=str)
    history = previous_times(args.out / "summary.json")
    started = time.monotonic()
    if args.coverage:
        runs, broken, builds_done = pipelined(used, tests, history, args)
    else:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            built = list(pool.map(lambda unit: build(unit, args.sim, args.coverage), used))
        broken = {}
        builds_done = []
        for unit, code, output, wall, cpu in built:
            builds_done.append((wall, cpu))
            if code != 0:
                broken[unit] = output.strip()[-3000:]
                print(f"BUILD FAILED {unit_name(unit)}\n{broken[unit]}")

        # The longest tests of the last run start first. Without one, the benches of the whole block do.
        runnable = [test for test in tests if (test[0], test[3]) not in broken]
        runnable.sort(key=lambda test: (-history.get(summary_id(*test), 0.0), str(test[0]).startswith("dv/unit")))
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            runs = list(
                pool.map(
                    lambda test: run(test[0], test[1], args.sim, args.coverage, args.out,
                                     test_regex(test[2]) if test[2] else "", test[2], test[3], test[4]),
                    runnable,
                )
            )
    elapsed = time.monotonic() - started
    for bench, module, flavour in sorted({(t[0], t[1], t[3]) for t in tests if (t[0], t[3]) in broken}, key=str):
        runs.append(
            {"bench": str(bench), "module": module, "status": "build", "exit": 1, "cases": [],
             "log": "", "message": broken[(bench, flavour)], "flavour": flavour}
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

    # TIME
    # The run itself depends on the load of the machine, so the estimate schedules the measured
    # times of the builds and tests, longest first, on an otherwise idle machine.
    placed = {flavour: sum(1 for test in tests if test[3] == flavour) for flavour in ("checked", "fast")}
    on_force = sum(1 for test in tests if test[4] == "force")
    print(f"selection: {placed['checked']} tests in checked builds, {placed['fast']} in fast builds, "
          f"{on_force} of them on the register stand-in")
    estimate = {}
    for cores in ESTIMATE_CORES:
        for kind, index in (("wall", 0), ("CPU", 1)):
            build_time = makespan([done[index] for done in builds_done], cores) if builds_done else 0.0
            test_times = [entry.get("seconds" if index == 0 else "cpu_seconds", 0.0) for entry in runs]
            estimate[cores, kind] = (build_time + makespan(test_times, cores)) / 60
    cpu_total = (sum(done[1] for done in builds_done) + sum(entry.get("cpu_seconds", 0.0) for entry in runs)) / 60
    print(f"took {elapsed / 60:.1f} min with {args.jobs} jobs, {cpu_total:.1f} min of CPU in builds and tests")
    for cores in ESTIMATE_CORES:
        print(f"estimate on {cores} cores {estimate[cores, 'wall']:.1f} min by the wall times, "
              f"{estimate[cores, 'CPU']:.1f} min by the CPU times")
    print(f"{passed} passed, {failed} failed")
    return 1 if unlisted or problems else 0


if __name__ == "__main__":
    sys.exit(main())
