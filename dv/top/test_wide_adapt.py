import cocotb
import numpy as np

from model import align, control, gmp, pa, signals
from model.control import At, ControlModel, Op, Outcome, Status
from model.gmp import Structure
from tb_control import Bench, read_script, snapshot_fields
from tb_loop import LOOP_DELAY, configure_channels, wait_loop
from tb_wide_loop import (LAT_PORT_WIDE, LOOP_DELAY_WIDE, SETTLE, WideChannel, input_samples, output_samples,
                          read_wide_capture, set_loop_delay, wide_loop, wide_source, write_wide_mode)
from test_xterm_adapt import (DISC_RADIUS, LINEARIZATION_TERMS, LSTSQ_ADC_SCALE, LSTSQ_DRIVE, cross_terms, padded,
                              staged_coefs, write_pairing)

CAPTURE_LEN = 1024
WIN = 64
LAMBDA_EXP = 20
FULL_SCALE = 0x8000
LSTSQ_TOLERANCE = 1e-3
CONDITION_MAX = 1e3
ROUND_BUDGET = 60000
XTERM_ROUND_BUDGET = 120000
ROWS = 8192  # beats of the periodic source
WIDE_SPS = 6
SCRIPT = "bringup_ch0_wide.txt"
SWAP_SLACK = 4  # samples


def disc(count, seed):
    rng = np.random.default_rng(seed)
    radius = DISC_RADIUS * np.sqrt(rng.uniform(0, 1, count))
    return radius * np.exp(2j * np.pi * rng.uniform(0, 1, count))


async def wide_pair_zero(bench, loop):
    """Pair 0 wide with its loop delay, every other channel narrow with the loop's delay."""
    await configure_channels(bench, LOOP_DELAY, SETTLE)
    await write_wide_mode(bench, 1)
    await set_loop_delay(bench, 0, LOOP_DELAY_WIDE)


async def first_wide_beat(bench, loop, since, checks=16):
    """Loop cycle of the first beat of the new combined sequence, sample 0, found as the first beat whose
    identity output leaves LAT_PORT_WIDE cycles later equal to its input."""
    await wait_loop(bench, loop, since + LAT_PORT_WIDE + 800)
    for beat in range(since - 8, since + 400):
        seen = output_samples(loop, 0, beat + LAT_PORT_WIDE, beat + LAT_PORT_WIDE + checks)
        given = input_samples(loop, 0, beat, beat + checks)
        if seen == given and all(given):
            return beat
    raise AssertionError(f"no identity output of the wide pair after the mode change at loop cycle {since}")


# ILA AGAINST LSTSQ AND ROUND CYCLES


async def timed_round(bench, chan, terms):
    """CAPTURE, ALIGN and SOLVE pushed together; cycles from the push of CAPTURE to the record of SOLVE,
    with the completion FIFO polled every 16 cycles."""
    ch = chan.ch
    await write_pairing(bench, chan.model, ch, terms)
    commands = [control.capture(ch, CAPTURE_LEN), control.align(ch, WIN), control.solve(ch, LAMBDA_EXP)]
    chan.capture_pushed = chan.loop.cycle
    start = bench.cycle
    for cmd in commands:
        await bench.push(cmd)
    while (await bench.queue_status())[1] < len(commands):
        assert bench.cycle - start < 4 * XTERM_ROUND_BUDGET, "the round did not finish"
        await bench.cycles(16)
    cycles = bench.cycle - start
    errors = []
    for cmd in commands:
        record = await bench.pop()
        outcome = Outcome(ep=await bench.ep(ch)) if cmd.op == Op.SOLVE else None
        expected = chan.model.execute(cmd, outcome)
        if record.tag != cmd.tag or record.status != expected:
            errors.append(f"pairing {gmp.pairing_word(terms):#010x}: {record}, model {Status(expected).name}")
    return cycles, errors


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def wide_ila_lstsq(dut):
    """ILA rounds of a wide transmitter on a white capture: without cross terms under 60,000 cycles from
    CAPTURE to commit-ready, with two under 120,000, and the staged coefficients of the second within
    1e-3 of numpy.linalg.lstsq on the basis of the capture read back, at condition number 1e3 or less."""
    bench = Bench(dut)
    await bench.start()
    count = await cross_terms(bench)
    assert count >= 2, "the build needs two cross terms"
    combined = disc(2 * ROWS, 23)
    source = wide_source(bench.channels, {0: combined}, length=ROWS)
    loop = wide_loop(bench, source, LSTSQ_DRIVE, (0,), adc_scale=LSTSQ_ADC_SCALE)
    loop.start()
    await wide_pair_zero(bench, loop)

    # Nearly every disc sample lies above the reset EP_PEAK, which would leave EP at 0/0
    await bench.write_reg("EP_PEAK", FULL_SCALE)
    await wait_loop(bench, loop, loop.cycle + 3000)
    model = ControlModel(bench.channels, nodes=bench.nodes)
    chan = WideChannel(bench, loop, model, 0, ep_peak=FULL_SCALE)

    errors = []
    for terms, budget in ((padded((), count), ROUND_BUDGET), (padded(LINEARIZATION_TERMS, count), XTERM_ROUND_BUDGET)):
        structure = Structure(bench.order, bench.depth, terms)
        word = gmp.pairing_word(terms)
        cycles, found = await timed_round(bench, chan, terms)
        errors += found
        bench.log.info(f"{len(structure.enabled)} cross terms, n {structure.size}: {cycles} cycles from CAPTURE to "
                       f"commit-ready, budget {budget}")
        if cycles >= budget:
            errors.append(f"{len(structure.enabled)} cross terms: {cycles} cycles, budget {budget}")
        if found:
            continue

        # The capture, read back after the SOLVE, fitted independently
        image, _, found = await read_wide_capture(bench, loop, 0, CAPTURE_LEN, chan.capture_pushed, LOOP_DELAY_WIDE)
        errors += found
        if image is None:
            continue
        alignment = align.align(image, WIN, chan.corr_len, chan.min_peak, chan.ep_peak)
        if alignment.status != align.ALIGN_OK:
            errors.append(f"pairing {word:#010x}: the model finds no alignment of the capture")
            continue
        history = structure.history
        x_i, x_q, y_i, y_q = align.stream(image, alignment, -history, CAPTURE_LEN + history + 1)
        rows = slice(history, history + CAPTURE_LEN)
        expected, condition = gmp.lstsq_fixed(y_i, y_q, x_i, x_q, rows, structure, 2.0 ** -LAMBDA_EXP)
        seen, _ = await staged_coefs(bench, 0, structure)
        error = np.linalg.norm(seen - expected) / np.linalg.norm(expected)
        bench.log.info(f"pairing {word:#010x}: lag {alignment.lag}, fraction {alignment.mu}/256, condition "
                       f"{condition:.0f}, relative error {error:.2e}")
        if condition > CONDITION_MAX:
            errors.append(f"pairing {word:#010x}: condition number {condition:.0f}, the stimulus is wrong")
        elif error > LSTSQ_TOLERANCE:
            worst = int(np.argmax(np.abs(seen - expected)))
            errors.append(f"pairing {word:#010x}: relative error {error:.2e}, worst coefficient {worst} "
                          f"{seen[worst]:.6f} against {expected[worst]:.6f}")
    loop.stop()
    assert not errors, "; ".join(errors)


