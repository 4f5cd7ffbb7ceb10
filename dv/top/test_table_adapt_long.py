import pickle

import cocotb
import numpy as np

from model import align, control, lms, lsq, pa, signals
from model.build import LAT_TOTAL
from model.control import At, ControlModel, Outcome, State, Status
from tb_control import Bench
from tb_loop import LAT_TAP, AdaptingChannel, last_window, output_window, outputs_by_row, start_loop, wait_loop
from tb_rounds import RepeatedRounds
from tb_verify_trace import trace_folder

LATENCY = LAT_TOTAL
SOURCE_PERIOD = 16384
CAPTURE_LEN = 1024
WIN = 64
POLY_ROUNDS = 3
TABLE_ROUNDS_MAX = 4
MU_EXP = 9
SWEEPS = 4
ACLR_WINDOW = 8192
ACLR_GAIN_MIN = 20.0
ACLR_MODEL_TOLERANCE = 1.5
WINDOW_STARTS = 64  # ACLR windows logged over one source period after TRACKING

MODEL_MARGIN = 16  # source rows ahead of a capture that fill the memory taps of the float model

# Tracking rounds, short so that ten of them fit one run. The loop delay is programmed exactly, so win 8
# finds it.
POLY_LEN = 512
TABLE_LEN = 256
TRACK_WIN = 8
TRACK_SWEEPS = 1
TRACK_ROUNDS = 10

# The last table is adapted with a larger step, so that its output differs from the kept table's, and
# the PA takes stronger memory taps between its COMMIT and VERIFY. The float model then predicts an EP
# far above the rise limit. A table adapted on a changed PA and committed after the PA is restored
# proved no good stimulus, because its baseline is of the same size as the rise it causes.
LAST_MU = control.LMS_MU_MIN
LAST_SWEEPS = 4
WORSE_TAPS = (1.0, 0.45 + 0.3j, -0.25j)


def predicted_ep(loop, channel, coefs, table_words, order, depth, start=4096, length=1024):
    """EP of the loop in floating point with the given polynomial and gain table, on the present PA."""
    x = loop.source.x[:, channel]
    path = loop.paths[channel].pa
    u = lsq.actuator(lsq.gain_table(x, lms.words_to_complex(table_words)), coefs, order, depth)
    y = pa.PowerAmplifier(path.drive, path.taps).block(u)
    window = slice(start, start + length)
    return lsq.error_power(x[window], y[window] * lsq.normalise(x[window], y[window]), lsq.EP_PEAK)


def captured_row(chan):
    """Source row of analysis sample 0 of the channel's last aligned capture."""
    return chan.loop.input_index(chan.capture_start + align.A0 - LAT_TAP)


def rolled_source(chan, row):
    """The source rolled so that the given row lands at MODEL_MARGIN."""
    return np.roll(chan.loop.source.x[:, chan.ch], MODEL_MARGIN - row)


