import argparse
import json
import sys
import xml.etree.ElementTree as ElementTree
from collections import defaultdict
from pathlib import Path

from cocotb_coverage.coverage import CoverPoint, coverage_db

from model.build import LAT_TOTAL

OPS = ["CAPTURE", "ALIGN", "SOLVE", "LMS", "COMMIT", "VERIFY", "STATUS", "CLEAR"]
STATES = ["IDLE", "POLY", "TABLE", "TRACKING", "FAULT"]
STATUSES = ["OK", "ROLLED_BACK", "BAD_COMMAND", "BAD_CHANNEL", "STATE", "NOT_CONVERGED", "NO_CAPTURE",
            "STALE_CAPTURE", "NOT_ALIGNED", "ALIGN_RANGE", "CAPTURE_ABORT", "SINGULAR", "NOTHING_STAGED",
            "LATE", "TIMEOUT", "FAULT"]
OPCODE = {name: code for code, name in enumerate(["NOP"] + OPS)}
GAP_PATTERNS = ["none", "random", "bursts", "alternate", "sparse"]
CLOCK_PERIOD_PS = 2714
PLUSARG = "hdp_functional_coverage"
RESULT_FILE = "coverage_control.xml"

# LEGAL OUTCOMES
# The statuses that the dispatch checks and the engines of the interface specification can give
# for each command in each channel state. Anything else is a design error, not a hole.
RUNNING = ["IDLE", "POLY", "TABLE", "TRACKING"]
FIT_REFUSALS = ["NO_CAPTURE", "NOT_ALIGNED", "STALE_CAPTURE"]
OUTCOMES = {
    "CAPTURE": {state: ["OK", "CAPTURE_ABORT", "TIMEOUT"] for state in RUNNING},
    "ALIGN": {state: ["OK", "NO_CAPTURE", "ALIGN_RANGE"] for state in RUNNING},
    "SOLVE": {
        "IDLE": ["OK", "SINGULAR"] + FIT_REFUSALS,
        "POLY": ["OK", "SINGULAR", "ROLLED_BACK", "STATE"] + FIT_REFUSALS,
        "TABLE": ["STATE"],
        "TRACKING": ["STATE"],
    },
    # LMS is refused with STATE only while a polynomial candidate is staged. SOLVE is refused in TABLE
    # and TRACKING, and a channel leaves POLY for TABLE only by a table commit, which needs a table
    # candidate that no LMS stages beside a polynomial one, so that cell is ruled out in both states.
    "LMS": {
        "IDLE": ["NOT_CONVERGED"],
        "POLY": ["OK", "SINGULAR", "ROLLED_BACK", "STATE", "NOT_CONVERGED"] + FIT_REFUSALS,
        "TABLE": ["OK", "SINGULAR", "ROLLED_BACK"] + FIT_REFUSALS,
        "TRACKING": ["OK", "SINGULAR", "ROLLED_BACK"] + FIT_REFUSALS,
    },
    "COMMIT": {state: ["OK", "NOTHING_STAGED", "LATE", "TIMEOUT"] for state in RUNNING},
    "VERIFY": {
        "IDLE": ["STATE"],
        **{state: ["OK", "ROLLED_BACK", "CAPTURE_ABORT", "TIMEOUT", "ALIGN_RANGE"] for state in RUNNING[1:]},
    },
}


def command_bins():
    bins = []
    for op in OPS:
        for state in STATES:
            if op in ("STATUS", "CLEAR"):
                statuses = ["OK"]
            elif state == "FAULT":
                statuses = ["FAULT"]
            else:
                statuses = list(OUTCOMES[op][state])
                # a power-limit trip while the command runs
                if statuses not in (["STATE"], ["NOT_CONVERGED"]):
                    statuses.append("FAULT")
            if op not in ("VERIFY", "STATUS", "CLEAR"):
                statuses.append("BAD_COMMAND")
            bins += [f"{op} {state} {status}" for status in statuses]
    return bins


