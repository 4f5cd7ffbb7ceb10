import cocotb

from model import control
from model.control import At, Command, ControlModel, Op, Outcome, State, Status
from tb_control import Bench
from tb_lms import converge, expect, realign, status_errors
from tb_loop import AdaptingChannel, configure_channels, qam_loop, wait_loop

CAPTURE_LEN = 256
WIN = 16
MU_EXP = 4
SWEEPS = 1
CONV_LOOSE = 1.0  # every kept round counts as close
CONV_NEVER = 0.0  # no round counts as close, so TABLE stays TABLE
VERIFY_MARGIN = 1024.0  # no rollback, which other tests cover
WAIT_TIMEOUT = 3000
PEAK_UNREACHABLE = 0x3F800000  # a normalised peak of 1.0, which no capture of the PA reaches
PLIM_ENABLE = 1 << 8
TRIP_DELAY = 24  # cycles from the push of a running job to the limit write
TDD_SETTLE = 200  # cycles for TDD-high samples already in flight to pass the reference tap


def hold_tdd_low(loop, channel, first, last):
    for k in range(first, last):
        loop.tdd_override[k] = loop.tdd_override.get(k, loop.tdd_words[loop.input_index(k)]) & ~(1 << channel)


def bad_fields(ch):
    """One command of each opcode with a field out of range."""
    commands = [Command(Op.CAPTURE, ch, 0, control.CAP_LEN_MIN - 1, 0),
                Command(Op.ALIGN, ch, 0, 0),
                Command(Op.SOLVE, ch, 0, 2 | 20 << 8),
                Command(Op.LMS, ch, 0, 1 | (control.LMS_MU_MAX + 1) << 8, 1),
                Command(Op.COMMIT, ch, 0, 3)]
    assert not any(control.fields_ok(cmd) for cmd in commands)
    return commands


async def tdd_low_for(bench, loop, channel, cycles):
    """Holds TDD low from now on, and waits until no TDD-high sample is left on its way to the tap, so that
    a tdd_on trigger cannot start on one."""
    until = loop.cycle + cycles
    hold_tdd_low(loop, channel, loop.cycle, until)
    await bench.cycles(TDD_SETTLE)
    return until


