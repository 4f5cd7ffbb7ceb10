import cocotb
import numpy as np

from model import align, control, lsq, signals
from model.control import Status
from tb_control import Bench
from tb_loop import LAT_TAP, LOOP_DELAY, Loop, Source, configure_channels, qam_loop

A0 = 68
LINEAR_DRIVE = 0.05
LINEAR_ADC = 8.0


async def read_window(bench, base, count):
    return [await bench.read(base + 4 * a) for a in range(count)]


def sign_extend_obs(word):
    """Observation ADC word {q[13:0], i[13:0]} as the memory window returns it, {q, i} of 16 bits."""
    i = word & 0x3FFF
    q = word >> 14 & 0x3FFF
    return (q | (0xC000 if q & 0x2000 else 0)) << 16 | (i | (0xC000 if i & 0x2000 else 0))


def find_window_start(loop, channel, ref, first_cycle):
    """Loop cycle c0 whose reference tap sample is ref[0], with the next words matching too."""
    probe = ref[:16]
    for c0 in range(first_cycle, loop.cycle):
        if all(loop.reference_tap(channel, c0 + a) == probe[a] for a in range(len(probe))):
            return c0
    return None


async def check_capture_memories(bench, loop, channel, length, first_cycle, delay):
    width = length + control.CAP_MARGIN
    ref = await read_window(bench, control.WIN_REF, width)
    obs = await read_window(bench, control.WIN_OBS, width)
    c0 = find_window_start(loop, channel, ref, first_cycle)
    assert c0 is not None, f"ch{channel}: reference memory matches no run of the reference tap"
    expected_ref = [loop.reference_tap(channel, c0 + a) for a in range(width)]
    bad_ref = [a for a in range(width) if ref[a] != expected_ref[a]]
    expected_obs = [sign_extend_obs(loop.obs_sent[c0 + a + delay][2]) for a in range(width)]
    bad_obs = [a for a in range(width) if obs[a] != expected_obs[a]]
    if bad_obs:
        for shift in range(-200, 201):
            if all(obs[a] == sign_extend_obs(loop.obs_sent[c0 + a + delay + shift][2]) for a in range(0, width, 7)):
                bench.log.error(f"observation memory matches the input {shift} cycles off the specified offset")
                break
    assert not bad_ref, f"ch{channel}: {len(bad_ref)} reference words differ, first at {bad_ref[0]}"
    assert not bad_obs, (f"ch{channel}: {len(bad_obs)} observation words differ, first at {bad_obs[0]}: "
                         f"{obs[bad_obs[0]]:#010x}, expected {expected_obs[bad_obs[0]]:#010x}")
    return c0, ref, obs


