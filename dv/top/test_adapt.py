import pickle

import cocotb
import numpy as np

from model import align, control, lsq, pa, signals, verify_stats
from model.control import At, ControlModel, Outcome, Status
from tb_control import Bench
from tb_loop import (LAT_PORT, LAT_TAP, LOOP_DELAY, configure_channels, last_window, output_window, qam_loop,
                     read_capture)
from tb_rounds import RepeatedRounds
from tb_verify_trace import CaptureTracer, trace_folder

CAPTURE_LEN = 1024
ROUND_BUDGET = 60000
ACLR_GAIN_MIN = 20.0
ACLR_MODEL_TOLERANCE = 1.5
WORSE_TAPS = (1.0, 0.45 + 0.3j, -0.25j)
MODEL_MARGIN = 16  # source rows ahead of a capture that fill the memory taps of the float model


class Channel:
    """One channel's commands with the model alongside; EP outcomes are read from the channel's EP."""

    def __init__(self, bench, model, channel):
        self.bench = bench
        self.model = model
        self.ch = channel
        self.last_ep = None

    async def step(self, cmd, outcome=None, timeout_cycles=300000, next_index=None):
        record = await self.bench.run(cmd, timeout_cycles)
        outcome = outcome or Outcome()
        if cmd.op in (control.Op.SOLVE, control.Op.VERIFY, control.Op.LMS):
            outcome.ep = await self.bench.ep(self.ch)
            self.last_ep = outcome.ep
        expected = self.model.execute(cmd, outcome, next_index)
        assert record.status == expected, (f"ch{self.ch} {control.Op(cmd.op).name}: seen {Status(record.status).name}, "
                                           f"model {Status(expected).name}")
        return record

    async def fit(self, length=CAPTURE_LEN, win=64, lam=20, two_pass=False):
        await self.step(control.capture(self.ch, length, trig_tdd=True))
        await self.step(control.align(self.ch, win))
        return await self.step(control.solve(self.ch, lam, two_pass))

    async def check_status(self):
        await self.step(control.status(self.ch))
        seen = await self.bench.read_reg("SNAP_STATUS", self.ch)
        expected = self.model.chan[self.ch].snap_status
        assert seen == expected, (f"ch{self.ch} SNAP_STATUS {control.decode_status(seen)}, "
                                  f"model {control.decode_status(expected)}")
        assert await self.bench.read_reg("SNAP_EP", self.ch) == await self.bench.read_reg("EP", self.ch)
        return control.decode_status(seen)

    async def poly_active(self):
        base = control.WIN_COEF + control.WIN_COEF_STRIDE * self.ch + control.COEF_POLY_ACTIVE
        count = self.bench.order * self.bench.depth
        return [await self.bench.read(base + 4 * w) for w in range(2 * count)]


async def measure_aclr(bench, loop, channel, first, length=8192):
    return signals.aclr_db(await output_window(bench, loop, channel, first, length))