# EXCLUDED CELLS
# Every other cell of command by state by status, with the rule of doc/interface.rst that rules it out.
# A sampled excluded cell is illegal and fails the test that reached it.
FIELDS = ["CAPTURE", "ALIGN", "SOLVE", "LMS", "COMMIT"]
OWN_STATUSES = {
    "CAPTURE": ["CAPTURE_ABORT", "TIMEOUT"],
    "ALIGN": ["NO_CAPTURE", "ALIGN_RANGE"],
    "SOLVE": ["ROLLED_BACK", "STATE", "NO_CAPTURE", "NOT_ALIGNED", "STALE_CAPTURE", "SINGULAR"],
    "LMS": ["ROLLED_BACK", "STATE", "NOT_CONVERGED", "NO_CAPTURE", "NOT_ALIGNED", "STALE_CAPTURE", "SINGULAR"],
    "COMMIT": ["NOTHING_STAGED", "LATE", "TIMEOUT"],
    "VERIFY": ["ROLLED_BACK", "STATE", "NO_CAPTURE", "NOT_ALIGNED", "ALIGN_RANGE", "CAPTURE_ABORT", "TIMEOUT"],
    "STATUS": [],
    "CLEAR": [],
}


def excluded(op, state, status):
    """The rule that rules the cell out, or None for a cell the specification allows."""
    if status == "BAD_CHANNEL":
        return "BAD_CHANNEL needs no slot and has no channel state (Dispatch); control.bad_channel samples it"
    if op in ("STATUS", "CLEAR"):
        return None if status == "OK" else f"{op} is allowed in every state and completes with OK"
    if status == "BAD_COMMAND":
        return None if op in FIELDS else "VERIFY has no fields, and unused bits are ignored"
    if state == "FAULT":
        return None if status == "FAULT" else "in FAULT every command but STATUS and CLEAR completes with FAULT"
    if status != "OK" and status != "FAULT" and status not in OWN_STATUSES[op]:
        return f"{status} is not a status of {op} (Status codes, Command behaviour)"
    if op == "VERIFY" and state == "IDLE" and status != "STATE":
        return "VERIFY is allowed in POLY, TABLE and TRACKING, else STATE, checked at dispatch"
    if op == "LMS" and state == "IDLE" and status != "NOT_CONVERGED":
        return "LMS in IDLE completes with NOT_CONVERGED at dispatch"
    if op == "SOLVE" and state in ("TABLE", "TRACKING") and status != "STATE":
        return "SOLVE is allowed in IDLE and POLY, else STATE, checked at dispatch"
    if op == "VERIFY" and status == "STATE" and state != "IDLE":
        return "VERIFY is allowed in POLY, TABLE and TRACKING"
    if op == "VERIFY" and status in ("NO_CAPTURE", "NOT_ALIGNED"):
        return ("a channel leaves IDLE only by committing a SOLVE of an aligned capture, and CLEAR keeps the "
                "CAPTURE and ALIGN settings, so VERIFY outside IDLE always has both")
    if status == "ROLLED_BACK" and state == "IDLE":
        return "IDLE has no unverified commit: a rollback of the only polynomial commit returns POLY to IDLE"
    if status == "NOT_CONVERGED" and state in ("TABLE", "TRACKING"):
        return "TABLE and TRACKING follow a table commit, which needs a converged polynomial stage"
    if op == "LMS" and status == "STATE" and state in ("TABLE", "TRACKING"):
        return ("LMS gives STATE only with a polynomial candidate staged, which SOLVE cannot stage in TABLE and "
                "TRACKING and no table commit leaves behind, since a commit swaps every staged stage")
    if op == "SOLVE" and status == "STATE" and state == "IDLE":
        return "SOLVE gives STATE in IDLE only with a table candidate staged, and LMS stages none in IDLE"
    return None


def _check_exclusions():
    bins = set(command_bins())
    wrong = []
    for op in OPS:
        for state in STATES:
            for status in STATUSES:
                cell = f"{op} {state} {status}"
                if (cell in bins) == (excluded(op, state, status) is not None):
                    wrong.append(f"{cell} is {'both a bin and excluded' if cell in bins else 'neither'}")
    if wrong:
        raise RuntimeError("; ".join(wrong))


LMS_REFUSALS = ["BAD_COMMAND", "NOT_CONVERGED in IDLE", "NOT_CONVERGED in POLY", "STATE", "NO_CAPTURE",
                "NOT_ALIGNED", "STALE_CAPTURE", "FAULT"]