# THREE POLYNOMIAL ROUNDS AND TABLE ADAPTATION


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def test_table_aclr(dut):
    """Three polynomial rounds, then table rounds to TRACKING; ACLR against no predistortion and the float model."""
    bench = Bench(dut)
    loop = await start_loop(bench)
    ch = 2 % bench.channels
    model = ControlModel(bench.channels, nodes=bench.nodes)
    chan = AdaptingChannel(bench, loop, model, ch)
    c = model.chan[ch]

    # Floating-point model of the same structure on the same signal and PA. It adapts on the source
    # rows of every kept hardware round, because a fit on another capture window lands up to 3 dB away,
    # and delays the reference of each round by its fraction of a sample, as ALIGN does.
    x = loop.source.x[:, ch]
    reference = lsq.JointLoop(pa.PowerAmplifier(loop.paths[ch].pa.drive).block, bench.order, bench.depth,
                              capture=CAPTURE_LEN, nodes=bench.nodes)

    def model_aclr(first):
        row = loop.input_index(first - LATENCY)
        return signals.aclr_db(np.roll(reference.output(x), -row)[:ACLR_WINDOW])

    async def measured_aclr(first):
        return signals.aclr_db(await output_window(bench, loop, ch, first, ACLR_WINDOW))

    first = last_window(loop, ch, ACLR_WINDOW)
    aclr = {"none": (await measured_aclr(first), model_aclr(first))}

    # Polynomial rounds, a rolled-back one repeated as firmware does
    verify = []
    kept_rows = []
    rounds = RepeatedRounds(POLY_ROUNDS)
    while rounds.more():
        await chan.step(control.capture(ch, CAPTURE_LEN, trig_tdd=True))
        await chan.step(control.align(ch, WIN))
        row = captured_row(chan)
        await chan.step(control.solve(ch))
        await chan.commit()
        record = await chan.verify()
        verify.append(Status(record.status).name)
        if record.status == Status.OK:
            reference.round(rolled_source(chan, row), start=MODEL_MARGIN)
            kept_rows.append(("poly", row))
        rounds.record(record.status)
        await chan.check_status()
    await wait_loop(bench, loop, loop.cycle + ACLR_WINDOW + 200)
    first = last_window(loop, ch, ACLR_WINDOW)
    aclr["polynomial"] = (await measured_aclr(first), model_aclr(first))
    bench.log.info(f"polynomial rounds: VERIFY {verify}, {rounds.text()}, round {c.round}, converged {c.converged}, "
                   f"float model EPs {[f'{ep:.2e}' for ep in reference.eps]}")

    # Table rounds
    verify = []
    for _ in range(TABLE_ROUNDS_MAX):
        await chan.step(control.capture(ch, CAPTURE_LEN, trig_tdd=True))
        await chan.step(control.align(ch, WIN))
        row = captured_row(chan)
        await chan.lms(MU_EXP, SWEEPS)
        await chan.commit(At.NEXT_TDD)
        record = await chan.verify()
        verify.append(Status(record.status).name)
        if record.status == Status.OK:
            reference.table_round(rolled_source(chan, row), 2.0 ** -MU_EXP, SWEEPS, start=MODEL_MARGIN)
            kept_rows.append(("table", row))
        await chan.check_status()
        if c.state == State.TRACKING:
            break
    quiet = loop.cycle if chan.last_tdd_gap is None else max(loop.cycle, chan.last_tdd_gap[1] + LATENCY + 400)
    await wait_loop(bench, loop, quiet + ACLR_WINDOW)
    first = max(quiet, last_window(loop, ch, ACLR_WINDOW))
    aclr["table"] = (await measured_aclr(first), model_aclr(first))
    bench.log.info(f"table rounds: VERIFY {verify}, {c.lut_version} kept, state {State(c.state).name}")
    bench.log.info(f"LMS cycles from push to completion: {chan.lms_cycles}")
    for name, (seen, expected) in aclr.items():
        bench.log.info(f"ACLR {name}: {seen:.1f} dB, float model {expected:.1f} dB")
    bench.log.info(f"float model fractions {[f'{256 * f:.0f}/256' for f in reference.fractions]}")

    # The margin depends on where the window falls, so the final banks are also compared over window starts
    # spread across one source period. Only the window above is asserted.
    step = SOURCE_PERIOD // WINDOW_STARTS
    await wait_loop(bench, loop, first + SOURCE_PERIOD + ACLR_WINDOW)
    starts = [first + k * step for k in range(WINDOW_STARTS)]
    sweep = np.array([(await measured_aclr(start), model_aclr(start)) for start in starts])
    gap = sweep[:, 0] - sweep[:, 1]
    bench.log.info(f"ACLR at {WINDOW_STARTS} window starts: block {sweep[:, 0].min():.1f} to {sweep[:, 0].max():.1f} "
                   f"dB, float model {sweep[:, 1].min():.1f} to {sweep[:, 1].max():.1f} dB, block minus model "
                   f"{gap.min():+.2f} to {gap.max():+.2f} dB (mean {gap.mean():+.2f})")
    records = {"kept_rows": kept_rows, "drive": loop.paths[ch].pa.drive, "source": x,
               "first_rows": [loop.input_index(start - LATENCY) for start in starts], "sweep": sweep,
               "output": await output_window(bench, loop, ch, first, SOURCE_PERIOD + ACLR_WINDOW),
               "output_row": loop.input_index(first - LATENCY), "fractions": reference.fractions}
    with open(trace_folder() / "table_aclr.pickle", "wb") as file:
        pickle.dump(records, file)

    errors = list(chan.errors)
    if rounds.given_up:
        errors.append(rounds.failure())
    if c.state != State.TRACKING:
        errors.append(f"state {State(c.state).name} after {len(verify)} table rounds, EPs {c.kept_table_eps}")
    gain = aclr["table"][0] - aclr["none"][0]
    if gain < ACLR_GAIN_MIN:
        errors.append(f"ACLR improved {gain:.1f} dB, target {ACLR_GAIN_MIN} dB")
    if abs(aclr["table"][0] - aclr["table"][1]) > ACLR_MODEL_TOLERANCE:
        errors.append(f"ACLR {aclr['table'][0]:.1f} dB after table adaptation, float model {aclr['table'][1]:.1f} dB")
    loop.stop()
    assert not errors, "; ".join(errors)