class StateRun:
    """One channel of the loop taken to POLY, TABLE or TRACKING, where the commands of the coverage model are run."""

    def __init__(self, bench, loop, model, ch):
        self.bench = bench
        self.loop = loop
        self.model = model
        self.ch = ch
        self.chan = AdaptingChannel(bench, loop, model, ch)
        self.errors = []

    @property
    def state(self):
        return self.model.chan[self.ch].state

    async def conv_threshold(self, value):
        await self.bench.write_reg("CONV_THRESHOLD", control.f32_bits(value))
        self.model.conv_threshold = value

    def fit(self):
        if self.state in (State.IDLE, State.POLY):
            return control.solve(self.ch)
        return control.lms(self.ch, MU_EXP, SWEEPS)

    # REACHING A STATE

    async def reach(self, state, converged=True):
        """From IDLE: two kept polynomial rounds (one will do for POLY alone), then one table commit for TABLE
        and a second for TRACKING."""
        ch = self.ch
        await self.conv_threshold(CONV_LOOSE)
        if not converged:
            await expect(self.chan, control.capture(ch, CAPTURE_LEN), Status.OK)
            await expect(self.chan, control.align(ch, WIN), Status.OK)
            await expect(self.chan, control.solve(ch), Status.OK)
            await expect(self.chan, control.commit(ch), Status.OK)
            await expect(self.chan, control.verify(ch), Status.OK)
            assert self.state == State.POLY
            return
        await converge(self.chan, CAPTURE_LEN, WIN)
        if state == State.POLY:
            return
        await self.conv_threshold(CONV_NEVER)
        await self.table_round()
        if state == State.TRACKING:
            await self.conv_threshold(CONV_LOOSE)
            await self.table_round()
        assert self.state == state, f"ch{ch} reached {State(self.state).name}, not {state.name}"
        live = await self.bench.channel_status(ch)
        assert live["state"] == state, f"ch{ch} STATUS {live}"

    async def table_round(self):
        await expect(self.chan, control.lms(self.ch, MU_EXP, SWEEPS), Status.OK)
        await expect(self.chan, control.commit(self.ch), Status.OK)
        await expect(self.chan, control.verify(self.ch), Status.OK)
        await realign(self.chan, WIN)

    # COMMANDS THAT LEAVE THE STATE AS IT IS

    async def step(self, cmd, outcome=None, next_index=None):
        before = self.state
        record = await self.chan.step(cmd, outcome, next_index=next_index)
        self.bench.log.info(f"ch{self.ch} {State(before).name}: {Op(cmd.op).name} -> {Status(record.status).name}")
        return record

    async def refusals(self):
        ch = self.ch
        await self.step(control.status(ch))
        for cmd in bad_fields(ch):
            await self.step(cmd)
        await self.step(control.commit(ch))
        await self.step(control.verify(ch))
        if self.state != State.POLY:
            await self.step(control.solve(ch))

    async def unaligned(self):
        """A peak threshold that no capture passes: ALIGN and VERIFY end with ALIGN_RANGE."""
        ch = self.ch
        await self.bench.write_reg("ALIGN_MIN_PEAK", PEAK_UNREACHABLE)
        self.chan.min_peak = PEAK_UNREACHABLE
        await self.step(control.capture(ch, CAPTURE_LEN))
        await self.step(control.align(ch, WIN))
        await self.step(self.fit())
        await self.step(control.verify(ch))
        reset = control.GLOBAL["ALIGN_MIN_PEAK"].reset
        await self.bench.write_reg("ALIGN_MIN_PEAK", reset)
        self.chan.min_peak = reset

    async def timeouts(self):
        """TDD held low past WAIT_TIMEOUT: CAPTURE and VERIFY time out, and nothing is left to align or fit."""
        ch = self.ch
        low_until = await tdd_low_for(self.bench, self.loop, ch, 3 * WAIT_TIMEOUT + 4000)
        await self.step(control.capture(ch, CAPTURE_LEN, trig_tdd=True), Outcome(capture="timeout"))
        await self.step(control.align(ch, WIN))
        await self.step(self.fit())
        await self.step(control.verify(ch), Outcome(capture="timeout"))
        await wait_loop(self.bench, self.loop, low_until + 200)

    async def aborts(self):
        """TDD low for 60 cycles inside the capture window of CAPTURE and of VERIFY."""
        ch = self.ch
        for cmd in (control.capture(ch, CAPTURE_LEN, trig_tdd=True), control.verify(ch)):
            rise = await tdd_low_for(self.bench, self.loop, ch, 2000)
            hold_tdd_low(self.loop, ch, rise + 200, rise + 260)
            await self.step(cmd, Outcome(capture="abort"))
            await wait_loop(self.bench, self.loop, rise + 600)

    async def staged(self):
        """A candidate staged: LATE, TIMEOUT and OK commits, then a fit on the capture the commit made stale."""
        ch = self.ch
        await self.step(control.capture(ch, CAPTURE_LEN))
        await self.step(control.align(ch, WIN))
        await self.step(self.fit())
        if self.state == State.POLY:
            await self.step(control.lms(ch, MU_EXP, SWEEPS))
        past = (self.loop.cycle - 5000) & 0xFFFFFFFF
        await self.step(control.commit(ch, At.SAMPLE, past), next_index=self.loop.cycle)
        ahead = (self.loop.cycle + 8 * WAIT_TIMEOUT) & 0xFFFFFFFF
        await self.step(control.commit(ch, At.SAMPLE, ahead), Outcome(commit="timeout"), next_index=self.loop.cycle)
        await self.step(control.commit(ch))
        await self.step(self.fit())
        await self.step(control.verify(ch))
        if self.state == State.POLY:
            await realign(self.chan, WIN)
            await self.step(control.lms(ch, MU_EXP, SWEEPS))
            await self.step(control.solve(ch))

    async def check_live(self, label):
        self.errors += await status_errors(self.chan, label)
        self.errors += self.chan.errors
        self.chan.errors = []

    # TRIPS

    async def trip(self, kind):
        """The power limit trips while a command of the kind runs; the channel then refuses all but STATUS and CLEAR."""
        ch = self.ch
        bench = self.bench
        await bench.write_reg("PLIM_THRESHOLD", 1, ch)
        before = self.state
        # The limiter measures the gated output, so the trips fall into running captures, not into a
        # wait for TDD.
        if kind == "capture":
            cmd, outcome = control.capture(ch, CAPTURE_LEN), Outcome(capture="abort", fault=True)
        elif kind == "verify":
            cmd, outcome = control.verify(ch), Outcome(capture="abort", fault=True)
        elif kind == "commit":
            await self.step(control.capture(ch, CAPTURE_LEN))
            await self.step(control.align(ch, WIN))
            await self.step(self.fit())
            ahead = (self.loop.cycle + 8 * WAIT_TIMEOUT) & 0xFFFFFFFF
            cmd, outcome = control.commit(ch, At.SAMPLE, ahead), Outcome(commit="timeout", fault=True)
        elif kind == "align":
            # An aborted search leaves the buffer unaligned, which the model reads from an
            # ALIGN_RANGE outcome.
            await self.step(control.capture(ch, CAPTURE_LEN))
            cmd, outcome = control.align(ch, WIN), Outcome(align="range", fault=True)
        else:
            await realign(self.chan, WIN)
            cmd = self.fit()
            outcome = Outcome(fault=True, aligned=self.chan.aligned)
        await bench.push(cmd)
        await bench.cycles(TRIP_DELAY)
        await bench.write_reg("PLIM_CONFIG", PLIM_ENABLE, ch)
        record = (await bench.collect(1, 8 * WAIT_TIMEOUT, poll=8))[0]
        assert record.tag == cmd.tag, f"ch{ch} record {record} for {cmd}"
        expected = self.model.execute(cmd, outcome)
        if record.status != expected:
            self.errors.append(f"ch{ch} {State(before).name} {Op(cmd.op).name} with a trip: "
                               f"{Status(record.status).name}, model {Status(expected).name}")
        bench.log.info(f"ch{ch} {State(before).name}: {Op(cmd.op).name} with a trip -> {Status(record.status).name}")
        await bench.write_reg("PLIM_CONFIG", 0, ch)
        await bench.write_reg("PLIM_THRESHOLD", control.CHANNEL["PLIM_THRESHOLD"].reset, ch)

    async def in_fault(self):
        """Every command in FAULT; the field checks come first, so a bad field still gives BAD_COMMAND."""
        ch = self.ch
        for cmd in (control.capture(ch, CAPTURE_LEN), control.align(ch, WIN), control.solve(ch),
                    control.lms(ch, MU_EXP, SWEEPS), control.commit(ch), control.verify(ch), control.status(ch)):
            await self.step(cmd)
        for cmd in bad_fields(ch):
            await self.step(cmd)

    async def clear(self):
        record = await self.step(control.clear(self.ch))
        assert record.status == Status.OK and self.state == State.IDLE, f"ch{self.ch} CLEAR: {record}"


