import cocotb
import numpy as np

from model import align, control, lsq, pa, signals
from model.control import At, ControlModel, State, Status
from tb_control import Bench
from tb_loop import LOOP_DELAY, configure_channels, wait_loop
from tb_rounds import RepeatedRounds
from tb_wide_loop import (LAT_PORT_WIDE, LAT_TAP_WIDE, LOOP_DELAY_WIDE, SETTLE, WideChannel, combined_input,
                          pair_output, set_loop_delay, wide_loop, wide_source, write_wide_mode)

ROWS = 12288  # beats, so that the combined period is a whole number of symbols
WIDE_SPS = 6
RMS = 0.2
OBO_DB = 2.0
CAPTURE_LEN = 1024
WIN = 64
POLY_ROUNDS = 3
TABLE_ROUNDS_MAX = 4
MU_EXP = 9
SWEEPS = 4
ACLR_WINDOW = 8192  # samples of the transmitter
ACLR_GAIN_MIN = 20.0
ACLR_MODEL_TOLERANCE = 1.5
MODEL_MARGIN = 16  # samples ahead of a capture that fill the memory taps of the float model


def aclr(x):
    bandwidth = signals.occupied_bandwidth(WIDE_SPS, 0.5)
    return signals.aclr_db(x, bandwidth, bandwidth)


def source_sample(loop, tap_sample):
    """Index in the combined source period of the sample that is tap sample 2c + lane at the reference tap."""
    cycle, lane = divmod(tap_sample, 2)
    return 2 * loop.input_index(cycle - LAT_TAP_WIDE) + lane


def output_sample(loop, out_sample):
    """Index in the combined source period of the sample that left as combined output sample 2c + lane."""
    cycle, lane = divmod(out_sample, 2)
    return 2 * loop.input_index(cycle - LAT_PORT_WIDE) + lane


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def wide_aclr(dut):
    """A wide transmitter at 737.28 Msps on the requirements' PA with 16-QAM at six samples per symbol:
    three polynomial rounds, then table rounds to TRACKING, with ACLR at least 20 dB better than without
    predistortion and within 1.5 dB of the float model of the same structure."""
    bench = Bench(dut)
    await bench.start()
    combined = signals.qam16(2 * ROWS, RMS, sps_=WIDE_SPS, seed=3, periodic=True)
    source = wide_source(bench.channels, {0: combined}, length=ROWS)
    drive = pa.obo_drive(combined, OBO_DB)
    loop = wide_loop(bench, source, drive, (0,))
    loop.start()
    await configure_channels(bench, LOOP_DELAY, SETTLE)
    await write_wide_mode(bench, 1)
    await set_loop_delay(bench, 0, LOOP_DELAY_WIDE)
    await wait_loop(bench, loop, loop.cycle + ACLR_WINDOW // 2 + 2000)
    model = ControlModel(bench.channels, nodes=bench.nodes)
    chan = WideChannel(bench, loop, model, 0)
    c = model.chan[0]

    # Floating-point model of the same structure on the combined sequence and PA, adapted on the source
    # samples of every kept round
    x = combined_input(loop, 0)
    reference = lsq.JointLoop(pa.PowerAmplifier(drive).block, bench.order, bench.depth, capture=CAPTURE_LEN,
                              nodes=bench.nodes)

    def model_aclr(first):
        return aclr(np.roll(reference.output(x), -output_sample(loop, first))[:ACLR_WINDOW])

    async def window(first):
        while len(loop.wide_out[0]) < first + ACLR_WINDOW:
            await bench.cycles(64)
        return pair_output(loop, 0, first, first + ACLR_WINDOW)

    async def measured(first):
        return aclr(await window(first))

    def latest():
        return (len(loop.wide_out[0]) - ACLR_WINDOW) & ~1

    def rolled():
        sample = source_sample(loop, 2 * chan.capture_start + align.A0)
        return np.roll(x, MODEL_MARGIN - sample)

    first = latest()
    results = {"none": (await measured(first), model_aclr(first))}

    # Polynomial rounds, a rolled-back one repeated as firmware does
    verify = []
    rounds = RepeatedRounds(POLY_ROUNDS)
    while rounds.more():
        await chan.step(control.capture(0, CAPTURE_LEN, trig_tdd=True))
        await chan.step(control.align(0, WIN))
        start = rolled()
        await chan.step(control.solve(0))
        await chan.commit()
        record = await chan.verify()
        verify.append(Status(record.status).name)
        if record.status == Status.OK:
            reference.round(start, start=MODEL_MARGIN)
        rounds.record(record.status)
        await chan.check_status()
    await wait_loop(bench, loop, loop.cycle + ACLR_WINDOW // 2 + 400)
    first = latest()
    results["polynomial"] = (await measured(first), model_aclr(first))
    bench.log.info(f"polynomial rounds: VERIFY {verify}, {rounds.text()}, round {c.round}, converged {c.converged}")

    # Table rounds
    verify = []
    for _ in range(TABLE_ROUNDS_MAX):
        await chan.step(control.capture(0, CAPTURE_LEN, trig_tdd=True))
        await chan.step(control.align(0, WIN))
        start = rolled()
        await chan.lms(MU_EXP, SWEEPS)
        await chan.commit(At.NEXT_TDD)
        record = await chan.verify()
        verify.append(Status(record.status).name)
        if record.status == Status.OK:
            reference.table_round(start, 2.0 ** -MU_EXP, SWEEPS, start=MODEL_MARGIN)
        await chan.check_status()
        if c.state == State.TRACKING:
            break
    quiet = loop.cycle if chan.last_tdd_gap is None else max(loop.cycle, chan.last_tdd_gap[1] + LAT_PORT_WIDE + 400)
    await wait_loop(bench, loop, quiet + ACLR_WINDOW // 2 + 400)
    first = max(2 * quiet, latest())
    results["table"] = (await measured(first), model_aclr(first))
    bench.log.info(f"table rounds: VERIFY {verify}, {c.lut_version} kept, state {State(c.state).name}")
    for name, (seen, expected) in results.items():
        bench.log.info(f"ACLR {name}: {seen:.1f} dB, float model {expected:.1f} dB")

    errors = list(chan.errors)
    if rounds.given_up:
        errors.append(rounds.failure())
    gain = results["table"][0] - results["none"][0]
    if gain < ACLR_GAIN_MIN:
        errors.append(f"ACLR improved {gain:.1f} dB, target {ACLR_GAIN_MIN} dB")
    if abs(results["table"][0] - results["table"][1]) > ACLR_MODEL_TOLERANCE:
        errors.append(f"ACLR {results['table'][0]:.1f} dB after table adaptation, float model "
                      f"{results['table'][1]:.1f} dB")
    loop.stop()
    assert not errors, "; ".join(errors)
