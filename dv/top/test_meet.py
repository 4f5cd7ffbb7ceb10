import cocotb
from cocotb.triggers import RisingEdge

from model import control
from model.build import LAT_TOTAL
from model.control import At, ControlModel, Outcome, Status
from model.prot import TRIP_DELAY
from tb_control import Bench
from tb_loop import LOOP_DELAY, as_int, configure_channels, qam_loop

LATENCY = LAT_TOTAL
STAGE_LEN = 512
IRQ_TIMEOUT = 300  # WAIT_TIMEOUT of the calibrated event
EVENT_WAIT = 1500  # push to the IRQ_STATUS read, beyond the switch settling and the timeout
PLIM_ENABLE = 1 << 8
SWAP_SLACK = 4
PLIM_AMPLITUDE = 8192


# HELPERS

class IrqTrace:
    """Level of irq at every rising edge, indexed by the bench cycle count."""

    def __init__(self, bench):
        self.bench = bench
        self.levels = {}
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.bench.dut.clk)
            self.levels[self.bench.cycle] = as_int(self.bench.dut.irq)

    def high_between(self, first, last):
        return [c for c in range(first, last) if self.levels.get(c, 0)]


def lane(word, channel):
    return word >> (32 * channel) & 0xFFFFFFFF


def input_word(loop, channel, cycle):
    """{q, i} that an identity channel puts on tx_out for the sample presented in a loop cycle."""
    row = loop.input_index(cycle)
    tdd = loop.tdd_override.get(cycle, loop.tdd_words[row]) >> channel & 1
    if not loop.source.valid[row, channel] or not tdd:
        return 0
    return lane(loop.words[row], channel)


def sign_extend_obs(word):
    i = word & 0x3FFF
    q = word >> 14 & 0x3FFF
    i |= 0xC000 if i & 0x2000 else 0
    q |= 0xC000 if q & 0x2000 else 0
    return q << 16 | i


def boundary_error(loop, channel, sample, label):
    """The first sample that leaves the identity channel changed must be the tagged one.

    A small sample can round to the same output on the new bank, so the first change may follow
    the tagged sample by up to SWAP_SLACK samples."""
    changed = pass_mismatches(loop, channel, sample - 400, sample + 100)
    if changed and sample <= changed[0] < sample + SWAP_SLACK:
        return None
    return f"ch{channel}: first changed output from loop cycle {changed[0] if changed else None}, {label} {sample}"


def pass_mismatches(loop, channel, first, last):
    """Loop cycles in [first, last) whose sample did not pass through the channel unchanged."""
    return [k for k in range(first, last)
            if lane(loop.tx_raw[k + LATENCY], channel) != input_word(loop, channel, k)]


async def wait_loop(bench, loop, cycle):
    while loop.cycle < cycle:
        await bench.cycles(1 if cycle - loop.cycle < 64 else 32)


async def stage(bench, model, channel, length=STAGE_LEN):
    """CAPTURE, ALIGN and SOLVE, leaving a polynomial candidate staged."""
    for cmd in (control.capture(channel, length), control.align(channel, 64), control.solve(channel)):
        record = await bench.run(cmd, 400000)
        outcome = Outcome(ep=await bench.ep(channel)) if cmd.op == control.Op.SOLVE else None
        expected = model.execute(cmd, outcome)
        assert record.status == expected == Status.OK, (
            f"ch{channel} {control.Op(cmd.op).name}: seen {Status(record.status).name}, model {expected.name}")


async def coef_words(bench, channel, offset, count):
    base = control.WIN_COEF + control.WIN_COEF_STRIDE * channel + offset
    return [await bench.read(base + 4 * w) for w in range(count)]


def identity_words(count):
    return [control.f32_bits(1.0)] + [0] * (count - 1)


async def start_loop(dut):
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    return bench, loop


# INTERRUPT EVENT AGAINST ITS W1C WRITE

