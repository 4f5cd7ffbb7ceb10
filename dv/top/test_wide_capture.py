import cocotb

from model import control, pa, signals
from model.control import Status
from tb_control import Bench
from tb_loop import LOOP_DELAY, configure_channels, tdd_off, wait_loop
from tb_wide_loop import (BUILD_WIDE_BIT, LAT_TAP_WIDE, LOOP_DELAY_ODD, LOOP_DELAY_WIDE, REG_WIDE_MODE, SETTLE,
                          SwitchMonitor, read_wide_capture, set_loop_delay, wide_loop, wide_source, window_end_cycle,
                          write_wide_mode)
from test_capture import check_capture_memories

ROWS = 6144  # beats of the periodic source, a whole number of symbols on the wide and narrow signals
WIDE_SPS = 6
CAPTURE_LEN = 256
LONGEST_READ_STEP = 5  # words of the longest capture read back
LEASE_TIMEOUT = 500


def signals_for(channels, wide_pairs, seed=11):
    combined = {pair: signals.qam16(2 * ROWS, 0.2, sps_=WIDE_SPS, seed=seed + 7 * pair, periodic=True)
                for pair in wide_pairs}
    narrow = {c: signals.qam16(ROWS, 0.2, seed=seed + 31 * c, periodic=True)
              for c in range(channels) if c // 2 not in wide_pairs}
    return combined, narrow


async def started(dut, wide_pairs=(0,), fractions=None, paths=None, mode=None):
    """Bench and loop with a combined sequence on every pair of paths (wide_pairs unless given), the
    pairs of mode (wide_pairs unless given) wide and the loop delays of the mode programmed."""
    bench = Bench(dut)
    await bench.start()
    build = await bench.read_reg("BUILD")
    assert build >> BUILD_WIDE_BIT & 1, f"BUILD {build:#010x} does not show a wide-capable build"
    paths = wide_pairs if paths is None else paths
    mode = wide_pairs if mode is None else mode
    combined, narrow = signals_for(bench.channels, paths)
    source = wide_source(bench.channels, combined, narrow, ROWS)
    drive = pa.obo_drive(source.x[:, 0], 2.0)
    loop = wide_loop(bench, source, drive, paths, fractions)
    loop.start()
    await configure_channels(bench, LOOP_DELAY, SETTLE)
    await bench.write_reg("LEASE_TIMEOUT", LEASE_TIMEOUT)
    await write_wide_mode(bench, sum(1 << p for p in mode))
    for pair in mode:
        odd = (fractions or {}).get(pair, 0.0) == 1.0
        await set_loop_delay(bench, 2 * pair, LOOP_DELAY_ODD if odd else LOOP_DELAY_WIDE)
    seen = await bench.read(REG_WIDE_MODE)
    assert seen == sum(1 << p for p in mode), f"WIDE_MODE reads {seen:#x}"
    await wait_loop(bench, loop, loop.cycle + 1000)
    return bench, loop


def hold_pair_tdd_low(loop, pair, first, last):
    tdd_off(loop, 2 * pair, first, last - first)
    tdd_off(loop, 2 * pair + 1, first, last - first)


async def wide_capture(bench, loop, pair, length, delay, trig_tdd=False, every=1):
    """CAPTURE of a wide transmitter, then both memories against the model. Returns (c0, errors)."""
    pushed = loop.cycle
    record = await bench.run(control.capture(2 * pair, length, trig_tdd), 60000)
    if record.status != Status.OK:
        return pushed, None, [f"CAPTURE of pair {pair}, len {length}: {Status(record.status).name}"]
    _, c0, errors = await read_wide_capture(bench, loop, pair, length, pushed, delay, every)
    return pushed, c0, errors


# CAPTURE WINDOWS


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def wide_capture_even_start(dut):
    """Wide captures of pair 0 with an even loop delay: trig now, trig tdd_on on the first TDD-high beat,
    and the longest capture, every word of both memories against the model where read."""
    bench, loop = await started(dut)
    monitor = SwitchMonitor(dut, loop)
    monitor.start()
    errors = []

    pushed, c0, found = await wide_capture(bench, loop, 0, CAPTURE_LEN, LOOP_DELAY_WIDE)
    errors += found
    if c0 is not None:
        last = window_end_cycle(c0, CAPTURE_LEN, LOOP_DELAY_WIDE, True)
        errors += monitor.check_switch(pushed, c0, last, 0, True, SETTLE)

    rise = loop.cycle + 2000
    hold_pair_tdd_low(loop, 0, loop.cycle, rise)
    await bench.cycles(LAT_TAP_WIDE + 64)
    _, c0, found = await wide_capture(bench, loop, 0, 2 * CAPTURE_LEN, LOOP_DELAY_WIDE, trig_tdd=True)
    errors += found
    if c0 is not None and c0 != rise + LAT_TAP_WIDE:
        errors.append(f"tdd_on window starts at tap cycle {c0}, first TDD-high beat at the tap {rise + LAT_TAP_WIDE}")

    _, c0, found = await wide_capture(bench, loop, 0, control.CAP_LEN_MAX, LOOP_DELAY_WIDE, every=LONGEST_READ_STEP)
    errors += found
    monitor.stop()
    loop.stop()
    assert not errors, "; ".join(errors)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def wide_capture_odd_start(dut):
    """An odd loop delay starts the observation window on the high half of a beat: captures of 256 and
    1,024 samples, every word of both memories against the model, then ALIGN at lag 0."""
    bench, loop = await started(dut, fractions={0: 1.0})
    errors = []
    for length in (CAPTURE_LEN, 1024):
        _, _, found = await wide_capture(bench, loop, 0, length, LOOP_DELAY_ODD)
        errors += found
    record = await bench.run(control.align(0, 8), 60000)
    if record.status != Status.OK:
        errors.append(f"ALIGN of the odd-start capture: {Status(record.status).name}")
    loop.stop()
    assert not errors, "; ".join(errors)


# ABORTS AND LENGTH


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def wide_capture_aborts(dut):
    """With an odd loop delay, a foreign tag or a gap on a beat that carries a window sample, the first
    and last beats included, and TDD low on the reference abort the capture; the same beside the window
    do not. An odd len gives BAD_COMMAND on a wide transmitter and not on a narrow channel."""
    bench, loop = await started(dut, fractions={0: 1.0})
    await bench.write_reg("WAIT_TIMEOUT", 40000)
    length = 512
    width = length + control.CAP_MARGIN
    delay = LOOP_DELAY_ODD
    errors = []
    cases = [("tag", Status.CAPTURE_ABORT), ("gap", Status.CAPTURE_ABORT), ("first beat tag", Status.CAPTURE_ABORT),
             ("last beat gap", Status.CAPTURE_ABORT), ("tdd off", Status.CAPTURE_ABORT),
             ("tag before", Status.OK), ("gap after", Status.OK)]
    for name, expected in cases:
        rise = loop.cycle + 2000
        hold_pair_tdd_low(loop, 0, loop.cycle, rise)
        c0 = rise + LAT_TAP_WIDE
        first_beat = (2 * c0 + delay) // 2
        last_beat = (2 * c0 + width - 1 + delay) // 2
        if name == "tag":
            loop.wrong_tags[first_beat + width // 4] = 2
        elif name == "gap":
            loop.gaps.add(first_beat + width // 4)
        elif name == "first beat tag":
            loop.wrong_tags[first_beat] = 1
        elif name == "last beat gap":
            loop.gaps.add(last_beat)
        elif name == "tdd off":
            hold_pair_tdd_low(loop, 0, rise + 100, rise + 104)
        elif name == "tag before":
            loop.wrong_tags[first_beat - 1] = 2
        elif name == "gap after":
            loop.gaps.add(last_beat + 1)
        await bench.cycles(LAT_TAP_WIDE + 64)
        record = await bench.run(control.capture(0, length, trig_tdd=True), 60000)
        live = control.decode_status(await bench.read_reg("STATUS", 0))
        bench.log.info(f"{name}: {Status(record.status).name}, valid capture {live['valid_capture']}")
        if record.status != expected:
            errors.append(f"{name}: {Status(record.status).name}, expected {expected.name}")
        elif live["valid_capture"] != (expected == Status.OK):
            errors.append(f"{name}: STATUS shows valid capture {live['valid_capture']}")
        elif expected != Status.OK:
            await bench.expect(control.align(0, 8), Status.NO_CAPTURE)
        await bench.cycles(3000)

    # An odd length
    for channel, expected in ((0, Status.BAD_COMMAND), (2 % bench.channels, Status.OK)):
        record = await bench.run(control.capture(channel, CAPTURE_LEN + 1), 60000)
        if record.status != expected:
            errors.append(f"CAPTURE ch{channel} len {CAPTURE_LEN + 1}: {Status(record.status).name}, "
                          f"expected {expected.name}")
    loop.stop()
    assert not errors, "; ".join(errors)


# OBSERVATION SWITCH (DR-16)


async def narrow_capture(bench, loop, channel, length):
    pushed = loop.cycle
    record = await bench.run(control.capture(channel, length), 60000)
    if record.status != Status.OK:
        return pushed, None, [f"CAPTURE ch{channel}: {Status(record.status).name}"]
    try:
        c0, _, _ = await check_capture_memories(bench, loop, channel, length, pushed, LOOP_DELAY)
    except AssertionError as error:
        return pushed, None, [str(error)]
    return pushed, c0, []


async def checked_capture(bench, loop, monitor, channel, wide, switch=True, delay=None):
    """One capture with its switch and samples checked; returns its faults."""
    if wide:
        delay = LOOP_DELAY_WIDE if delay is None else delay
        pushed, c0, errors = await wide_capture(bench, loop, channel // 2, CAPTURE_LEN, delay, every=2)
    else:
        pushed, c0, errors = await narrow_capture(bench, loop, channel, CAPTURE_LEN)
        delay = LOOP_DELAY
    label = f"capture of ch{channel} ({'wide' if wide else 'narrow'})"
    if c0 is None:
        return errors
    last = window_end_cycle(c0, CAPTURE_LEN, delay, wide)
    bench.log.info(f"{label}: window at tap cycle {c0}, switch events {[e for e in monitor.events if e[0] >= pushed]}")
    if switch:
        errors += monitor.check_switch(pushed, c0, last, channel, wide, SETTLE)
    else:
        if monitor.switches(pushed, last) or monitor.at(c0) != (channel, 1, int(wide)):
            errors.append(f"{label}: switched although the position and rate were kept, events "
                          f"{[e for e in monitor.events if e[0] >= pushed]}")
    return errors


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def wide_narrow_alternating(dut):
    """Pair 0 wide and pair 1 narrow. Captures alternate between the wide transmitter and the narrow
    channels 2 and 3, each after orx_en low, the new orx_sel and orx_wide and the SETTLE wait, and each
    with its samples. A second capture of the wide transmitter needs no switch."""
    bench, loop = await started(dut)
    assert bench.channels >= 4, "the test needs a narrow pair beside the wide one"
    monitor = SwitchMonitor(dut, loop)
    monitor.start()
    errors = []
    for channel, wide, switch in ((0, True, True), (2, False, True), (0, True, True), (0, True, False),
                                  (3, False, True), (0, True, True)):
        errors += await checked_capture(bench, loop, monitor, channel, wide, switch)
    monitor.stop()
    loop.stop()
    assert not errors, "; ".join(errors)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def capture_after_mode_change(dut):
    """Channel 0 narrow, then its pair wide, then narrow again, then a change to wide and straight back.
    Every capture of channel 0 after a mode change of its pair switches and settles, the last one
    although orx_sel and orx_wide end where they were. A change of pair 1 and back causes no switch."""
    bench, loop = await started(dut, paths=(0,), mode=())
    monitor = SwitchMonitor(dut, loop)
    monitor.start()
    errors = await checked_capture(bench, loop, monitor, 0, False, switch=True)

    await write_wide_mode(bench, 1)
    await set_loop_delay(bench, 0, LOOP_DELAY_WIDE)
    await bench.cycles(200)
    errors += await checked_capture(bench, loop, monitor, 0, True)

    await write_wide_mode(bench, 0)
    await set_loop_delay(bench, 0, LOOP_DELAY)
    await bench.cycles(200)
    errors += await checked_capture(bench, loop, monitor, 0, False)

    await write_wide_mode(bench, 1)
    await bench.cycles(50)
    await write_wide_mode(bench, 0)
    await bench.cycles(200)
    errors += await checked_capture(bench, loop, monitor, 0, False)

    # The other pair's mode is not the selected transmitter's
    if bench.channels >= 4:
        await write_wide_mode(bench, 2)
        await bench.cycles(50)
        await write_wide_mode(bench, 0)
        await bench.cycles(200)
        errors += await checked_capture(bench, loop, monitor, 0, False, switch=False)
    monitor.stop()
    loop.stop()
    assert not errors, "; ".join(errors)
