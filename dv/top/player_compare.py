"""Runs top-level tests with the stream player and cycle by cycle, and compares what they recorded.

Each test runs twice at the same seed, once with HDP_TB_PLAYER=0, and writes its loop and sample
records (HDP_TB_RECORD). The comparison fails on any differing cycle, hand-over or test outcome, and on
a run that left no record or no results.

    build/venv/bin/python dv/top/player_compare.py test_lms.test_table_readback test_sample_path
"""

import argparse
import json
import os
import pickle
import subprocess
import sys
import tempfile
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
BLOCK = 32  # cycles of a player block, the most a running loop's records may trail by
CLOCK_PERIOD_NS = 2.714


def run(module, test, player, seed, out, build, bench="dv/top", extra=()):
    """One simulation; returns its record file, results file, exit status and CPU and wall seconds."""
    run_out = out / ("player" if player else "by_cycle") / (module + (f".{test}" if test else ""))
    run_out.mkdir(parents=True, exist_ok=True)
    record = run_out / "record.pkl"
    record.unlink(missing_ok=True)
    command = ["make", "-s", "--no-print-directory", "-C", str(ROOT), "bench-run", f"BENCH={bench}", f"SEED={seed}",
               f"MODULE={module}", f"RUN_OUT={run_out}", f"BUILD={build}", *extra]
    if test:
        command.append(f"TEST_FILTER={test}")
    env = dict(os.environ, HDP_TB_PLAYER="1" if player else "0", HDP_TB_RECORD=str(record))
    start = time.monotonic()
    with tempfile.TemporaryFile("w+") as output:
        process = subprocess.Popen(command, stdout=output, stderr=subprocess.STDOUT, env=env)
        _, status, usage = os.wait4(process.pid, 0)
    return {"record": record, "results": run_out / "results.xml", "status": os.waitstatus_to_exitcode(status),
            "cpu": usage.ru_utime + usage.ru_stime, "wall": time.monotonic() - start}


def outcomes(path):
    """Test name to pass or fail, and the simulated time of the run in ns."""
    root = ElementTree.parse(path).getroot()
    found = {}
    sim_ns = 0.0
    for case in root.iter("testcase"):
        found[case.get("name")] = "fail" if case.find("failure") is not None or case.find("error") is not None \
            else "skip" if case.find("skipped") is not None else "pass"
        for prop in case.iter("property"):
            if prop.get("name") == "sim_time_duration":
                sim_ns += float(prop.get("value"))
    return found, sim_ns


def first_difference(a, b):
    n = min(len(a), len(b))
    for k in range(n):
        if a[k] != b[k]:
            return k
    return None


def compare(player_path, cycle_path):
    """Differences between a player record and a cycle-by-cycle record, and the cycles compared."""
    with open(player_path, "rb") as file:
        player = pickle.load(file)
    with open(cycle_path, "rb") as file:
        by_cycle = pickle.load(file)
    problems = []
    if player["player"] is not True or by_cycle["player"] is not False:
        problems.append("the records do not come from one run with the player and one without")
    ours, theirs = player["entries"], by_cycle["entries"]
    if [e["kind"] for e in ours] != [e["kind"] for e in theirs]:
        problems.append(f"entries differ: {[e['kind'] for e in ours]} against {[e['kind'] for e in theirs]}")
        return problems, {"loop": 0, "sample": 0}
    compared = {"loop": 0, "sample": 0}
    for index, (a, b) in enumerate(zip(ours, theirs)):
        label = f"entry {index} ({a['kind']})"
        if a["kind"] == "sample":
            for key in ("time", "cycles", "sample_index"):
                if a[key] != b[key]:
                    problems.append(f"{label}: {key} {a[key]} with the player, {b[key]} without")
            for name, seen in a["record"].items():
                seen, want = np.asarray(seen), np.asarray(b["record"][name])
                if seen.shape != want.shape:
                    problems.append(f"{label}: {name} has shape {seen.shape}, {want.shape} without the player")
                    continue
                rows = np.nonzero((seen != want).reshape(len(seen), -1).any(axis=1))[0]
                if len(rows):
                    problems.append(f"{label}: {name} differs in {len(rows)} cycles, first {rows[0]}")
            compared["sample"] += int(a["cycles"])
            continue
        if a["handovers"] != b["handovers"]:
            problems.append(f"{label}: hand-overs {a['handovers']} with the player, {b['handovers']} without")
        for name in ("tx_out", "obs_sent"):
            seen, want = a[name], b[name]
            k = first_difference(seen, want)
            if k is not None:
                problems.append(f"{label}: {name} differs first in loop cycle {k}")
            # A loop still running at the end lacks the block the player had not handed back yet
            slack = BLOCK if a["running"] and b["running"] else 0
            if len(seen) != len(want) and abs(len(seen) - len(want)) > slack:
                problems.append(f"{label}: {name} has {len(seen)} cycles, {len(want)} without the player")
        compared["loop"] += min(len(a["tx_out"]), len(b["tx_out"]))
    return problems, compared