async def timed_event(bench, trace, bit, delay):
    """Fill the completion FIFO to fifteen, push a CAPTURE that times out as the sixteenth record
    and write one to IRQ_STATUS bit delay cycles after the push.

    Returns the cycles from the push to the first high irq and to the write, the bit and irq after
    the event."""
    for _ in range(control.COMPL_DEPTH - 1):
        await bench.push(control.status(1))
    while (await bench.queue_status())[1] < control.COMPL_DEPTH - 1:
        await bench.cycles(4)
    await bench.write_reg("IRQ_STATUS", 0xF)
    await bench.cycles(2)
    blocker = await bench.push(control.capture(0, 64, trig_tdd=True))
    pushed = bench.cycle
    await bench.cycles(delay)
    await bench.write(control.GLOBAL["IRQ_STATUS"].offset, 1 << bit)
    written = bench.cycle
    await bench.cycles(max(20, pushed + EVENT_WAIT - bench.cycle))
    status = await bench.read_reg("IRQ_STATUS") >> bit & 1
    level = as_int(bench.dut.irq)
    high = trace.high_between(pushed, bench.cycle)
    records = await bench.collect(control.COMPL_DEPTH, timeout_cycles=2000, poll=4)
    assert records[-1].tag == blocker.tag and records[-1].status == Status.TIMEOUT, f"last record {records[-1]}"
    await bench.write_reg("IRQ_STATUS", 0xF)
    return high[0] - pushed if high else None, written - pushed, status, level


@cocotb.test(timeout_time=60, timeout_unit="ms")
@cocotb.parametrize(bit=[control.IRQ_COMPLETION, control.IRQ_COMPL_FULL])
async def test_irq_event_meets_w1c(dut, bit):
    """The sixteenth record sets both bits; the W1C of one bit is swept across its event."""
    bench = Bench(dut)
    await bench.start()
    dut.tdd_tx_on.value = 0
    trace = IrqTrace(bench)
    await bench.write_reg("WAIT_TIMEOUT", IRQ_TIMEOUT)
    await bench.write_reg("IRQ_ENABLE", 1 << bit)

    # Calibration with the write long after the event; the first run may also move the switch
    rises = []
    for _ in range(3):
        rise, _, status, _ = await timed_event(bench, trace, bit, EVENT_WAIT - 100)
        assert rise is not None, "irq never rose for a record that filled the FIFO"
        rises.append(rise)
        assert status == 0, f"IRQ_STATUS bit {bit} set after a W1C that followed the event"
    assert rises[1] == rises[2], f"irq rose {rises} cycles after the push in equal runs"

    # Sweep the write over the event in steps of one cycle
    outcomes = {}
    errors = []
    for delay in range(max(0, rises[-1] - 12), rises[-1] + 4):
        rise, written, status, level = await timed_event(bench, trace, bit, delay)
        outcomes[delay] = (status, written, rise)
        if rise is None:
            errors.append(f"W1C {written} cycles after the push: the event never showed on irq")
        if status != level:
            errors.append(f"W1C {written} cycles after the push: IRQ_STATUS bit {status} with irq {level}")
    bench.log.info("delay: (bit, write, first irq) in cycles after the push %s", outcomes)
    kept = [d for d, o in outcomes.items() if o[0]]
    cleared = [d for d, o in outcomes.items() if not o[0]]
    assert kept and cleared, f"the sweep did not cross the event: {outcomes}"
    assert max(kept) < min(cleared), f"bit kept after a later write than one that cleared it: {outcomes}"
    assert not errors, "; ".join(errors)


# SLOTS THAT FINISH IN ONE CYCLE

@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_slots_finish_together(dut):
    """COMMIT of every channel on the same sample index, pushed out of channel order."""
    bench, loop = await start_loop(dut)
    model = ControlModel(bench.channels)
    n = bench.channels
    for ch in range(n):
        await stage(bench, model, ch)

    # Every input sample is valid, so the sample index equals the loop cycle
    target = loop.cycle + 2500
    order = sorted(range(n), key=lambda c: (c % 2 == 0, -c))
    pushed = [await bench.push(control.commit(ch, At.SAMPLE, target)) for ch in order]
    records = await bench.collect(n, timeout_cycles=20000, poll=8)
    await wait_loop(bench, loop, target + LATENCY + 200)
    loop.stop()

    errors = []
    for record in records:
        if record.status != Status.OK:
            errors.append(f"{record}")
    if [r.channel for r in records] != list(range(n)):
        errors.append(f"records in channel order {[r.channel for r in records]}, pushed {order}")
    for ch in range(n):
        error = boundary_error(loop, ch, target, "commit at")
        if error:
            errors.append(error)
    assert not errors, "; ".join(errors) + f" (pushed tags {[c.tag for c in pushed]})"


