import cocotb

from model import control
from model.control import ControlModel, Outcome, Status
from tb_control import Bench
from tb_loop import LOOP_DELAY, configure_channels, qam_loop

ROUND_BUDGET = 60000
POLL = 16
PLIM_ENABLE = 1 << 8
PLIM_THRESHOLD_OFF = 0xFFFFFFFF

# Trip points, in cycles after the push of the tripped command
SOLVE_TRIP_DELAYS = (2000, 3517, 5203)
ALIGN_TRIP_DELAYS = (700, 2411, 4180)
VERIFY_TRIP_FRACTIONS = (0.3, 0.7)  # of the part of VERIFY after its capture and alignment
SWEEP_POINTS = 20
SWEEP_PARTS = 2
SWEEP_LEN = 64
SWEEP_WIN = 8


def sign_extend_obs(word):
    i = word & 0x3FFF
    q = word >> 14 & 0x3FFF
    i |= 0xC000 if i & 0x2000 else 0
    q |= 0xC000 if q & 0x2000 else 0
    return q << 16 | i


class Recovery:
    """One closed loop, the control model and the commands of every channel, with completion times."""

    def __init__(self, bench, loop):
        self.bench = bench
        self.loop = loop
        self.model = ControlModel(bench.channels)
        self.seen = {}

    async def push(self, *commands):
        for cmd in commands:
            await self.bench.push(cmd)
        return commands

    async def wait(self, commands, timeout_cycles=400000, poll=POLL):
        """Pop records until every command has one; returns {tag: (record, cycle popped)}."""
        bench = self.bench
        tags = {cmd.tag for cmd in commands}
        start = bench.cycle
        while not tags <= self.seen.keys():
            record = await bench.pop()
            if record is not None:
                assert record.tag not in self.seen, f"second record for tag {record.tag}: {record}"
                self.seen[record.tag] = (record, bench.cycle)
                continue
            if bench.cycle - start > timeout_cycles:
                missing = [f"{control.Op(c.op).name} ch{c.channel}" for c in commands if c.tag not in self.seen]
                raise AssertionError(f"no completion within {timeout_cycles} cycles for {', '.join(missing)}")
            await bench.cycles(poll)
        return {cmd.tag: self.seen.pop(cmd.tag) for cmd in commands}

    async def check(self, cmd, record, outcome=None, errors=None):
        """Compare a record with the model; EP outcomes are read from the channel's EP register."""
        outcome = outcome or Outcome()
        if cmd.op in (control.Op.SOLVE, control.Op.VERIFY) and not outcome.fault:
            outcome.ep = await self.bench.ep(cmd.channel)
        expected = self.model.execute(cmd, outcome)
        text = f"{control.Op(cmd.op).name} ch{cmd.channel}: seen {Status(record.status).name}, expected {expected.name}"
        assert record.tag == cmd.tag and record.op == cmd.op, f"record {record} for {cmd}"
        if record.status != expected:
            if errors is None:
                raise AssertionError(text)
            errors.append(text)
        return record.status

    async def run(self, cmd, timeout_cycles=400000):
        """One command on its own; returns the cycles from push to record."""
        await self.bench.push(cmd)
        start = self.bench.cycle
        record, cycle = (await self.wait([cmd], timeout_cycles, poll=4))[cmd.tag]
        await self.check(cmd, record)
        return cycle - start

    async def round(self, ch, length, win=64, steps=4):
        """The first steps of CAPTURE, ALIGN, SOLVE and COMMIT of one channel, each as the model says."""
        commands = [control.capture(ch, length), control.align(ch, win), control.solve(ch), control.commit(ch)]
        return [await self.run(cmd) for cmd in commands[:steps]]

    # POWER LIMIT

    async def trip(self, ch):
        await self.bench.write_reg("PLIM_THRESHOLD", 1, ch)
        await self.bench.write_reg("PLIM_CONFIG", PLIM_ENABLE, ch)

    async def recover(self, ch):
        """Disable the limiter, then CLEAR, which must leave FAULT."""
        bench = self.bench
        await bench.write_reg("PLIM_CONFIG", 0, ch)
        await bench.write_reg("PLIM_THRESHOLD", PLIM_THRESHOLD_OFF, ch)
        await self.run(control.clear(ch), 20000)
        live = await bench.channel_status(ch)
        assert live["state"] == control.State.IDLE and live["fault"] == 0, f"ch{ch} after CLEAR: {live}"

    async def fault_status(self, ch, errors):
        live = await self.bench.channel_status(ch)
        if live["state"] != control.State.FAULT or not live["fault"] or live["lease"] or live["poly_staged"]:
            errors.append(f"ch{ch} after the trip: {live}")
        irq = await self.bench.read_reg("IRQ_STATUS")
        if not irq >> control.IRQ_FAULT & 1:
            errors.append(f"IRQ_STATUS {irq:#x} without the fault bit")
        await self.bench.write_reg("IRQ_STATUS", 1 << control.IRQ_FAULT)

    # CAPTURE MEMORIES

    async def check_window(self, ch, length, first_cycle, errors):
        """Both capture memories hold a run of the channel's reference tap and its observation."""
        bench, loop = self.bench, self.loop
        width = length + control.CAP_MARGIN
        ref = [await bench.read(control.WIN_REF + 4 * a) for a in range(width)]
        obs = [await bench.read(control.WIN_OBS + 4 * a) for a in range(width)]
        start = None
        for c0 in range(first_cycle, loop.cycle - width):
            if all(loop.reference_tap(ch, c0 + a) == ref[a] for a in range(16)):
                start = c0
                break
        if start is None:
            errors.append(f"ch{ch}: reference memory matches no run of the channel's reference tap")
            return
        bad_ref = [a for a in range(width) if ref[a] != loop.reference_tap(ch, start + a)]
        bad_obs = []
        for a in range(width):
            valid, tdest, data = loop.obs_sent[start + a + LOOP_DELAY]
            if not valid or tdest != ch or obs[a] != sign_extend_obs(data):
                bad_obs.append(a)
        if bad_ref:
            errors.append(f"ch{ch}: {len(bad_ref)} of {width} reference words differ, first at {bad_ref[0]}")
        if bad_obs:
            errors.append(f"ch{ch}: {len(bad_obs)} of {width} observation words differ, first at {bad_obs[0]}")