def judge(item, with_player, without):
    result = {"test": item, "problems": [], "compared": {"loop": 0, "sample": 0}}
    for name, outcome in (("player", with_player), ("by_cycle", without)):
        result[name] = {"cpu_s": round(outcome["cpu"], 1), "wall_s": round(outcome["wall"], 1),
                        "exit": outcome["status"]}
        if not outcome["results"].exists():
            result["problems"].append(f"{name}: no results file (exit {outcome['status']})")
            continue
        tests, sim_ns = outcomes(outcome["results"])
        result[name]["tests"] = tests
        result[name]["cycles"] = int(round(sim_ns / CLOCK_PERIOD_NS))
        if not tests:
            result["problems"].append(f"{name}: the results file names no test")
        if not outcome["record"].exists():
            result["problems"].append(f"{name}: no record written")
    if not result["problems"]:
        if result["player"]["tests"] != result["by_cycle"]["tests"]:
            result["problems"].append(f"outcomes {result['player']['tests']} with the player, "
                                      f"{result['by_cycle']['tests']} without")
        problems, compared = compare(with_player["record"], without["record"])
        result["problems"] += problems
        result["compared"] = compared
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("tests", nargs="+", help="MODULE or MODULE.TEST of dv/top")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", default="build", help="build folder of the simulator runs")
    parser.add_argument("--out", type=Path, help="folder of the runs (BUILD/player_compare)")
    parser.add_argument("--jobs", type=int, default=2, help="simulations at a time")
    parser.add_argument("--bench", default="dv/top", help="bench folder of the tests")
    parser.add_argument("--make", nargs="*", default=[], help="further make variables, as NAME=VALUE")
    parser.add_argument("--json", type=Path, help="write the results here as well")
    args = parser.parse_args()
    args.out = (args.out or ROOT / args.build / "player_compare").resolve()
    failed = 0
    results = []
    runs = {}
    with ThreadPoolExecutor(args.jobs) as pool:
        for item in args.tests:
            module, _, test = item.partition(".")
            for player in (True, False):
                runs[item, player] = pool.submit(run, module, test, player, args.seed, args.out, args.build,
                                                 args.bench, args.make)
        for item in args.tests:
            result = judge(item, runs[item, True].result(), runs[item, False].result())
            results.append(result)
            cycles = result["compared"]
            line = (f"{item}: {cycles['loop']} loop cycles and {cycles['sample']} sample cycles compared; "
                    f"CPU {result['player']['cpu_s']} s with the player, {result['by_cycle']['cpu_s']} s without, "
                    f"{result['player'].get('cycles', 0)} cycles simulated")
            if result["problems"]:
                failed += 1
                print(f"DIFFERS {line}")
                for problem in result["problems"]:
                    print(f"  {problem}")
            else:
                print(f"SAME    {line}")
            sys.stdout.flush()
            if args.json:
                args.json.write_text(json.dumps(results, indent=1, default=str))
    print(f"{len(results) - failed} same, {failed} differ")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
