#!/usr/bin/env python3
"""Reads the reports of a finished layout, or of one after its clock tree, and fails on a missing
report, DRC, an unrouted net, a port without both delays or negative slack."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"


class Missing(Exception):
    pass


def read_json(path, keys):
    if not path.is_file():
        raise Missing(f"no report {path}")
    metrics = json.loads(path.read_text())
    absent = [key for key in keys if key not in metrics]
    if absent:
        raise Missing(f"{path.name}: no {', '.join(absent)}")
    return {key: metrics[key] for key in keys}


def read_drc(path):
    # An empty report is a clean route, so the file must exist but may have no lines.
    if not path.is_file():
        raise Missing(f"no router DRC report {path}")
    violations = {}
    for line in path.read_text().splitlines():
        match = re.match(r"\s*violation type:\s*(.+?)\s*$", line)
        if match:
            violations[match.group(1)] = violations.get(match.group(1), 0) + 1
    return violations


def read_corners(path):
    # Each section is a header line and the slack_only table of report_checks.
    if not path.is_file():
        raise Missing(f"no corner report {path}")
    slacks = {}
    section = None
    for line in path.read_text().splitlines():
        words = line.split()
        header = re.fullmatch(r"corner (\S+) path_delay (max|min)", line.strip())
        if header:
            section = (header.group(1), "setup" if header.group(2) == "max" else "hold")
            slacks[section] = None
        elif not words or set(line.strip()) <= set("-") or words[:2] == ["Clock", "Group"] or words == ["Group", "Slack"]:
            continue
        elif section and len(words) == 2 and re.fullmatch(NUMBER, words[1]):
            slack = float(words[1])
            slacks[section] = slack if slacks[section] is None else min(slacks[section], slack)
        elif section and line.strip() == "No paths found.":
            continue
        else:
            raise Missing(f"{path.name}: line not understood: {line.strip()}")
    wanted = [(corner, check) for corner in CORNERS for check in ("setup", "hold")]
    absent = [f"{corner} {check}" for corner, check in wanted if slacks.get((corner, check)) is None]
    if absent:
        raise Missing(f"{path.name}: no slack for {', '.join(absent)}")
    return slacks


def read_routing(path):
    if not path.is_file():
        raise Missing(f"no routing report {path}")
    figures = {}
    unrouted = []
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(design routed|nets to route|unrouted nets) (\d+)", line.strip())
        if match:
            figures[match.group(1)] = int(match.group(2))
        elif line.startswith("unrouted net "):
            unrouted.append(line.split(maxsplit=2)[2])
        elif line.strip():
            raise Missing(f"{path.name}: line not understood: {line.strip()}")
    absent = [name for name in ("design routed", "nets to route", "unrouted nets") if name not in figures]
    if absent:
        raise Missing(f"{path.name}: no {', '.join(absent)}")
    figures["names"] = unrouted
    return figures


def sdc_ports(command, line):
    # The objects come last in every command that write_sdc gives.
    match = re.search(r"\[get_ports\s+(\{[^{}]*\}|[^\s\[\]{}]+)\]\s*$", line)
    if not match:
        raise Missing(f"SDC {command} not understood: {line}")
    names = match.group(1).strip("{}").split()
    return [re.sub(r"\\(.)", r"\1", name) for name in names], line[:match.start()]


def sdc_flags(head):
    while True:
        bare = re.sub(r"\{[^{}]*\}|\[[^\[\]]*\]", " ", head)
        if bare == head:
            return head.split()
        head = bare


def read_netlist_ports(path, top):
    if not path.is_file():
        raise Missing(f"no routed netlist {path}")
    ports = {}
    inside = False
    with path.open() as text:
        for line in text:
            if not inside:
                inside = re.match(rf"\s*module\s+{re.escape(top)}\b", line) is not None
                continue
            if re.match(r"\s*endmodule\b", line):
                break
            match = re.match(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?(.+?);", line)
            if not match:
                continue
            direction, msb, lsb, names = match.groups()
            for name in names.split(","):
                name = name.strip().lstrip("\\")
                if msb is None:
                    ports[name] = direction
                else:
                    for bit in range(min(int(msb), int(lsb)), max(int(msb), int(lsb)) + 1):
                        ports[f"{name}[{bit}]"] = direction
    if not ports:
        raise Missing(f"{path.name}: no ports of module {top}")
    return ports


def read_port_delays(sdc, netlist):
    # Every input but a clock source needs a min and a max input delay, every output a min and a
    # max output delay, each for both edges. A delay without -min and -max sets both.
    if not sdc.is_file():
        raise Missing(f"no final constraints {sdc}")
    lines = sdc.read_text().replace("\\\n", " ").splitlines()
    top = next((line.split()[1] for line in lines if re.match(r"current_design\s+\S", line)), None)
    if top is None:
        raise Missing(f"{sdc.name}: no current_design")
    ports = read_netlist_ports(netlist, top)
    delays = {}
    clocks = set()
    for line in lines:
        words = line.split()
        if not words or words[0] not in ("set_input_delay", "set_output_delay", "create_clock"):
            continue
        if words[0] == "create_clock":
            if "get_ports" in line:
                clocks.update(sdc_ports(words[0], line)[0])
            continue
        names, head = sdc_ports(words[0], line)
        flags = sdc_flags(head)
        if len(flags) < 2 or not re.fullmatch(NUMBER, flags[1]):
            raise Missing(f"{sdc.name}: line not understood: {line}")
        kind = "input" if words[0] == "set_input_delay" else "output"
        limits = [limit for limit in ("min", "max") if f"-{limit}" in flags] or ["min", "max"]
        edges = [edge for edge in ("rise", "fall") if f"-{edge}" in flags] or ["rise", "fall"]
        for name in names:
            if name not in ports:
                raise Missing(f"{sdc.name}: {kind} delay on {name}, which the netlist does not have")
            delays.setdefault((name, kind), set()).update((limit, edge) for limit in limits for edge in edges)
    missing = []
    counts = {"input": 0, "output": 0}
    for name, direction in sorted(ports.items()):
        kinds = {"input": ["input"], "output": ["output"], "inout": ["input", "output"]}[direction]
        if direction == "input" and name in clocks:
            continue
        for kind in kinds:
            counts[kind] += 1
            have = delays.get((name, kind), set())
            for limit in ("min", "max"):
                if not {(limit, "rise"), (limit, "fall")} <= have:
                    missing.append(f"no {limit} {kind} delay on {name}")
    return {"counts": counts, "clocks": sorted(clocks), "missing": missing}


def read_die(path):
    if not path.is_file():
        raise Missing(f"no routed DEF {path}")
    units = die = None
    with path.open() as text:
        for line in text:
            match = re.match(r"\s*UNITS DISTANCE MICRONS (\d+)", line)
            if match:
                units = int(match.group(1))
            match = re.match(r"\s*DIEAREA \( (-?\d+) (-?\d+) \) \( (-?\d+) (-?\d+) \)", line)
            if match:
                die = [int(value) for value in match.groups()]
            if line.startswith("COMPONENTS"):
                break
    if units is None or die is None:
        raise Missing(f"{path.name}: no UNITS or DIEAREA")
    return (die[2] - die[0]) / units, (die[3] - die[1]) / units


def check_clock_tree(results, reports):
    # After the clock tree and its repair: both corners met, and the tree report present.
    failures = []
    try:
        slacks = read_corners(reports / "4_corners.rpt")
    except (Missing, ValueError, OSError) as error:
        failures.append(str(error))
        slacks = {}
    for (corner, check), slack in sorted(slacks.items()):
        print(f"{corner} {check} worst slack after the tree: {slack:.1f} ps")
        if slack < 0:
            failures.append(f"negative {check} slack at {corner}")
    tree = reports / "4_clock.rpt"
    if not tree.is_file() or tree.stat().st_size == 0:
        failures.append(f"no clock tree report {tree}")
    else:
        print(tree.read_text().rstrip())
    if not (results / "4_1_cts.odb").is_file():
        failures.append(f"no 4_1_cts.odb in {results}")
    for failure in failures:
        print(f"clock tree: {failure}")
    print("clock tree: FAILED" if failures else "clock tree: met")
    return 1 if failures else 0


def main():
    arguments = sys.argv[1:]
    clock_tree = "--clock-tree" in arguments
    arguments = [argument for argument in arguments if argument != "--clock-tree"]
    if len(arguments) != 1:
        print("usage: layout_check.py [--clock-tree] RESULTS_DIR")
        return 2
    results = Path(arguments[0])
    logs = Path(str(results).replace("/results/", "/logs/"))
    reports = Path(str(results).replace("/results/", "/reports/"))
    if clock_tree:
        return check_clock_tree(results, reports)

    failures = []
    figures = {}
    checks = [
        ("route", lambda: read_json(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])),
        ("drc", lambda: read_drc(reports / "5_route_drc.rpt")),
        ("finish", lambda: read_json(logs / "6_report.json", [
            "finish__timing__setup__ws",
            "finish__timing__hold__ws",
            "finish__design__instance__utilization",
            "finish__design__instance__count__stdcell",
            "finish__design__instance__count__macros",
        ])),
        ("routing", lambda: read_routing(reports / "6_routing.rpt")),
        ("corners", lambda: read_corners(reports / "6_corners.rpt")),
        ("ports", lambda: read_port_delays(results / "6_final.sdc", results / "6_final.v")),
        ("die", lambda: read_die(results / "6_final.def")),
    ]
    for name, read in checks:
        try:
            figures[name] = read()
        except (Missing, ValueError, OSError) as error:
            failures.append(str(error))

    # GDS AND NETLIST
    for product in ("6_final.gds", "6_final.v"):
        path = results / product
        if not path.is_file() or path.stat().st_size == 0:
            failures.append(f"no {product} in {results}")

    # FIGURES
    if "die" in figures:
        width, height = figures["die"]
        print(f"die: {width:.1f} x {height:.1f} um")
    if "finish" in figures:
        finish = figures["finish"]
        print(f"utilization: {100 * finish['finish__design__instance__utilization']:.1f}%")
        print(f"standard cells: {finish['finish__design__instance__count__stdcell']}")
        print(f"macros: {finish['finish__design__instance__count__macros']}")
    if "route" in figures:
        count = figures["route"]["detailedroute__route__drc_errors"]
        print(f"router DRC violations: {count}")
        if count != 0:
            failures.append(f"{count} router DRC violations")
    if "drc" in figures:
        for kind, count in sorted(figures["drc"].items()):
            print(f"  {kind}: {count}")
            failures.append(f"{count} {kind} in 5_route_drc.rpt")
    if "routing" in figures:
        routing = figures["routing"]
        print(f"nets to route: {routing['nets to route']}, unrouted: {routing['unrouted nets']}")
        if routing["unrouted nets"] != 0:
            shown = ", ".join(routing["names"])
            failures.append(f"{routing['unrouted nets']} unrouted nets" + (f" ({shown})" if shown else ""))
        if routing["design routed"] != 1:
            failures.append("design_is_routed finds a net not routed or left open")
    if "ports" in figures:
        ports = figures["ports"]
        print(f"port delays checked: {ports['counts']['input']} inputs, "
              f"{ports['counts']['output']} outputs, clock {', '.join(ports['clocks']) or 'none'} left out")
        failures.extend(ports["missing"][:10])
        if len(ports["missing"]) > 10:
            failures.append(f"{len(ports['missing']) - 10} more port delays missing")
    if "corners" in figures:
        for (corner, check), slack in sorted(figures["corners"].items()):
            print(f"{corner} {check} worst slack: {slack:.1f} ps")
            if slack < 0:
                failures.append(f"negative {check} slack at {corner}")
    if "finish" in figures:
        for check in ("setup", "hold"):
            slack = figures["finish"][f"finish__timing__{check}__ws"]
            if slack < 0:
                failures.append(f"negative {check} slack in the final report ({slack})")

    for failure in failures:
        print(f"layout: {failure}")
    print("layout: FAILED" if failures else "layout: clean")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