# CLEAR BEHIND AN ARMED COMMIT

@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_clear_behind_armed_commit(dut):
    """CLEAR waits for a next_tdd COMMIT of its channel, which first times out and then lands."""
    bench, loop = await start_loop(dut)
    model = ControlModel(bench.channels)
    ch = 1 % bench.channels
    count = 2 * bench.order * bench.depth
    await bench.write_reg("WAIT_TIMEOUT", 6000)
    errors = []

    # TDD stays high, so the arm times out
    await stage(bench, model, ch)
    commit = await bench.push(control.commit(ch, At.NEXT_TDD))
    clear = await bench.push(control.clear(ch))
    await bench.cycles(2000)
    live = await bench.channel_status(ch)
    queued, done, _ = await bench.queue_status()
    if not (live["armed"] and live["poly_staged"]) or (queued, done) != (1, 0):
        errors.append(f"2000 cycles after the arm: {live}, queue {queued}, records {done}")
    records = await bench.collect(2, timeout_cycles=20000)
    expected = [(commit.tag, model.execute(commit, Outcome(commit="timeout"))), (clear.tag, model.execute(clear))]
    if [(r.tag, r.status) for r in records] != expected:
        errors.append(f"timeout case: records {[str(r) for r in records]}, expected COMMIT TIMEOUT then CLEAR OK")
    live = await bench.channel_status(ch)
    if live["state"] != control.State.IDLE or live["poly_staged"] or live["armed"] or live["round"]:
        errors.append(f"after CLEAR behind a timed-out COMMIT: {live}")

    # A TDD edge arrives while CLEAR waits, so the commit lands first
    await stage(bench, model, ch)
    commit = await bench.push(control.commit(ch, At.NEXT_TDD))
    clear = await bench.push(control.clear(ch))
    edge = loop.cycle + 1500
    for k in range(edge - 40, edge):
        loop.tdd_override[k] = loop.tdd_words[loop.input_index(k)] & ~(1 << ch)
    records = await bench.collect(2, timeout_cycles=20000)
    expected = [(commit.tag, model.execute(commit)), (clear.tag, model.execute(clear))]
    if [(r.tag, r.status) for r in records] != expected:
        errors.append(f"edge case: records {[str(r) for r in records]}, expected COMMIT OK then CLEAR OK")
    done_at = loop.cycle
    live = await bench.channel_status(ch)
    if live["state"] != control.State.IDLE or live["round"] or live["poly_staged"]:
        errors.append(f"after CLEAR behind a landed COMMIT: {live}")
    for offset in (control.COEF_POLY_ACTIVE, control.COEF_POLY_SHADOW):
        words = await coef_words(bench, ch, offset, count)
        if words != identity_words(count):
            errors.append(f"coefficient copy {offset:#x} after CLEAR is not identity: {words[:4]}")
    await wait_loop(bench, loop, done_at + 2 * LATENCY + 600)
    loop.stop()

    error = boundary_error(loop, ch, edge, "TDD rose at")
    if error:
        errors.append(error)
    late = pass_mismatches(loop, ch, done_at + LATENCY, done_at + LATENCY + 600)
    if late:
        errors.append(f"{len(late)} samples after CLEAR did not pass through, first at loop cycle {late[0]}")
    assert not errors, "; ".join(errors)


# TRIP WHILE A COMMIT TAG IS IN FLIGHT