_check_exclusions()


# COVER POINTS
@CoverPoint("control.command", vname="outcome", bins=command_bins())
def cover_command(outcome):
    pass


@CoverPoint("control.bad_channel", vname="op", bins=OPS)
def cover_bad_channel(op):
    pass


@CoverPoint("control.lms_refusal", vname="refusal", bins=LMS_REFUSALS)
def cover_lms_refusal(refusal):
    pass


@CoverPoint("corner.tdd_off_mid_capture", vname="cause", bins=["TDD off in the window", "wrong tag", "gap"])
def cover_capture_fault(cause):
    pass


@CoverPoint("corner.delay_at_window_edge", vname="edge",
            bins=["-win aligned", "+win aligned", "beyond -win ALIGN_RANGE", "beyond +win ALIGN_RANGE"])
def cover_window_edge(edge):
    pass


@CoverPoint("corner.singular", vname="case",
            bins=["SOLVE SINGULAR", "LMS SINGULAR", "COMMIT after SINGULAR refused"])
def cover_singular(case):
    pass


@CoverPoint("corner.reset_during_swap", vname="case", bins=["commit armed", "tag in the pipeline"])
def cover_reset_swap(case):
    pass


@CoverPoint("cfr.generators", vname="event",
            bins=["stage 1 all busy", "stage 2 all busy", "stage 1 peak skipped", "stage 2 peak skipped"])
def cover_generators(event):
    pass


@CoverPoint("sample.swap.gap_pattern", vname="pattern", bins=GAP_PATTERNS)
def cover_swap_gap(pattern):
    pass


# SAMPLE PATH
def gap_class(valid):
    """Name of the upstream gap pattern of one channel, from its valid flags up to the last sample."""
    last = len(valid) - 1
    while last > 0 and not valid[last]:
        last -= 1
    flags = [int(flag) for flag in valid[:last + 1]]
    if all(flags):
        return "none"
    if all(flags[k] != flags[k + 1] for k in range(len(flags) - 1)):
        return "alternate"
    if sum(flags) < 0.5 * len(flags):
        return "sparse"
    runs = []
    length = 0
    for flag in flags:
        if flag:
            length += 1
        elif length:
            runs.append(length)
            length = 0
    return "bursts" if runs and min(runs[1:] or runs) >= 20 else "random"


def sample_swaps(swaps, valid):
    """One hit per swap of a channel, named by the gap pattern it ran under."""
    if swaps:
        pattern = gap_class(valid)
        for _ in swaps:
            cover_swap_gap(pattern)