def hold_tdd_low(loop, channel, first, last):
    for k in range(first, last):
        loop.tdd_override[k] = loop.tdd_override.get(k, loop.tdd_words[loop.input_index(k)]) & ~(1 << channel)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_capture_each_channel(dut):
    """CAPTURE trig=now on every channel; both memories read back against the loop."""
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    await bench.write_reg("LEASE_TIMEOUT", 500)
    length = 256
    for ch in range(bench.channels):
        first = loop.cycle
        await bench.expect(control.capture(ch, length), Status.OK, 20000)
        assert int(dut.orx_sel.value) == ch and int(dut.orx_en.value) == 1, "switch not left on the channel"
        live = control.decode_status(await bench.read_reg("STATUS", ch))
        assert live["valid_capture"] == 1 and live["lease"] == 1 and live["aligned"] == 0, live
        await check_capture_memories(bench, loop, ch, length, first, LOOP_DELAY)
    loop.stop()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_capture_tdd_trigger(dut):
    """trig=tdd_on starts the window at the first reference sample with TDD high."""
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    ch = 3 % bench.channels
    length = 512

    rise = loop.cycle + 3000
    hold_tdd_low(loop, ch, loop.cycle, rise)
    first = loop.cycle
    await bench.expect(control.capture(ch, length, trig_tdd=True), Status.OK, 30000)
    c0, ref, _ = await check_capture_memories(bench, loop, ch, length, first, LOOP_DELAY)
    assert c0 == rise + LAT_TAP, f"window starts at tap cycle {c0}, first TDD-high tap sample at {rise + LAT_TAP}"
    loop.stop()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_capture_aborts(dut):
    """TDD off mid-capture, an observation gap and a wrong tag abort; a gap before the window does not."""
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    await bench.write_reg("WAIT_TIMEOUT", 40000)
    ch = 1 % bench.channels
    length = 1024
    width = length + control.CAP_MARGIN
    model = control.ControlModel(bench.channels)

    cases = [("tdd off", Status.CAPTURE_ABORT), ("gap", Status.CAPTURE_ABORT), ("tag", Status.CAPTURE_ABORT),
             ("last tag", Status.CAPTURE_ABORT), ("gap before", Status.OK), ("gap after", Status.OK),
             ("tag before", Status.OK), ("first gap", Status.CAPTURE_ABORT), ("last gap", Status.CAPTURE_ABORT)]
    errors = []
    for name, expected in cases:
        rise = loop.cycle + 2000
        hold_tdd_low(loop, ch, loop.cycle, rise)
        c0 = rise + LAT_TAP
        obs_first = c0 + LOOP_DELAY
        if name == "tdd off":
            hold_tdd_low(loop, ch, rise + 400, rise + 460)
        elif name == "gap":
            loop.gaps.add(obs_first + width // 2)
        elif name == "tag":
            loop.wrong_tags[obs_first + 100] = (ch + 1) % 8
        elif name == "last tag":
            loop.wrong_tags[obs_first + width - 1] = (ch + 2) % 8
        elif name == "gap before":
            loop.gaps.add(obs_first - 1)
        elif name == "gap after":
            loop.gaps.add(obs_first + width)
        elif name == "tag before":
            loop.wrong_tags[obs_first - 1] = (ch + 1) % 8
        elif name == "first gap":
            loop.gaps.add(obs_first)
        elif name == "last gap":
            loop.gaps.add(obs_first + width - 1)
        cmd = control.capture(ch, length, trig_tdd=True)
        status = model.execute(cmd, control.Outcome(capture="ok" if expected == Status.OK else "abort"))
        # TDD-high samples of the previous case are still on their way to the reference tap, and a
        # tdd_on trigger would start on them.
        await bench.cycles(LAT_TAP + 64)
        record = await bench.run(cmd, 40000)
        if record.status != status:
            errors.append(f"capture with {name}: {Status(record.status).name}, expected {Status(status).name}")
            model.execute(cmd, control.Outcome(capture="ok" if record.status == Status.OK else "abort"))
            await bench.cycles(3000)
            continue
        live = control.decode_status(await bench.read_reg("STATUS", ch))
        if live["valid_capture"] != (status == Status.OK):
            errors.append(f"{name}: STATUS {live}")
        if status != Status.OK:
            if live["lease"]:
                errors.append(f"{name}: lease kept after a failed capture")
            await bench.expect(control.align(ch, 8), Status.NO_CAPTURE)
        await bench.cycles(3000)
    assert not errors, "; ".join(errors)
    loop.stop()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_window_access_during_jobs(dut):
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    await bench.write_reg("WAIT_TIMEOUT", 30000)
    ch = 0

    # Capture waiting for its trigger
    hold_tdd_low(loop, ch, loop.cycle, loop.cycle + 4000)
    cmd = await bench.push(control.capture(ch, 1024, trig_tdd=True))
    await bench.cycles(400)
    for base in (control.WIN_REF, control.WIN_OBS + 0x100):
        assert await bench.read(base, error=True) == 0
    record = (await bench.collect(1, 40000))[0]
    assert record.tag == cmd.tag and record.status == Status.OK, record

    # Lease held and no job running: normal reads
    await bench.read(control.WIN_REF)
    await bench.read(control.WIN_OBS + 4 * 1000)

    # During ALIGN
    cmd = await bench.push(control.align(ch, 64))
    await bench.cycles(50)
    assert await bench.read(control.WIN_OBS, error=True) == 0
    record = (await bench.collect(1, 40000))[0]
    assert record.status == Status.OK, record

    # Writes to a window complete with an error
    await bench.write(control.WIN_REF + 8, 0x1234, error=True)
    await bench.write(control.WIN_COEF, 0x1234, error=True)
    loop.stop()


def linear_loop(bench, fraction=0.0, gain=1.0, zero_channel=None):
    source = Source(bench.channels, 16384)
    for c in range(bench.channels):
        source.set_channel(c, signals.qam16(16384, 0.2, seed=40 + c, periodic=True))
    if zero_channel is not None:
        source.set_channel(zero_channel, np.zeros(16384))
    return Loop(bench, source, LINEAR_DRIVE, fraction=fraction, gain=gain, taps=(1.0, 0.0, 0.0),
                adc_scale=LINEAR_ADC)


async def staged_coefficient(bench, ch, index=0):
    base = control.WIN_COEF + control.WIN_COEF_STRIDE * ch + control.COEF_POLY_SHADOW + 8 * index
    return complex(control.bits_f32(await bench.read(base)), control.bits_f32(await bench.read(base + 4)))


async def check_linear_fit(bench, ch, label, errors):
    """On a linear loop the aligned fit is unity gain on the envelopes the capture holds, and EP sits at the
    converter floor."""
    record = await bench.run(control.solve(ch), 400000)
    ep = await bench.ep(ch)
    bench.log.info(f"{label}: SOLVE {Status(record.status).name}, EP {ep:.3e}")
    if record.status != Status.OK or not ep < 1e-3:
        errors.append(f"{label}: SOLVE {Status(record.status).name}, EP {ep:.3e} (aligned EP is below 1e-3)")
        return
    count = bench.order * bench.depth
    coefs = np.array([await staged_coefficient(bench, ch, j) for j in range(count)])
    # The memory taps may take up a residual fraction of a sample, so only the sum of the taps is unity
    gains = lsq.tap_gains(coefs, np.linspace(0.0, 0.3, 7), bench.order, bench.depth).sum(axis=1)
    worst = np.abs(gains - 1.0).max()
    if worst > 0.01:
        errors.append(f"{label}: staged gain departs from unity by {worst:.4f} for envelopes up to 0.3")


async def align_case(bench, ch, lag, win, length=1024):
    """Program LOOP_DELAY so the true delay sits lag cycles from it, then CAPTURE and ALIGN."""
    await bench.write_reg("LOOP_DELAY", LOOP_DELAY - lag, ch)
    await bench.expect(control.capture(ch, length), Status.OK, 30000)
    return await bench.run(control.align(ch, win), 60000)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_alignment_lags(dut):
    """Integer lags across the window, on its edges, on the extra lags and beyond."""
    bench = Bench(dut)
    await bench.start()
    loop = linear_loop(bench)
    loop.start()
    await configure_channels(bench)
    ch = 0
    errors = []
    for lag in (0, 17, -23, 64, -64, 63, 65, -65, 66, -70, 100):
        expected = Status.OK if abs(lag) <= 64 else Status.ALIGN_RANGE
        record = await align_case(bench, ch, lag, 64)
        if record.status != expected:
            errors.append(f"lag {lag}: {Status(record.status).name}, expected {Status(expected).name}")
            continue
        if expected == Status.OK:
            await check_linear_fit(bench, ch, f"lag {lag}", errors)
    for lag, win in ((20, 8), (-9, 8), (8, 8), (-2, 1), (3, 1)):
        expected = Status.OK if abs(lag) <= win else Status.ALIGN_RANGE
        record = await align_case(bench, ch, lag, win)
        if record.status != expected:
            errors.append(f"lag {lag} win {win}: {Status(record.status).name}, expected {Status(expected).name}")
    assert not errors, "; ".join(errors)
    loop.stop()


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_alignment_fraction_gain_phase(dut):
    """Fractional delays and a complex loop gain are removed; EP stays at the linear floor."""
    bench = Bench(dut)
    await bench.start()
    errors = []
    loop = None
    for fraction, gain in ((0.25, 1.0), (0.5, 0.7), (-0.3, 0.5 * np.exp(1j * 2.0)), (0.1, 1.2 * np.exp(-1j * 0.6))):
        if loop is not None:
            loop.stop()
        loop = linear_loop(bench, fraction, gain)
        loop.start()
        await configure_channels(bench)
        record = await align_case(bench, 2 % bench.channels, 5, 64)
        if record.status != Status.OK:
            errors.append(f"fraction {fraction} gain {gain:.2f}: ALIGN {Status(record.status).name}")
            continue
        await check_linear_fit(bench, 2 % bench.channels, f"fraction {fraction} gain {gain:.2f}", errors)
    assert not errors, "; ".join(errors)
    loop.stop()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_alignment_zero_capture(dut):
    bench = Bench(dut)
    await bench.start()
    ch = 1 % bench.channels
    loop = linear_loop(bench, zero_channel=ch)
    loop.start()
    await configure_channels(bench)
    record = await align_case(bench, ch, 0, 64)
    assert record.status == Status.ALIGN_RANGE, f"ALIGN of a zero capture: {record}"
    await bench.expect(control.solve(ch), Status.NOT_ALIGNED)
    loop.stop()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_alignment_every_sample_left_out(dut):
    """EP_PEAK 0 leaves every sample of a capture out of the gain sums, so ALIGN ends with ALIGN_RANGE.
    The same capture aligns at the reset EP_PEAK."""
    bench = Bench(dut)
    await bench.start()
    ch = 3 % bench.channels
    loop = linear_loop(bench)
    loop.start()
    await configure_channels(bench)
    length = 256
    win = 8
    corr_len = control.GLOBAL["ALIGN_CORR_LEN"].reset
    min_peak = control.GLOBAL["ALIGN_MIN_PEAK"].reset
    reset_peak = control.GLOBAL["EP_PEAK"].reset

    await bench.write_reg("EP_PEAK", 0)
    record = await align_case(bench, ch, 0, win, length)
    width = length + control.CAP_MARGIN
    ref = await read_window(bench, control.WIN_REF, width)
    obs = await read_window(bench, control.WIN_OBS, width)
    image = align.CaptureImage.from_words(ref, obs, length)
    none = align.align(image, win, corr_len, min_peak, 0)
    found = align.align(image, win, corr_len, min_peak, reset_peak)
    bench.log.info(f"EP_PEAK 0: ALIGN {Status(record.status).name}, model {Status(none.status).name}; "
                   f"reset EP_PEAK: model lag {found.lag} mu {found.mu} gain {found.gain}")
    assert none.status == Status.ALIGN_RANGE and found.status == Status.OK
    assert record.status == none.status, f"ALIGN with EP_PEAK 0: {record}"
    await bench.expect(control.solve(ch), Status.NOT_ALIGNED)

    await bench.write_reg("EP_PEAK", reset_peak)
    record = await bench.run(control.align(ch, win), 60000)
    assert record.status == found.status, f"ALIGN at the reset EP_PEAK: {record}"
    loop.stop()