async def start_loop(dut):
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    return Recovery(bench, loop)


async def trip_and_hand_over(rec, victim, job, other, length, delay, errors, win=64):
    """Push job on victim with CAPTURE, ALIGN and SOLVE of other queued behind it, trip victim delay
    cycles after the push, and check the outcome; returns the cycles from the FAULT to SOLVE done."""
    bench = rec.bench
    capture = control.capture(other, length)
    align = control.align(other, win)
    solve = control.solve(other)
    await rec.push(job)
    pushed_at = bench.cycle
    first = rec.loop.cycle
    await rec.push(capture, align, solve)
    await bench.cycles(max(0, delay - (bench.cycle - pushed_at)))
    tripped_at = bench.cycle - pushed_at
    await rec.trip(victim)
    seen = await rec.wait([job, capture, align, solve])
    label = f"trip {tripped_at} cycles into {control.Op(job.op).name} ch{victim}"
    found = []

    status = await rec.check(job, seen[job.tag][0], Outcome(fault=True), found)
    await rec.fault_status(victim, found)
    for cmd in (capture, align, solve):
        await rec.check(cmd, seen[cmd.tag][0], errors=found)
    budget = seen[solve.tag][1] - seen[job.tag][1]
    if status == Status.FAULT and budget >= ROUND_BUDGET:
        found.append(f"ch{other} CAPTURE to SOLVE done took {budget} cycles, budget {ROUND_BUDGET}")
    await rec.check_window(other, length, first, found)
    bench.log.info(f"{label}: {Status(status).name}, ch{other} round in {budget} cycles")
    errors.extend(f"{label}: {e}" for e in found)
    await rec.recover(victim)
    return budget


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def test_trip_during_solve(dut):
    """A trip at three points of a SOLVE of channel 0 hands the buffer to the CAPTURE of channel 1."""
    rec = await start_loop(dut)
    victim, other = 0, 1 % rec.bench.channels
    errors = []
    for delay in SOLVE_TRIP_DELAYS:
        await rec.round(victim, 1024, steps=2)
        await trip_and_hand_over(rec, victim, control.solve(victim), other, 1024, delay, errors)
    durations = await rec.round(victim, 1024)
    live = await rec.bench.channel_status(victim)
    assert live["state"] == control.State.POLY and live["round"] == 1, f"ch{victim} after a full round: {live}"
    rec.bench.log.info(f"ch{victim} round after CLEAR: {durations} cycles")
    assert not errors, "; ".join(errors)
    rec.loop.stop()


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def test_trip_during_verify(dut):
    """A trip while VERIFY of channel 0 measures EP, with channel 1 waiting for the buffer."""
    rec = await start_loop(dut)
    bench = rec.bench
    victim, other = 0, 1 % bench.channels
    errors = []
    for fraction in VERIFY_TRIP_FRACTIONS:
        durations = await rec.round(victim, 1024)
        verify_cycles = await rec.run(control.verify(victim))

        # The capture and alignment of the round bound the part of VERIFY before its EP measurement
        measure_start = durations[0] + durations[1]
        assert verify_cycles > measure_start + 100, (
            f"VERIFY took {verify_cycles} cycles, its capture and alignment alone {measure_start}")
        delay = measure_start + int(fraction * (verify_cycles - measure_start))
        bench.log.info(f"VERIFY {verify_cycles} cycles, EP measured after cycle {measure_start}, trip at {delay}")
        await trip_and_hand_over(rec, victim, control.verify(victim), other, 1024, delay, errors)
    durations = await rec.round(victim, 1024)
    live = await bench.channel_status(victim)
    assert live["state"] == control.State.POLY and live["round"] == 1, f"ch{victim} after a full round: {live}"
    assert not errors, "; ".join(errors)
    rec.loop.stop()


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def test_trip_during_align(dut):
    """A trip at three points of an ALIGN of channel 0, with channel 1 waiting for the buffer."""
    rec = await start_loop(dut)
    victim, other = 0, 1 % rec.bench.channels
    errors = []
    for delay in ALIGN_TRIP_DELAYS:
        await rec.round(victim, 1024, steps=1)
        await trip_and_hand_over(rec, victim, control.align(victim, 64), other, 1024, delay, errors)
    await rec.round(victim, 1024)
    live = await rec.bench.channel_status(victim)
    assert live["state"] == control.State.POLY and live["round"] == 1, f"ch{victim} after a full round: {live}"
    assert not errors, "; ".join(errors)
    rec.loop.stop()