# CONTROL MONITOR
class Monitor:
    """Samples commands, capture faults, alignment edges, resets and CFR generators from inside hdp_top."""

    def __init__(self, dut):
        import cocotb

        self.cocotb = cocotb
        self.dut = dut
        self.top = dut.dut
        self.channels = len(dut.tx_out_valid)
        self.pending = {}
        self.singular = set()
        self.tag_time = {}
        self.tasks = []

    def start(self):
        coroutines = [self._dispatches(), self._completions(), self._alignments(), self._capture_faults(),
                      self._resets(), self._tags()]
        for channel in range(self.channels):
            for stage in range(2):
                coroutines += [self._skips(channel, stage), self._busy(channel, stage)]
        self.tasks = [self.cocotb.start_soon(coroutine) for coroutine in coroutines]

    def running(self):
        return any(not task.done() for task in self.tasks)

    @staticmethod
    def value(handle):
        value = handle.value
        return int(value) if value.is_resolvable else None

    def live(self):
        """Out of reset. The design starts from a random state, which must not count as a hit."""
        return self.value(self.dut.dut_rst_n) == 1

    async def _cycles_while_set(self, handle, action):
        from cocotb.triggers import ReadOnly, RisingEdge, ValueChange

        while True:
            await ValueChange(handle)
            await ReadOnly()
            while self.value(handle):
                if self.live():
                    action(self.value(handle))
                await RisingEdge(self.dut.clk)
                await ReadOnly()

    # COMMANDS
    async def _dispatches(self):
        seq = self.top.u_seq

        def dispatched(_):
            word = self.value(seq.dispatch_cmd)
            opcode = word >> 52 & 0xF
            channel = word >> 48 & 0xF
            if channel < self.channels:
                state = self.value(seq.g_slot[channel].u_slot.state_q)
                self.pending[channel] = (opcode, STATES[state] if state is not None and state < 5 else None)
            else:
                self.pending[self.channels] = (opcode, None)

        await self._cycles_while_set(seq.dispatch, dispatched)

    async def _completions(self):
        seq = self.top.u_seq

        def taken(mask):
            records = self.value(seq.record)
            for slot in range(self.channels + 1):
                if not mask >> slot & 1:
                    continue
                record = records >> (19 * slot) & 0x7FFFF
                self.completed(slot, record >> 4 & 0xF, record & 0xF)

        await self._cycles_while_set(seq.record_taken, taken)

    def completed(self, slot, opcode, status):
        dispatched = self.pending.pop(slot, None)
        if not 1 <= opcode <= len(OPS):
            return
        op = OPS[opcode - 1]
        status = STATUSES[status]
        if slot == self.channels:
            cover_bad_channel(op)
            return
        if dispatched is None or dispatched[1] is None:
            return
        state = dispatched[1]
        reason = excluded(op, state, status)
        if reason is not None:
            raise AssertionError(f"illegal command cell {op} {state} {status}: {reason}")
        cover_command(f"{op} {state} {status}")
        if op == "LMS" and status not in ("OK", "SINGULAR", "ROLLED_BACK"):
            cover_lms_refusal(f"{status} in {state}" if status == "NOT_CONVERGED" else status)
        if status == "SINGULAR":
            cover_singular(f"{op} SINGULAR")
            self.singular.add(slot)
        elif op == "COMMIT" and slot in self.singular and status == "NOTHING_STAGED":
            cover_singular("COMMIT after SINGULAR refused")
        if op in ("SOLVE", "LMS", "CLEAR") and status != "SINGULAR":
            self.singular.discard(slot)

    # CORNER CASES
    async def _alignments(self):
        from cocotb.triggers import ReadOnly, RisingEdge

        job = self.top.align_job
        align = self.top.u_align
        while True:
            await RisingEdge(job.done)
            await ReadOnly()
            if not self.live():
                continue
            lag = self.value(align.lag_q)
            win = self.value(align.win_q)
            if lag is None or win is None:
                continue
            lag = lag - 256 if lag >= 128 else lag
            side = "+" if lag > 0 else "-"
            if STATUSES[self.value(job.status)] == "ALIGN_RANGE" and abs(lag) > win:
                cover_window_edge(f"beyond {side}win ALIGN_RANGE")
            elif abs(lag) == win:
                cover_window_edge(f"{side}win aligned")

    async def _capture_faults(self):
        from cocotb.triggers import ReadOnly, RisingEdge

        control = self.top.u_cap.u_ctrl
        while True:
            await RisingEdge(control.window_fault)
            await ReadOnly()
            if not self.live():
                continue
            if self.value(control.ref_active) and not self.value(control.chan_tdd):
                cover_capture_fault("TDD off in the window")
            if self.value(control.obs_active) and not self.value(control.tag_match):
                cover_capture_fault("wrong tag" if self.value(control.obs_tvalid) else "gap")

    async def _tags(self):
        from cocotb.utils import get_sim_time

        def issued(mask):
            for channel in range(self.channels):
                if mask >> channel & 1:
                    self.tag_time[channel] = get_sim_time("ps")

        await self._cycles_while_set(self.top.bank.tag_issued, issued)

    async def _resets(self):
        from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
        from cocotb.utils import get_sim_time

        await RisingEdge(self.dut.dut_rst_n)
        while True:
            await FallingEdge(self.dut.dut_rst_n)
            await ReadOnly()
            if self.value(self.top.bank.armed):
                cover_reset_swap("commit armed")
            now = get_sim_time("ps")
            if any(now - time < LAT_TOTAL * CLOCK_PERIOD_PS for time in self.tag_time.values()):
                cover_reset_swap("tag in the pipeline")

    async def _skips(self, channel, stage):
        from cocotb.triggers import RisingEdge

        unit = self.top.g_channel[channel].u_cfr.g_stage[stage].u_stage
        while True:
            await RisingEdge(unit.skipped)
            if self.live():
                cover_generators(f"stage {stage + 1} peak skipped")

    async def _busy(self, channel, stage):
        from cocotb.triggers import ValueChange

        unit = self.top.g_channel[channel].u_cfr.g_stage[stage].u_stage
        full = (1 << len(unit.busy)) - 1
        freed = 0
        while True:
            await ValueChange(unit.busy)
            busy = self.value(unit.busy)
            if not self.live() or busy is None:
                freed = 0
                continue

            # The busy flags start from the random state, so a generator counts only once it has been
            # seen free out of reset. Without this the first cycles after reset gave all-busy hits on
            # channels whose stage was disabled.
            freed |= full & ~busy
            if busy == full and freed == full:
                cover_generators(f"stage {stage + 1} all busy")