# BRING-UP OF THE REQUIREMENTS ON A WIDE TRANSMITTER


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def wide_bring_up(dut):
    """The eight-command bring-up, read from its script, on channel 0 of a wide pair: every status and
    read-back against the model, and the first output off the identity bank at the COMMIT sample."""
    lines = read_script(SCRIPT)
    channels = {line.cmd.channel for line in lines}
    assert channels == {0}, f"{SCRIPT} names channels {sorted(channels)}"

    bench = Bench(dut)
    await bench.start()
    combined = signals.qam16(2 * ROWS - 2 * ROWS % WIDE_SPS, 0.2, sps_=WIDE_SPS, seed=3, periodic=True)
    source = wide_source(bench.channels, {0: combined})
    drive = pa.obo_drive(combined, 2.0)
    loop = wide_loop(bench, source, drive, (0,))
    loop.start()
    since = loop.cycle
    await wide_pair_zero(bench, loop)
    beat0 = await first_wide_beat(bench, loop, since)
    await wait_loop(bench, loop, loop.cycle + 6000)
    model = ControlModel(bench.channels, nodes=bench.nodes)
    chan = WideChannel(bench, loop, model, 0)

    errors = []
    swaps = []
    for line in lines:
        cmd = line.cmd
        if cmd.op == Op.COMMIT:
            record = await chan.commit(cmd=cmd, next_index=2 * (loop.cycle - beat0))
        else:
            record = await chan.step(cmd, timeout_cycles=600000)
            if cmd.op == Op.LMS and record.status == Status.OK:
                await chan.check_tables(f"line {line.number}", cmd.arg >> 8 & 0x3F, cmd.param & 0xFF)
        bench.log.info(f"line {line.number}: {line.text}: {Status(record.status).name}")
        if cmd.op == Op.COMMIT and cmd.arg & 3 == At.SAMPLE and record.status == Status.OK:
            swaps.append(cmd.param)
        if cmd.op != Op.STATUS:
            continue
        await chan.check_status()
        word = await bench.read_reg("SNAP_STATUS", 0)
        ep = control.bits_f32(await bench.read_reg("SNAP_EP", 0))
        state = model.chan[0]
        seen = snapshot_fields(word, ep)
        expected = snapshot_fields(state.snap_status, state.snap_ep)
        for name in line.readback:
            bench.log.info(f"line {line.number}: {name} {seen[name]}, model {expected[name]}")
            if seen[name] != expected[name]:
                errors.append(f"line {line.number}: {name} {seen[name]}, model {expected[name]}")

    # Sample T of the combined sequence is on the even lane of beat T / 2 after sample 0
    for first in swaps:
        beat = beat0 + first // 2
        given = input_samples(loop, 0, beat - 200, beat + 50)
        seen = output_samples(loop, 0, beat - 200 + LAT_PORT_WIDE, beat + 50 + LAT_PORT_WIDE)
        changed = [2 * (beat - 200) + n for n in range(len(given)) if seen[n] != given[n]]
        if not changed or not first <= changed[0] - 2 * beat0 < first + SWAP_SLACK:
            errors.append(f"first changed output at sample {changed[0] - 2 * beat0 if changed else None}, "
                          f"COMMIT at {first}")
    errors += chan.errors
    loop.stop()
    assert not errors, "; ".join(errors)