async def start(dut):
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    await bench.write_reg("WAIT_TIMEOUT", WAIT_TIMEOUT)
    await bench.write_reg("VERIFY_MARGIN", control.f32_bits(VERIFY_MARGIN))
    model = ControlModel(bench.channels, verify_margin=VERIFY_MARGIN, conv_threshold=CONV_LOOSE, nodes=bench.nodes)
    await wait_loop(bench, loop, 9000)
    return bench, loop, model


async def run_state(dut, state):
    """Refusals, alignment failures, timeouts, aborts and staged commits in the state on channel 0, then a
    trip during a capture, and every command in FAULT."""
    bench, loop, model = await start(dut)
    run = StateRun(bench, loop, model, 0)
    await run.reach(state)
    for part in (run.refusals, run.unaligned, run.timeouts, run.aborts, run.staged):
        await part()
        await run.check_live(f"{state.name} {part.__name__}")
        assert run.state == state, f"ch0 left {state.name} in {part.__name__}: {State(run.state).name}"
    await run.trip("capture")
    await run.in_fault()
    await run.check_live(f"{state.name} trip")
    await run.clear()
    loop.stop()
    assert not run.errors, "; ".join(run.errors)


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def poly_outcomes(dut):
    """Refusals, ALIGN_RANGE, TIMEOUT, CAPTURE_ABORT, LATE, STALE_CAPTURE and STATE in POLY, and a trip."""
    await run_state(dut, State.POLY)


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def table_outcomes(dut):
    """The same in TABLE, with LMS as the fit and SOLVE refused with STATE."""
    await run_state(dut, State.TABLE)


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def tracking_outcomes(dut):
    """The same in TRACKING."""
    await run_state(dut, State.TRACKING)


async def run_trips(dut, state, kinds):
    """Trips during commands of the given kinds, each on a channel taken to the state again after a CLEAR."""
    bench, loop, model = await start(dut)
    errors = []
    for number, kind in enumerate(kinds):
        run = StateRun(bench, loop, model, number % bench.channels)
        if run.state != State.IDLE:
            await run.clear()
        await run.reach(state, converged=state != State.POLY)
        await run.trip(kind)
        await run.check_live(f"{state.name} trip of {kind}")
        await run.clear()
        errors += run.errors
    loop.stop()
    assert not errors, "; ".join(errors)


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def poly_trips(dut):
    """Trips during ALIGN, SOLVE, a waiting COMMIT and VERIFY in POLY, one round after IDLE."""
    await run_trips(dut, State.POLY, ["align", "fit", "commit", "verify"])


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def table_trips_in_jobs(dut):
    """Trips during ALIGN and LMS in TABLE."""
    await run_trips(dut, State.TABLE, ["align", "fit"])


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def table_trips_in_waits(dut):
    """Trips during a waiting COMMIT and a VERIFY in TABLE."""
    await run_trips(dut, State.TABLE, ["commit", "verify"])


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def tracking_trips_in_jobs(dut):
    """Trips during ALIGN and LMS in TRACKING."""
    await run_trips(dut, State.TRACKING, ["align", "fit"])


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def tracking_trips_in_waits(dut):
    """Trips during a waiting COMMIT and a VERIFY in TRACKING."""
    await run_trips(dut, State.TRACKING, ["commit", "verify"])