async def wait_cycles(bench, loop, count):
    end = loop.cycle + count
    while loop.cycle < end:
        await bench.cycles(256)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_three_rounds(dut):
    """Three bring-up rounds against the closed-loop PA, ACLR against the floating-point model."""
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    model = ControlModel(bench.channels)
    ch = 2 % bench.channels
    chan = Channel(bench, model, ch)

    # The tracer reads no register, so a traced run keeps the command timing of an untraced one
    tracer = CaptureTracer(bench, loop, ch)
    traced = []

    # Floating-point model of the same structure on the same signal and PA. Each round fits on the
    # source rows that the block captured, because a fit on another window lands up to 3 dB away, and
    # delays the reference by its fraction of a sample, as ALIGN does.
    x = loop.source.x[:, ch]
    reference = lsq.IlaLoop(pa.PowerAmplifier(loop.paths[ch].pa.drive).block, bench.order, bench.depth)
    model_out = reference.output(x)
    model_aclr = []

    def model_window(first):
        """Model ACLR over the same input samples as the PA output window that starts at loop cycle first."""
        row = loop.input_index(first - LAT_PORT)
        return signals.aclr_db(np.roll(model_out, -row)[:8192])

    await wait_cycles(bench, loop, 9000)
    first = last_window(loop, ch, 8192)
    aclr = [await measure_aclr(bench, loop, ch, first)]
    model_aclr.append(model_window(first))
    cycles = []
    kept = []
    rounds = RepeatedRounds(3)
    while rounds.more():
        round_number = rounds.number

        # CAPTURE to commit-ready
        commands = [control.capture(ch, CAPTURE_LEN, trig_tdd=True), control.align(ch, 64), control.solve(ch, 20)]
        start = bench.cycle
        pushed_at = loop.cycle
        for cmd in commands:
            await bench.push(cmd)
        while (await bench.queue_status())[1] < 3:
            await bench.cycles(32)
        cycles.append(bench.cycle - start)
        records = [await bench.pop() for _ in commands]
        solve_ep = None
        for cmd, record in zip(commands, records):
            outcome = Outcome(ep=await bench.ep(ch)) if cmd.op == control.Op.SOLVE else None
            if outcome is not None:
                solve_ep = outcome.ep
            expected = model.execute(cmd, outcome)
            assert record.tag == cmd.tag and record.status == expected, f"round {round_number}: {record}"
        solve_block = tracer.block_alignment()
        _, c0 = await read_capture(bench, loop, ch, CAPTURE_LEN, since=pushed_at)
        row = loop.input_index(c0 + align.A0 - LAT_TAP)

        # COMMIT and VERIFY
        target = loop.cycle + 3000
        await chan.step(control.commit(ch, At.SAMPLE, target), next_index=loop.cycle)
        record = await chan.step(control.verify(ch))
        traced.append({"round": round_number, "attempt": rounds.attempt, "status": record.status,
                       "solve_ep": solve_ep, "verify_ep": chan.last_ep, "solve_block": solve_block,
                       "verify_block": tracer.block_alignment(), "capture_start": c0, "row": row,
                       "commit_sample": target})
        bench.log.info(f"round {round_number} attempt {rounds.attempt}: VERIFY {Status(record.status).name}, "
                       f"baseline {solve_ep:.3e}, EP {chan.last_ep:.3e}, SOLVE alignment {solve_block[:3]}, "
                       f"VERIFY alignment {traced[-1]['verify_block'][:3]}")
        if record.status != Status.ROLLED_BACK:
            reference.round(np.roll(x, MODEL_MARGIN - row), start=MODEL_MARGIN)
            model_out = reference.output(x)
        status = await chan.check_status()
        assert status["state"] == (control.State.POLY if round_number > 1 or record.status == Status.OK
                                   else control.State.IDLE), status
        kept.append(status["round"])
        await wait_cycles(bench, loop, 8192 + 200)
        first = max(target + 200, last_window(loop, ch, 8192))
        aclr.append(await measure_aclr(bench, loop, ch, first))
        model_aclr.append(model_window(first))
        bench.log.info(f"round {round_number}: {cycles[-1]} cycles to commit-ready, {kept[-1]} rounds kept, "
                       f"ACLR {aclr[-1]:.1f} dB (model {model_aclr[-1]:.1f} dB), EP {await bench.ep(ch):.3e}, "
                       f"capture from source row {row}")

        # A rolled-back round is repeated from the bank that is active again
        rounds.record(record.status)

    bench.log.info(f"ACLR without predistortion {aclr[0]:.1f} dB (model {model_aclr[0]:.1f} dB)")
    bench.log.info(f"float model fractions {[f'{256 * f:.0f}/256' for f in reference.fractions]}")
    tracer.stop()
    saved = {"rounds": traced, "heads": tracer.heads, "obs_sent": list(loop.obs_sent), "tx_raw": list(loop.tx_raw),
             "tdd_override": dict(loop.tdd_override), "input_offset": loop.input_offset}
    with open(trace_folder() / "three_rounds.pickle", "wb") as file:
        pickle.dump(saved, file)
    errors = [rounds.failure()] if rounds.given_up else []
    if kept[-1] != rounds.kept:
        errors.append(f"STATUS round {kept[-1]} after {rounds.kept} kept rounds")
    bench.log.info(f"polynomial rounds: {rounds.text()}")
    if max(cycles) >= ROUND_BUDGET:
        errors.append(f"CAPTURE to commit-ready {cycles} cycles, budget {ROUND_BUDGET}")
    if aclr[-1] - aclr[0] < ACLR_GAIN_MIN:
        errors.append(f"ACLR improved {aclr[-1] - aclr[0]:.1f} dB, target {ACLR_GAIN_MIN} dB")
    if abs(aclr[-1] - model_aclr[-1]) > ACLR_MODEL_TOLERANCE:
        errors.append(f"ACLR {aclr[-1]:.1f} dB after the last round, model {model_aclr[-1]:.1f} dB")
    if not model.chan[ch].converged:
        errors.append("model did not converge in three rounds")
    assert not errors, "; ".join(errors)
    loop.stop()


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_four_channels_interleaved(dut):
    """CAPTURE, ALIGN, SOLVE and COMMIT of every channel in one queue, each on its own data and PA."""
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    for c in range(bench.channels):
        loop.set_pa(c, drive=loop.paths[c].pa.drive * (1.0 - 0.06 * c))
    loop.start()
    await configure_channels(bench)
    model = ControlModel(bench.channels)
    n = bench.channels

    await wait_cycles(bench, loop, 9000)
    before = [await measure_aclr(bench, loop, c, last_window(loop, c, 8192)) for c in range(n)]
    commands = []
    for op in range(4):
        for c in range(n):
            commands.append([control.capture(c, CAPTURE_LEN, trig_tdd=True), control.align(c, 64),
                             control.solve(c), control.commit(c)][op])
    pushed = []
    for first in range(0, len(commands), 8):
        for cmd in commands[first:first + 8]:
            pushed.append(await bench.push(cmd))
        while (await bench.queue_status())[0] > 8:
            await bench.cycles(256)
    records = await bench.collect(len(pushed), timeout_cycles=1500000, poll=512)
    by_tag = {r.tag: r for r in records}
    errors = [f"{by_tag[c.tag]}" for c in pushed if by_tag[c.tag].status != Status.OK]
    for c in range(n):
        order = [r.tag for r in records if r.channel == c]
        if order != [cmd.tag for cmd in pushed if cmd.channel == c]:
            errors.append(f"ch{c} completed out of order")
    await wait_cycles(bench, loop, 8400)
    after = [await measure_aclr(bench, loop, c, last_window(loop, c, 8192)) for c in range(n)]
    for c in range(n):
        bench.log.info(f"ch{c}: ACLR {before[c]:.1f} -> {after[c]:.1f} dB")
        if after[c] - before[c] < 10.0:
            errors.append(f"ch{c}: one round improved ACLR by {after[c] - before[c]:.1f} dB only")
    assert not errors, "; ".join(errors)
    loop.stop()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_lease_timeout(dut):
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    await bench.write_reg("LEASE_TIMEOUT", 3000)
    model = ControlModel(bench.channels)

    await bench.expect(control.capture(0, 256), Status.OK, 20000)
    model.execute(control.capture(0, 256))
    start = bench.cycle
    cmd = await bench.push(control.capture(1, 256))
    record = (await bench.collect(1, 40000, poll=16))[0]
    assert record.tag == cmd.tag and record.status == Status.OK, record
    assert bench.cycle - start >= 3000, f"channel 1 captured {bench.cycle - start} cycles after asking, lease timeout 3000"
    model.execute(cmd)
    live = control.decode_status(await bench.read_reg("STATUS", 0))
    assert live["lease"] == 0 and live["valid_capture"] == 0, f"ch0 after losing the buffer: {live}"
    await bench.expect(control.align(0, 64), model.execute(control.align(0, 64)))
    loop.stop()


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_longest_capture(dut):
    """The longest capture of the build (3956 with cross terms, 3960 without) aligns and solves with the
    delay on either edge, and one sample more is refused."""
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    await bench.expect(control.capture(0, control.CAP_LEN_MAX + 1), Status.BAD_COMMAND)
    for lag in (64, -64):
        await bench.write_reg("LOOP_DELAY", LOOP_DELAY - lag, 0)
        await bench.expect(control.capture(0, control.CAP_LEN_MAX), Status.OK, 40000)
        await bench.expect(control.align(0, 64), Status.OK, 100000)
        await bench.expect(control.solve(0), Status.OK, 400000)
        ep = await bench.ep(0)
        assert ep < 0.02, f"lag {lag}: EP {ep:.3e} of a {control.CAP_LEN_MAX}-sample capture"
    loop.stop()