# DESIGN REVIEW DR-6 WITH TABLE ADAPTATION


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def test_tracking_rounds(dut):
    """Ten tracking rounds of LMS, COMMIT and VERIFY without FAULT, then a table commit that VERIFY rolls back."""
    bench = Bench(dut)
    loop = await start_loop(bench)
    ch = 3 % bench.channels
    await bench.write_reg("IRQ_ENABLE", 1 << control.IRQ_FAULT)
    model = ControlModel(bench.channels, nodes=bench.nodes)
    chan = AdaptingChannel(bench, loop, model, ch)
    c = model.chan[ch]

    # Polynomial stage to convergence
    for _ in range(4):
        await chan.poly_round(POLY_LEN, TRACK_WIN)
        if c.converged:
            break
    assert c.converged, f"polynomial not converged after {c.round} kept rounds, EPs {c.kept_eps}"

    # Table rounds to TRACKING
    for _ in range(5):
        await chan.step(control.capture(ch, TABLE_LEN, trig_tdd=True))
        await chan.step(control.align(ch, TRACK_WIN))
        await chan.lms(MU_EXP, TRACK_SWEEPS)
        await chan.commit()
        await chan.verify()
        if c.state == State.TRACKING:
            break
    assert c.state == State.TRACKING, f"state {State(c.state).name} after table rounds, EPs {c.kept_table_eps}"

    # Ten rounds, each LMS on the capture of the VERIFY before it
    outcomes = []
    for number in range(TRACK_ROUNDS):
        if not model.capture_usable(ch):
            await chan.step(control.capture(ch, TABLE_LEN, trig_tdd=True))
            await chan.step(control.align(ch, TRACK_WIN))
        _, cycles = await chan.lms(MU_EXP, TRACK_SWEEPS, label=f"tracking round {number + 1}")
        await chan.commit()
        record = await chan.verify()
        live = await chan.check_status()
        outcomes.append((Status(record.status).name, State(live["state"]).name, f"{await bench.ep(ch):.2e}", cycles))
        assert live["state"] != State.FAULT and not live["fault"], f"round {number + 1}: {live}"
        assert not await bench.read_reg("IRQ_STATUS") >> control.IRQ_FAULT & 1, f"round {number + 1}: IRQ_FAULT"
        assert int(dut.irq.value) == 0, f"round {number + 1}: irq"
    bench.log.info(f"tracking rounds (VERIFY, state, EP, LMS cycles): {outcomes}")

    # Worse table: the kept table runs for a whole source period, then the last table is committed and
    # the PA changes before VERIFY
    kept = list(model.table_copy(ch))
    era_start = loop.cycle + 200
    await wait_loop(bench, loop, era_start + SOURCE_PERIOD + 500)
    if not model.capture_usable(ch):
        await chan.step(control.capture(ch, TABLE_LEN, trig_tdd=True))
        await chan.step(control.align(ch, TRACK_WIN))
    await chan.lms(LAST_MU, LAST_SWEEPS, label="last LMS")
    assert c.lut_staged and model.table_copy(ch, active=False) != control.UNKNOWN, "no table staged"
    good_taps = loop.paths[ch].pa.taps.copy()
    loop.set_pa(ch, taps=WORSE_TAPS)
    coefs = await chan.poly_coefs()
    worse = predicted_ep(loop, ch, coefs, model.table_copy(ch, active=False), bench.order, bench.depth)
    limit = model.rise_limit(c.staged_baseline)
    bench.log.info(f"last table: baseline {c.staged_baseline:.3e}, rise limit {limit:.3e}, "
                   f"float model EP with the changed PA {worse:.3e}")
    assert worse > limit, "the float model does not predict a rise above the limit, so the stimulus is wrong"

    era_end = loop.cycle
    await chan.commit()
    swapped = loop.cycle
    record = await bench.run(control.verify(ch), 400000)
    done = loop.cycle
    ep = await bench.ep(ch)
    modelled = model.execute(control.verify(ch), Outcome(ep=ep))
    loop.set_pa(ch, taps=good_taps)
    errors = list(chan.errors)
    if record.status != Status.ROLLED_BACK or modelled != Status.ROLLED_BACK:
        errors.append(f"VERIFY of the last table: seen {Status(record.status).name}, model {modelled.name} "
                      f"with EP {ep:.3e}, float model predicts {worse:.3e} above the limit {limit:.3e}")
    seen = await chan.table_words(control.COEF_LUT_ACTIVE)
    if seen != [tuple(w) for w in kept]:
        errors.append("active table after the rollback is not the table kept before the commit")
    await chan.check_status()

    # The output after VERIFY equals the output of the kept table for the same input rows, and the
    # output between the commit and VERIFY does not
    await wait_loop(bench, loop, done + LATENCY + 1800)
    kept_out = outputs_by_row(loop, ch, era_start + LATENCY, era_end + LATENCY)
    if era_end - era_start < SOURCE_PERIOD:
        errors.append(f"kept-table era of {era_end - era_start} cycles is shorter than the source period")
    after = outputs_by_row(loop, ch, done + LATENCY + 200, done + LATENCY + 1700)
    differ = [row for row, word in after.items() if kept_out.get(row) != word]
    if differ:
        errors.append(f"{len(differ)} of {len(after)} outputs after the rollback differ from the kept table's")
    between = outputs_by_row(loop, ch, swapped + 2 * LATENCY, done)
    changed = sum(1 for row, word in between.items() if kept_out.get(row) != word)
    if changed < len(between) // 2:
        errors.append(f"only {changed} of {len(between)} outputs changed while the worse table was active")
    loop.stop()
    assert not errors, "; ".join(errors)
