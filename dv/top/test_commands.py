import cocotb

from model import control
from model.control import At, Command, ControlModel, Op, Outcome, Status
from tb_control import Bench, check_records
from tb_loop import configure_channels, qam_loop


async def run_batch(bench, model, commands, outcomes=None, timeout_cycles=100000):
    """Push commands (at most twelve), collect their records and check them against the model."""
    outcomes = outcomes or {}
    pushed = []
    for cmd in commands:
        pushed.append(await bench.push(cmd))
    expected = {cmd.tag: model.execute(cmd, outcomes.get(id(cmd))) for cmd in pushed}
    records = await bench.collect(len(pushed), timeout_cycles)
    check_records(records, pushed, expected)
    return records


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_dispatch_errors(dut):
    """BAD_COMMAND, BAD_CHANNEL, STATE, NOT_CONVERGED, NO_CAPTURE and NOTHING_STAGED on an idle block."""
    bench = Bench(dut)
    await bench.start()
    model = ControlModel(bench.channels)
    n = bench.channels

    bad = [Command(op, 0) for op in (0, 9, 10, 11, 12, 13, 14, 15)]
    bad += [control.capture(1, length) for length in (0, 63, 3961, 8191)]
    bad += [control.align(2, win) for win in (0, 65, 127)]
    bad += [control.solve(3 % n, stage=stage) for stage in (1, 2, 3)]
    bad += [control.solve(0, lambda_exp=0)]
    bad += [control.lms(1, stage=0), control.lms(1, mu_exp=0), control.lms(1, mu_exp=32), control.lms(1, sweeps=0)]
    bad += [control.commit(2, at=3)]
    channel = [Command(Op.STATUS, ch) for ch in range(n, 16)] + [control.capture(n, 1024), control.align(15, 64)]
    channel += [Command(0, 15), control.solve(n + 1, stage=2)]
    idle = [control.verify(0), control.lms(1 % n), control.align(2 % n, 64), control.solve(3 % n),
            control.commit(0), control.commit(1 % n, At.SAMPLE, 100), control.commit(2 % n, At.NEXT_TDD),
            control.status(3 % n), control.clear(0), control.status(0)]
    everything = bad + channel + idle
    for first in range(0, len(everything), 12):
        await run_batch(bench, model, everything[first:first + 12])

    for ch in range(n):
        word = await bench.read_reg("SNAP_STATUS", ch)
        expected = model.chan[ch].snap_status
        assert word == expected, f"ch{ch} SNAP_STATUS {word:#x}, expected {expected:#x}"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_queue_overflow(dut):
    bench = Bench(dut)
    await bench.start()
    await bench.write_reg("WAIT_TIMEOUT", 30000)
    await bench.write_reg("IRQ_ENABLE", 1 << control.IRQ_OVERFLOW)
    dut.tdd_tx_on.value = 0

    # The capture holds slot 0 until its trigger times out, so the commands behind it stay queued
    blocker = await bench.push(control.capture(0, 256, trig_tdd=True))
    await bench.cycles(20)
    queued = [await bench.push(control.status(0)) for _ in range(control.QUEUE_DEPTH)]
    count, records, overflow = await bench.queue_status()
    assert (count, overflow) == (control.QUEUE_DEPTH, 0), f"queue {count}, overflow {overflow} after 16 pushes"
    assert int(dut.irq.value) == 0

    dropped = await bench.push(control.status(0), error=True)
    count, records, overflow = await bench.queue_status()
    assert count == control.QUEUE_DEPTH and overflow == 1, f"after overflow: queue {count}, sticky {overflow}"
    assert (await bench.read_reg("IRQ_STATUS")) >> control.IRQ_OVERFLOW & 1
    assert int(dut.irq.value) == 1

    # Sticky flag and interrupt clear by W1C
    await bench.write(control.GLOBAL["QUEUE_STATUS"].offset, 1 << 16)
    assert (await bench.queue_status())[2] == 0
    await bench.write_reg("IRQ_STATUS", 1 << control.IRQ_OVERFLOW)
    await bench.cycles(2)
    assert int(dut.irq.value) == 0

    records = await bench.collect(control.QUEUE_DEPTH + 1, timeout_cycles=60000)
    model = ControlModel(bench.channels)
    expected = {blocker.tag: model.execute(blocker, Outcome(capture="timeout"))}
    expected.update({cmd.tag: Status.OK for cmd in queued})
    check_records(records, [blocker] + queued, expected)
    assert all(r.tag != dropped.tag for r in records)
    await bench.cycles(200)
    assert await bench.pop() is None, "a record beyond one per command"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_completion_fifo_full(dut):
    bench = Bench(dut)
    await bench.start()
    n = bench.channels
    await bench.write_reg("IRQ_ENABLE", 1 << control.IRQ_COMPL_FULL)

    first = [await bench.push(control.status(0)) for _ in range(control.COMPL_DEPTH)]
    await bench.cycles(100)
    count, records, _ = await bench.queue_status()
    assert (count, records) == (0, control.COMPL_DEPTH), f"queue {count}, records {records}"
    assert (await bench.read_reg("IRQ_STATUS")) >> control.IRQ_COMPL_FULL & 1
    assert int(dut.irq.value) == 1

    # Slots finish and hold their results; later commands of those channels stay queued
    held = [await bench.push(control.status(ch)) for ch in range(n)]
    waiting = [await bench.push(control.clear(ch)) for ch in range(n)]
    await bench.cycles(100)
    count, records, _ = await bench.queue_status()
    assert count == n and records == control.COMPL_DEPTH, f"queue {count} (expected {n}), records {records}"

    popped = [await bench.pop() for _ in range(control.COMPL_DEPTH)]
    assert [r.tag for r in popped] == [c.tag for c in first], "first sixteen records out of order"
    rest = await bench.collect(2 * n, timeout_cycles=20000)
    held_tags = [r.tag for r in rest[:n]]
    assert held_tags == [c.tag for c in held], f"held records {held_tags}, expected slot order {[c.tag for c in held]}"
    all_pushed = first + held + waiting
    check_records(popped + rest, all_pushed, {c.tag: Status.OK for c in all_pushed})
    assert await bench.pop() is None


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_busy_channel_does_not_block(dut):
    """A capture waiting for its trigger on one channel; the others run and time out in order."""
    bench = Bench(dut)
    await bench.start()
    n = bench.channels
    loop = qam_loop(bench)
    loop.source.tdd[:, 0] = 0
    loop.tdd_words = [word & ~1 for word in loop.tdd_words]
    loop.start()
    await configure_channels(bench)
    await bench.write_reg("WAIT_TIMEOUT", 6000)
    model = ControlModel(n)

    blocker = control.capture(0, 256, trig_tdd=True)
    commands = [blocker, control.status(0)]
    for ch in range(1, n):
        commands += [control.status(ch), control.align(ch, 64), control.commit(ch), control.clear(ch)]
    commands += [control.verify(0)]
    pushed = [await bench.push(cmd) for cmd in commands[:12]]
    expected = {cmd.tag: model.execute(cmd, Outcome(capture="timeout") if cmd is blocker else None)
                for cmd in pushed}

    start = bench.cycle
    records = await bench.collect(len(pushed), timeout_cycles=40000)
    check_records(records, pushed, expected)
    blocker_position = [r.tag for r in records].index(blocker.tag)
    others = [r for r in records if r.channel != 0]
    assert blocker_position >= len(others), "other channels waited behind the busy channel"
    assert bench.cycle - start >= 6000, "TIMEOUT before WAIT_TIMEOUT cycles"
    loop.stop()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_capture_states(dut):
    """NOT_ALIGNED, STATUS snapshots with a valid capture, and CLEAR."""
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    model = ControlModel(bench.channels)

    await run_batch(bench, model, [control.capture(1, 512), control.solve(1), control.status(1)])
    snap = control.decode_status(await bench.read_reg("SNAP_STATUS", 1))
    live = control.decode_status(await bench.read_reg("STATUS", 1))
    assert snap == live, f"SNAP_STATUS {snap} differs from STATUS {live}"
    assert snap["valid_capture"] == 1 and snap["aligned"] == 0 and snap["state"] == control.State.IDLE
    assert snap["lease"] == 1, "lease not held after CAPTURE"
    assert await bench.read_reg("SNAP_EP", 1) == await bench.read_reg("EP", 1)

    await run_batch(bench, model, [control.clear(1), control.status(1), control.lms(1), control.verify(1)])
    snap = control.decode_status(await bench.read_reg("SNAP_STATUS", 1))
    assert snap["state"] == control.State.IDLE and snap["round"] == 0 and snap["lease"] == 0
    loop.stop()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_fault(dut):
    """A power-limit trip puts the channel in FAULT; only STATUS and CLEAR run there."""
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    await bench.write_reg("IRQ_ENABLE", 1 << control.IRQ_FAULT)
    model = ControlModel(bench.channels)
    ch = 2 % bench.channels

    await bench.write_reg("PLIM_THRESHOLD", 1, ch)
    await bench.write_reg("PLIM_CONFIG", 1 << 8, ch)
    await bench.cycles(2000)
    live = control.decode_status(await bench.read_reg("STATUS", ch))
    assert live["state"] == control.State.FAULT and live["fault"] == 1, f"STATUS after trip {live}"
    assert (await bench.read_reg("IRQ_STATUS")) >> control.IRQ_FAULT & 1
    assert int(dut.irq.value) == 1
    model.trip(ch)

    await run_batch(bench, model, [control.capture(ch, 256), control.align(ch, 8), control.solve(ch),
                                   control.lms(ch), control.lms(ch, mu_exp=0), control.commit(ch),
                                   control.verify(ch), control.align(ch, 0), Command(Op.STATUS, 8 + ch),
                                   control.status(ch)])
    snap = control.decode_status(await bench.read_reg("SNAP_STATUS", ch))
    assert snap["state"] == control.State.FAULT and snap["fault"] == 1

    await bench.write_reg("PLIM_CONFIG", 0, ch)
    await run_batch(bench, model, [control.clear(ch), control.status(ch), control.capture(ch, 256)])
    snap = control.decode_status(await bench.read_reg("SNAP_STATUS", ch))
    assert snap["state"] == control.State.IDLE and snap["fault"] == 0, f"after CLEAR {snap}"
    loop.stop()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_commit_late_and_timeout(dut):
    """LATE on both sides of the window, TIMEOUT with the candidate kept, then a commit that lands."""
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    await bench.write_reg("WAIT_TIMEOUT", 4000)
    model = ControlModel(bench.channels)
    ch = 1 % bench.channels

    await run_batch(bench, model, [control.capture(ch, 1024), control.align(ch, 64), control.solve(ch)],
                    timeout_cycles=200000)
    assert control.decode_status(await bench.read_reg("STATUS", ch))["poly_staged"] == 1

    # All input samples are valid, so the next index is the loop cycle count
    for target in (loop.cycle - 500, loop.cycle + (1 << 24) + 50000, loop.cycle - (1 << 31)):
        cmd = control.commit(ch, At.SAMPLE, target % (1 << 32))
        record = await bench.run(cmd, 20000)
        assert record.status == Status.LATE, f"COMMIT at sample {target} with next index near {loop.cycle}: {record}"

    cmd = control.commit(ch, At.SAMPLE, loop.cycle + 4000 + 3000)
    record = await bench.run(cmd, 20000)
    assert record.status == Status.TIMEOUT, f"COMMIT beyond WAIT_TIMEOUT: {record}"
    live = control.decode_status(await bench.read_reg("STATUS", ch))
    assert live["poly_staged"] == 1 and live["armed"] == 0 and live["round"] == 0, f"after TIMEOUT {live}"

    # Next_tdd needs a low then high TDD flag: none comes while TDD stays high
    record = await bench.run(control.commit(ch, At.NEXT_TDD), 20000)
    assert record.status == Status.TIMEOUT, f"COMMIT next_tdd without a TDD edge: {record}"

    record = await bench.run(control.commit(ch, At.SAMPLE, loop.cycle + 1500), 20000)
    assert record.status == Status.OK, f"COMMIT 1500 samples ahead: {record}"
    live = control.decode_status(await bench.read_reg("STATUS", ch))
    assert live["state"] == control.State.POLY and live["round"] == 1 and live["poly_staged"] == 0, live
    loop.stop()