@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_trip_with_tag_in_flight(dut):
    """The limiter trips 30 samples after the tagged sample entered: the swap completes, COMMIT OK."""
    bench, loop = await start_loop(dut)
    model = ControlModel(bench.channels)
    ch = 2 % bench.channels
    count = 2 * bench.order * bench.depth
    await stage(bench, model, ch)
    candidate = await coef_words(bench, ch, control.COEF_POLY_SHADOW, count)
    await bench.write_reg("PLIM_THRESHOLD", 1, ch)

    target = loop.cycle + 2000
    commit = await bench.push(control.commit(ch, At.SAMPLE, target))
    await wait_loop(bench, loop, target + 30)
    await bench.write_reg("PLIM_CONFIG", PLIM_ENABLE, ch)
    tripped_at = loop.cycle
    record = (await bench.collect(1, timeout_cycles=20000, poll=8))[0]
    await wait_loop(bench, loop, target + LATENCY + 10)

    errors = []
    expected = model.execute(commit, Outcome(fault=True))
    if record.tag != commit.tag or record.status != expected:
        errors.append(f"COMMIT with a trip behind its tag: {record}, expected {expected.name}")
    live = await bench.channel_status(ch)
    modelled = control.decode_status(model.chan[ch].status_word(model.buffer))
    if live != modelled:
        errors.append(f"STATUS {live}, model {modelled}")
    active = await coef_words(bench, ch, control.COEF_POLY_ACTIVE, count)
    if active != candidate:
        errors.append("active polynomial after the swap is not the staged candidate")

    # The output was gated off before the tagged sample reached the gain table
    quiet = [k for k in range(tripped_at + 40, target + LATENCY + 1) if lane(loop.tx_raw[k], ch)]
    if quiet:
        errors.append(f"tx_out not zero at loop cycles {quiet[:4]}..., so the trip did not precede the swap")
    loop.stop()
    assert not errors, "; ".join(errors)


# TRIP IN THE CYCLE OF A CLEAR