@cocotb.test(timeout_time=900, timeout_unit="ms")
@cocotb.parametrize(part=range(SWEEP_PARTS))
async def test_trip_sweep_over_solve(dut, part):
    """Trips spread over a whole SOLVE, each followed by a SOLVE of the next channel that must complete.

    The step is not a multiple of the pass length, so the trip falls at a different phase of a pass
    each time, also on the cycles where a pass is accepted or returns. The parts take every
    SWEEP_PARTS-th point of the sweep, so that each part spans the whole SOLVE."""
    rec = await start_loop(dut)
    bench = rec.bench
    channels = bench.channels
    await bench.write_reg("ALIGN_CORR_LEN", SWEEP_LEN)

    # Length of an undisturbed SOLVE of this capture length
    solve_cycles = (await rec.round(channels - 1, SWEEP_LEN, SWEEP_WIN, steps=3))[2]
    last = solve_cycles - 300
    delays = [100 + point * (last - 100) // (SWEEP_POINTS - 1) for point in range(SWEEP_POINTS)]
    delays = delays[part::SWEEP_PARTS]
    bench.log.info(f"SOLVE of {SWEEP_LEN} samples: {solve_cycles} cycles, trips at {delays}")

    errors = []
    for point, delay in enumerate(delays):
        victim = point % channels
        other = (point + 1) % channels
        await rec.round(victim, SWEEP_LEN, SWEEP_WIN, steps=2)
        await trip_and_hand_over(rec, victim, control.solve(victim), other, SWEEP_LEN, delay, errors, SWEEP_WIN)
    assert not errors, "; ".join(errors)
    rec.loop.stop()