@cocotb.test(timeout_time=800, timeout_unit="ms")
async def test_rollback_rules(dut):
    """Rollback by VERIFY, STALE_CAPTURE, VERIFY never reinstating, no false convergence, the SOLVE gate."""
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    model = ControlModel(bench.channels)
    ch = 0
    chan = Channel(bench, model, ch)
    good_taps = loop.paths[ch].pa.taps.copy()

    # Round 1, kept
    await chan.fit()
    await chan.step(control.commit(ch))
    await chan.step(control.verify(ch))
    kept = await chan.poly_active()

    # Round 2 rolled back by VERIFY on a worse PA
    await chan.fit()
    await chan.step(control.commit(ch))
    loop.set_pa(ch, taps=WORSE_TAPS)
    await chan.step(control.verify(ch), Outcome())
    assert model.chan[ch].round == 1, "model did not roll back: the worse PA raised EP too little"
    assert await chan.poly_active() == kept, "active polynomial after the rollback is not the kept one"
    status = await chan.check_status()
    assert status["converged"] == 0 and status["poly_staged"] == 0

    # The VERIFY capture was taken with the rejected bank
    await chan.step(control.solve(ch))

    # Two VERIFYs after the rollback never swap
    before = await chan.poly_active()
    await chan.step(control.verify(ch))
    await chan.step(control.verify(ch))
    after = await chan.poly_active()
    assert before == after, "active polynomial changed by a VERIFY after a rollback"
    await chan.check_status()

    # A new round on the kept bank does not declare convergence
    loop.set_pa(ch, taps=good_taps)
    await chan.fit()
    status = await chan.check_status()
    assert status["converged"] == 0, "converged after a rolled-back round"

    # SOLVE between COMMIT and VERIFY measures the commit first and rolls it back
    await chan.step(control.commit(ch))
    loop.set_pa(ch, taps=WORSE_TAPS)
    await chan.fit()
    status = await chan.check_status()
    assert status["round"] == 1 and status["poly_staged"] == 0, status
    assert await chan.poly_active() == kept, "active polynomial after the SOLVE rollback is not the kept one"
    loop.set_pa(ch, taps=good_taps)

    # The same gate on a refit, decided by the refit's long-run EP against the kept bank. A refit from
    # one capture is at times about three times worse than the bank it replaces, so a keep cannot be
    # assumed.
    amplifier = pa.PowerAmplifier(loop.paths[ch].pa.drive, good_taps)
    source = loop.source.x[:, ch]

    def long_run_ep(words):
        values = [control.bits_f32(w) for w in words]
        coefs = np.array(values[0::2]) + 1j * np.array(values[1::2])
        return verify_stats.long_run_ep(source, amplifier, coefs, bench.order, bench.depth)

    kept_ep = long_run_ep(kept)
    await chan.fit()
    await chan.step(control.commit(ch))
    refit_ep = long_run_ep(await chan.poly_active())
    ratio = refit_ep / kept_ep
    threshold = verify_stats.threshold_ratio(kept_ep, model.verify_margin, model.verify_floor)
    expected = verify_stats.expected_outcome(ratio, threshold)
    record = await chan.fit()
    rolled = record.status == Status.ROLLED_BACK
    bench.log.info(f"refit long-run EP {ratio:.2f} times the kept bank, threshold {threshold:.2f}, "
                   f"SOLVE {Status(record.status).name}")
    assert expected is None or rolled == expected, (
        f"SOLVE {Status(record.status).name} on a refit whose long-run EP is {ratio:.2f} times the kept bank, "
        f"threshold {threshold:.2f}")
    status = await chan.check_status()
    if rolled:
        assert status["round"] == 1 and status["poly_staged"] == 0, status
        assert await chan.poly_active() == kept, "active polynomial after the SOLVE rollback is not the kept one"
    else:
        assert status["round"] == 2 and status["poly_staged"] == 1, status
    loop.stop()


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_commit_tag_in_flight_at_timeout(dut):
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    model = ControlModel(bench.channels)
    ch = 1 % bench.channels
    chan = Channel(bench, model, ch)
    await bench.write_reg("WAIT_TIMEOUT", 2000)

    await chan.fit()
    record = await bench.run(control.commit(ch, At.SAMPLE, loop.cycle + 2150), 20000)
    assert record.status == Status.TIMEOUT, f"tag due after WAIT_TIMEOUT: {record}"
    assert (await chan.check_status())["poly_staged"] == 1

    # The tag enters shortly before the timeout and swaps after it
    record = await bench.run(control.commit(ch, At.SAMPLE, loop.cycle + 1950), 20000)
    assert record.status == Status.OK, f"tag in flight at WAIT_TIMEOUT: {record}"
    model.execute(control.commit(ch))
    status = await chan.check_status()
    assert status["round"] == 1 and status["state"] == control.State.POLY, status
    loop.stop()


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_fault_during_solve(dut):
    """A trip during SOLVE ends it with FAULT and hands the buffer to the waiting CAPTURE."""
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    model = ControlModel(bench.channels)
    chan = Channel(bench, model, 0)

    await chan.step(control.capture(0, CAPTURE_LEN))
    await chan.step(control.align(0, 64))
    solve = await bench.push(control.solve(0))
    other = await bench.push(control.capture(1 % bench.channels, 256))
    await bench.cycles(3000)
    await bench.write_reg("PLIM_THRESHOLD", 1, 0)
    await bench.write_reg("PLIM_CONFIG", 1 << 8, 0)
    records = await bench.collect(2, 200000)
    assert [r.tag for r in records] == [solve.tag, other.tag], f"order {[str(r) for r in records]}"
    assert records[0].status == Status.FAULT, f"SOLVE with a trip: {records[0]}"
    assert records[1].status == Status.OK, f"waiting CAPTURE: {records[1]}"
    live = control.decode_status(await bench.read_reg("STATUS", 0))
    assert live["state"] == control.State.FAULT and live["lease"] == 0 and live["poly_staged"] == 0, live

    await bench.write_reg("PLIM_CONFIG", 0, 0)
    await bench.expect(control.clear(0), Status.OK)
    live = control.decode_status(await bench.read_reg("STATUS", 0))
    assert live["state"] == control.State.IDLE and live["fault"] == 0, live
    loop.stop()