def drive_constant(dut, channels, amplitude):
    word = 0
    for c in range(channels):
        word |= (amplitude & 0xFFFF) << (32 * c)
    dut.s_axis_tx_tdata.value = word


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_trip_in_clear_cycle(dut):
    """A tripped channel whose limiter window is still above the threshold, cleared at every phase of
    a 16-sample block.

    A comparison is made at the end of every block, so one of sixteen consecutive CLEAR cycles
    meets one and must leave the channel in FAULT. A trip still on its way to plim_trip may also
    win, so up to TRIP_DELAY + 1 of them can. The input is zero by then, so a CLEAR that wins
    leaves the channel IDLE for good."""
    bench = Bench(dut)
    await bench.start()
    n = bench.channels
    ch = 1 % n
    dut.s_axis_tx_tvalid.value = (1 << n) - 1
    dut.tdd_tx_on.value = (1 << n) - 1
    block_log2 = 4
    await bench.write_reg("PLIM_THRESHOLD", PLIM_AMPLITUDE ** 2 // 8, ch)
    await bench.write_reg("PLIM_CONFIG", block_log2, ch)

    outcomes = []
    errors = []
    for offset in range(1 << block_log2):
        # Clean start: limiter off, loud input, CLEAR restarts the blocks
        await bench.write_reg("PLIM_CONFIG", block_log2, ch)
        drive_constant(dut, n, PLIM_AMPLITUDE)
        await bench.cycles(LATENCY + 300)
        await bench.push(control.clear(ch))
        origin = bench.cycle
        await bench.cycles(origin + 600 - bench.cycle)

        # Trip, silence the input, then CLEAR while the window still holds the loud blocks
        await bench.write_reg("PLIM_CONFIG", PLIM_ENABLE | block_log2, ch)
        drive_constant(dut, n, 0)
        await bench.cycles(origin + 700 - bench.cycle)
        tripped = await bench.channel_status(ch)
        if tripped["state"] != control.State.FAULT:
            errors.append(f"offset {offset}: no trip before the CLEAR, STATUS {tripped}")
        await bench.cycles(origin + 800 + offset - bench.cycle)
        await bench.push(control.clear(ch))
        await bench.cycles(300)
        live = await bench.channel_status(ch)
        records = await bench.collect(2, timeout_cycles=2000, poll=4)
        if [r.status for r in records] != [Status.OK, Status.OK]:
            errors.append(f"offset {offset}: records {[str(r) for r in records]}")
        outcomes.append(live["state"])
        if live["state"] not in (control.State.IDLE, control.State.FAULT) or live["fault"] != (
                live["state"] == control.State.FAULT):
            errors.append(f"offset {offset}: STATUS {live}")
    bench.log.info(f"state after the CLEAR at each offset: {outcomes}")
    faults = [k for k, state in enumerate(outcomes) if state == control.State.FAULT]
    if not 1 <= len(faults) <= TRIP_DELAY + 1:
        errors.append(f"CLEAR left FAULT at offsets {faults} of 16, expected the block end and at most "
                      f"the {TRIP_DELAY} cycles before it")
    assert not errors, "; ".join(errors)


# WINDOWS WITH A LEASE AND NO JOB

@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_window_access_with_lease(dut):
    """After CAPTURE and after ALIGN the lease stays and every window reads normally."""
    bench, loop = await start_loop(dut)
    model = ControlModel(bench.channels)
    ch = 3 % bench.channels
    length = 256
    width = length + control.CAP_MARGIN
    count = 2 * bench.order * bench.depth
    errors = []

    first = loop.cycle
    for cmd in (control.capture(ch, length), control.align(ch, 64)):
        await bench.expect(cmd, model.execute(cmd), 100000)
        live = await bench.channel_status(ch)
        if not live["lease"]:
            errors.append(f"no lease after {control.Op(cmd.op).name}: {live}")
        ref = [await bench.read(control.WIN_REF + 4 * a) for a in range(width)]
        obs = [await bench.read(control.WIN_OBS + 4 * a) for a in range(width)]
        coef = await coef_words(bench, ch, control.COEF_POLY_ACTIVE, count)
        shadow = await coef_words(bench, ch, control.COEF_POLY_SHADOW, count)
        label = control.Op(cmd.op).name
        if coef != identity_words(count) or shadow != identity_words(count):
            errors.append(f"after {label}: coefficient window not identity")
        start = next((c for c in range(first, loop.cycle - width)
                      if all(loop.reference_tap(ch, c + a) == ref[a] for a in range(16))), None)
        if start is None:
            errors.append(f"after {label}: reference memory matches no run of the reference tap")
            continue
        bad = [a for a in range(width) if ref[a] != loop.reference_tap(ch, start + a)]
        for a in range(width):
            valid, tdest, data = loop.obs_sent[start + a + LOOP_DELAY]
            if not valid or tdest != ch or obs[a] != sign_extend_obs(data):
                bad.append(a)
        if bad:
            errors.append(f"after {label}: {len(bad)} words wrong or empty, first at {bad[0]}")
    loop.stop()
    assert not errors, "; ".join(errors)


# COMPLETION FIFO FULL

@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_full_fifo_finish_order(dut):
    """Slots that finish while the FIFO is full write their records in the order they finished."""
    bench = Bench(dut)
    await bench.start()
    dut.tdd_tx_on.value = 0
    n = bench.channels
    await bench.write_reg("WAIT_TIMEOUT", 3000)

    first = [await bench.push(control.status(0)) for _ in range(control.COMPL_DEPTH)]
    while (await bench.queue_status())[1] < control.COMPL_DEPTH:
        await bench.cycles(4)

    # Finish order: STATUS of the highest channel, then the others downwards, CAPTURE of 0 last
    slow = await bench.push(control.capture(0, 64, trig_tdd=True))
    fast = []
    for ch in range(n - 1, 0, -1):
        fast.append(await bench.push(control.status(ch)))
        await bench.cycles(500)
    behind = await bench.push(control.status(n - 1))
    await bench.cycles(4000)
    queued, done, _ = await bench.queue_status()
    assert (queued, done) == (1, control.COMPL_DEPTH), f"queue {queued} (STATUS behind a held slot), records {done}"

    popped = [await bench.pop() for _ in range(control.COMPL_DEPTH)]
    assert [r.tag for r in popped] == [c.tag for c in first], "first sixteen records out of order"
    rest = await bench.collect(n + 1, timeout_cycles=5000, poll=4)
    expected = [(c.tag, Status.OK) for c in fast] + [(slow.tag, Status.TIMEOUT), (behind.tag, Status.OK)]
    seen = [(r.tag, r.status) for r in rest]
    assert seen == expected, (f"records {[str(r) for r in rest]}, expected channels "
                              f"{[c.channel for c in fast]}, 0 (TIMEOUT), {n - 1}")
    assert await bench.pop() is None