_monitor = None


def attach(dut):
    """Starts the monitor once per test when the coverage run asks for it."""
    global _monitor
    import cocotb

    if PLUSARG not in cocotb.plusargs:
        return
    if _monitor is None or not _monitor.running():
        _monitor = Monitor(dut)
        _monitor.start()


def save():
    import os

    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = os.path.dirname(results) if results else "."
    coverage_db.export_to_xml(filename=os.path.join(folder, RESULT_FILE))


def _register():
    """Every test of a coverage run writes its results, also one that starts no bench."""
    try:
        import cocotb
        import cocotb._shutdown
    except ImportError:
        return
    if PLUSARG in (getattr(cocotb, "plusargs", None) or {}):
        cocotb._shutdown.register(save)


_register()


# REPORT
def read_hits(path, seen):
    root = ElementTree.parse(path).getroot()
    for element in root.iter():
        label = element.get("bin")
        if label is None:
            continue
        key = (element.get("abs_name").rsplit(".", 1)[0].removeprefix("top."), label)
        seen[key] = max(seen.get(key, 0), int(element.get("hits", 0)))


def item_bins():
    items = {}
    for name in sorted(coverage_db):
        item = coverage_db[name]
        if isinstance(item, CoverPoint):
            items[name] = [str(label) for label in item.detailed_coverage]
    return items


def report(folder, runs, out):
    """Hits of every bin summed over the test runs, each run counted once, and the holes."""
    problems = []
    hits = defaultdict(int)
    files = sorted(Path(folder).rglob(RESULT_FILE)) + sorted(Path(folder).rglob("coverage_sample.xml"))
    by_run = defaultdict(list)
    for path in files:
        by_run[path.parent].append(path)
    for run, paths in by_run.items():
        seen = {}
        for path in paths:
            try:
                read_hits(path, seen)
            except (OSError, ElementTree.ParseError) as error:
                problems.append(f"cannot read {path}: {error}")
        for key, count in seen.items():
            hits[key] += count
    if not files:
        problems.append(f"no functional coverage results under {folder}")
    if runs:
        for entry in json.loads(Path(runs).read_text()):
            run = Path(entry["log"]).parent
            if entry["bench"].startswith(("dv/top", "dv/params")) and (run / "coverage.dat").is_file() \
                    and not (run / RESULT_FILE).is_file():
                problems.append(f"{entry['module']}: no {RESULT_FILE}")

    import tb_cover_sample  # noqa: F401, the sample-path points join the report

    lines = []
    holes = []
    total = covered = 0
    for name, labels in item_bins().items():
        reached = [label for label in labels if hits[(name, label)]]
        total += len(labels)
        covered += len(reached)
        lines.append(f"{name:32} {len(reached):4}/{len(labels):<4}")
        holes += [f"{name}: {label}" for label in labels if not hits[(name, label)]]
    lines.append(f"functional coverage: {covered} of {total} bins hit, {len(holes)} holes, "
                 f"from {len(by_run)} test runs")
    lines += [f"ERROR {problem}" for problem in problems]
    Path(out).write_text("\n".join(lines + ["", "holes:"] + holes) + "\n")
    print("\n".join(lines))
    print(f"holes: {out}")
    return 1 if problems or holes else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", help="output folder of the coverage test run")
    parser.add_argument("--report", required=True)
    parser.add_argument("--runs", help="summary.json of the test run")
    args = parser.parse_args()
    return report(args.folder, args.runs, args.report)


if __name__ == "__main__":
    sys.exit(main())
