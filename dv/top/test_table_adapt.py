import cocotb
import numpy as np

from model import control, lms
from model.control import At, ControlModel, Outcome, State, Status
from model.fixed import binary32_to_coef
from tb_control import Bench
from tb_loop import AdaptingChannel, start_loop

# Short rounds keep the module inside its time budget. The loop delay is programmed exactly, so win 8
# finds it.
POLY_LEN = 512
TABLE_LEN = 256
WIN = 8
MU_EXP = 9
SWEEPS = 2


# MODEL SELF-CHECK


def synthetic_capture(rng, length, rms, nodes, gain):
    x = (rng.standard_normal(length) + 1j * rng.standard_normal(length)) * rms * 32768 / np.sqrt(2)
    x_i = np.clip(np.round(x.real), -32768, 32767).astype(np.int64)
    x_q = np.clip(np.round(x.imag), -32768, 32767).astype(np.int64)
    y = (x_i + 1j * x_q) * gain(np.abs(x_i + 1j * x_q) / 32768)
    return lms.lms_samples(x_i, x_q, np.round(y.real).astype(np.int64), np.round(y.imag).astype(np.int64), nodes)


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_lms_model(dut):
    """The bit-exact LMS of the model against a float64 loop, its update delay and count, and the conversion."""
    rng = np.random.default_rng(11)
    errors = []
    nodes = 16

    # Binary32 loop against float64, with a step large enough that the update delay shows
    samples = synthetic_capture(rng, 64, 0.35, nodes, lambda r: 0.8 + 0.3j - 0.2 * r)
    x = (samples.x_i + 1j * samples.x_q) / 32768
    e0 = (samples.e_i + 1j * samples.e_q) / 32768
    for mu_exp, sweeps in ((1, 3), (3, 2)):
        result = lms.adapt(samples, lms.identity_words(nodes), mu_exp, sweeps)
        table = lms.words_to_complex(result.table)
        distance = {}
        for delay in (0, 5, lms.LMS_UPDATE_DELAY, 7):
            ref = lms.adapt_float(x, e0, samples.node, samples.frac, np.ones(nodes), 2.0 ** -mu_exp, sweeps, delay)
            distance[delay] = float(np.max(np.abs(table - ref)))
        dut._log.info(f"mu 2^-{mu_exp}, {sweeps} sweeps: distance to float64 by update delay {distance}")
        if distance[lms.LMS_UPDATE_DELAY] > 1e-6:
            errors.append(f"mu 2^-{mu_exp}: binary32 loop {distance[6]:.2e} from float64")
        if min(distance[0], distance[5], distance[7]) < 100 * max(distance[6], 1e-9):
            errors.append(f"mu 2^-{mu_exp}: another update delay fits as well as six {distance}")
        if result.updates != 2 * len(samples) * sweeps:
            errors.append(f"{result.updates} node updates for {len(samples)} samples and {sweeps} sweeps")
        if result.operations != 7 * len(samples) * sweeps + nodes:
            errors.append(f"{result.operations} complex FMAs")
        if not np.array_equal(result.nodes, lms.table_nodes(result.table)):
            errors.append("fixed-point table is not the conversion of F")

    # A zero error leaves the identity table unchanged, bit for bit
    still = synthetic_capture(rng, 48, 0.3, nodes, lambda r: np.ones_like(r))
    result = lms.adapt(still, lms.identity_words(nodes), 1, 2)
    if result.table != lms.identity_words(nodes):
        errors.append("zero error changed the table")

    # Conversion to 18 bits
    cases = {0x3F800000: 32768, 0x38000000: 1, 0x37800000: 0, 0x37C00000: 1, 0x38400000: 2, 0x38A00000: 2,
             0xB8400000: -2, 0x40800000: 131071, 0xC0800000: -131072, 0x7F800000: 131071, 0xFF800000: -131072,
             0x7FC00000: 0, 0xFFC00001: 0, 0x80000000: 0}
    for word, expected in cases.items():
        if binary32_to_coef(word) != expected:
            errors.append(f"conversion of {word:#010x} gives {binary32_to_coef(word)}, expected {expected}")

    # Control model: checks, states, the rise test with its floor and the rollback of a table commit
    floor = 2.0 ** -12
    model = ControlModel(4, nodes=nodes, verify_margin=0.25, verify_floor=floor)
    aligned = (samples.x_i, samples.x_q, samples.x_i - samples.e_i, samples.x_q - samples.e_q)
    sequence = [
        (control.lms(0), Outcome(), Status.NOT_CONVERGED),
        (control.capture(0, 64), Outcome(), Status.OK),
        (control.align(0, 8), Outcome(), Status.OK),
        (control.solve(0), Outcome(ep=0.2), Status.OK),
        (control.commit(0), Outcome(), Status.OK),
        (control.verify(0), Outcome(ep=1e-3), Status.OK),
        (control.lms(0), Outcome(ep=1e-3), Status.NOT_CONVERGED),
        (control.solve(0), Outcome(ep=1e-3), Status.OK),
        (control.lms(0), Outcome(ep=1e-3), Status.NOT_CONVERGED),
        (control.commit(0), Outcome(), Status.OK),
        (control.verify(0), Outcome(ep=1.2e-3), Status.OK),
        (control.solve(0), Outcome(ep=1.2e-3), Status.OK),
        (control.lms(0), Outcome(ep=1.2e-3), Status.STATE),
        (control.commit(0), Outcome(), Status.OK),
        (control.verify(0), Outcome(ep=1.2e-3), Status.OK),
        (control.lms(0), Outcome(ep=1.2e-3, aligned=aligned), Status.OK),
        (control.solve(0), Outcome(ep=1.2e-3), Status.STATE),
        (control.commit(0), Outcome(), Status.OK),
        (control.verify(0), Outcome(ep=1.7e-3), Status.OK),  # kept by the floor alone
        (control.lms(0), Outcome(ep=1.7e-3, aligned=aligned), Status.OK),
        (control.commit(0), Outcome(), Status.OK),
        (control.verify(0), Outcome(ep=1.65e-3), Status.OK),
        (control.capture(0, 64), Outcome(), Status.OK),
        (control.align(0, 8), Outcome(), Status.OK),
        (control.lms(0), Outcome(ep=1.65e-3, aligned=aligned), Status.OK),
        (control.commit(0), Outcome(), Status.OK),
        (control.verify(0), Outcome(ep=1.65e-3 * 1.25 + floor + 1e-5), Status.ROLLED_BACK),
        (control.lms(0), Outcome(ep=1.65e-3), Status.STALE_CAPTURE),
        (control.commit(0), Outcome(), Status.NOTHING_STAGED),
        (control.verify(0), Outcome(ep=1.65e-3), Status.OK),
        (control.lms(0), Outcome(ep=1.65e-3, aligned=aligned), Status.OK),
        (control.commit(0), Outcome(), Status.OK),
        (control.verify(0), Outcome(ep=0.5e-3), Status.OK),
        (control.clear(0), Outcome(), Status.OK),
        (control.lms(0), Outcome(), Status.NOT_CONVERGED),
    ]
    states = []
    tables = []
    for cmd, outcome, expected in sequence:
        seen = model.execute(cmd, outcome)
        states.append(State(model.chan[0].state).name)
        tables.append(model.table_copy(0))
        if seen != expected:
            errors.append(f"step {len(states)} {control.Op(cmd.op).name}: model {Status(seen).name}, "
                          f"expected {expected.name}")
    wanted = ["IDLE"] * 4 + ["POLY"] * 13 + ["TABLE"] * 4 + ["TRACKING"] * 11 + ["TABLE", "IDLE", "IDLE"]
    if states != wanted:
        errors.append(f"states {states}")
    if tables[26] != tables[21] or tables[25] == tables[21]:
        errors.append("the rollback of a table commit did not restore the table before it")
    if tables[33] != lms.identity_words(nodes):
        errors.append("CLEAR did not restore the identity table")

    # The mu range, ALIGN_RANGE in VERIFY, a diverging table and a trip during LMS, on channel 1
    errors += singular_and_fault_cases(model, nodes, aligned)
    assert not errors, "; ".join(errors)


def diverging_capture(length, nodes):
    """x_al beyond full scale against an inverted observation: the table heads for a gain of about 5."""
    x_i = np.full(length, 40000, dtype=np.int64)
    x_q = np.zeros(length, dtype=np.int64)
    y_i = np.full(length, -(1 << 17), dtype=np.int64)
    return x_i, x_q, y_i, x_q.copy()


def singular_and_fault_cases(model, nodes, aligned):
    errors = []
    c = model.chan[1]
    sequence = [
        (control.lms(1, mu_exp=3), Outcome(), Status.BAD_COMMAND),
        (control.lms(1, mu_exp=4), Outcome(), Status.NOT_CONVERGED),
        (control.capture(1, 64), Outcome(), Status.OK),
        (control.align(1, 8), Outcome(), Status.OK),
        (control.solve(1), Outcome(ep=0.2), Status.OK),
        (control.commit(1), Outcome(), Status.OK),
        (control.verify(1), Outcome(ep=1e-3), Status.OK),
        (control.solve(1), Outcome(ep=1e-3), Status.OK),
        (control.commit(1), Outcome(), Status.OK),
        (control.verify(1), Outcome(align="range"), Status.ROLLED_BACK),
        (control.verify(1), Outcome(align="range"), Status.ALIGN_RANGE),
        (control.verify(1), Outcome(ep=1e-3), Status.OK),
        (control.solve(1), Outcome(ep=1e-3), Status.OK),
        (control.commit(1), Outcome(), Status.OK),
        (control.verify(1), Outcome(ep=1e-3), Status.OK),
        (control.lms(1, mu_exp=4, sweeps=4), Outcome(ep=1e-3, aligned=diverging_capture(64, nodes)), Status.SINGULAR),
        (control.commit(1), Outcome(), Status.NOTHING_STAGED),
        (control.capture(1, 64), Outcome(), Status.OK),
        (control.align(1, 8), Outcome(), Status.OK),
        (control.lms(1, mu_exp=4), Outcome(ep=1e-3, aligned=aligned, fault=True), Status.FAULT),
    ]
    rounds = []
    for number, (cmd, outcome, expected) in enumerate(sequence):
        seen = model.execute(cmd, outcome)
        rounds.append(c.round)
        if seen != expected:
            errors.append(f"channel 1 step {number + 1} {control.Op(cmd.op).name}: model {Status(seen).name}, "
                          f"expected {expected.name}")
        if number == 9 and (model.buffer.aligned or model.buffer.owner == 1 or c.round != 1):
            errors.append("a VERIFY rolled back on ALIGN_RANGE left the capture aligned, the lease held or the round")
        if number == 15:
            if c.last_lms is None or not c.last_lms.singular or c.lut_staged or model.buffer.owner == 1:
                errors.append("the diverging LMS was not SINGULAR with nothing staged and the lease ended")
            if model.table_copy(1, active=False) != lms.identity_words(nodes):
                errors.append("the diverging LMS wrote the shadow table")
            if not c.converged:
                errors.append("the SINGULAR LMS changed the converged flag")
    if c.state != State.FAULT or c.lut_staged or model.table_copy(1, active=False) != control.UNKNOWN:
        errors.append("a trip during LMS left the table staged or its shadow known")
    return errors


# TABLE ROUNDS


@cocotb.test(timeout_time=800, timeout_unit="ms")
async def test_table_rounds(dut):
    """Polynomial rounds to convergence, then LMS rounds to TRACKING; every table bit for bit against the model."""
    bench = Bench(dut)
    loop = await start_loop(bench)
    ch = 1 % bench.channels
    model = ControlModel(bench.channels, nodes=bench.nodes)
    chan = AdaptingChannel(bench, loop, model, ch)
    c = model.chan[ch]

    # LMS before convergence
    await chan.step(control.lms(ch, MU_EXP, SWEEPS))
    for _ in range(4):
        await chan.poly_round(POLY_LEN, WIN)
        await chan.check_status()
        if c.converged:
            break
        await chan.step(control.lms(ch, MU_EXP, SWEEPS))
    assert c.converged, f"polynomial not converged after {c.round} kept rounds, EPs {c.kept_eps}"

    # Table rounds, each committed at the next TDD edge
    states = []
    for _ in range(4):
        await chan.step(control.capture(ch, TABLE_LEN, trig_tdd=True))
        await chan.step(control.align(ch, WIN))
        await chan.lms(MU_EXP, SWEEPS)
        await chan.step(control.solve(ch))
        await chan.commit(At.NEXT_TDD)
        record = await chan.verify()
        states.append((Status(record.status).name, State(c.state).name))
        await chan.check_status()
        if c.state == State.TRACKING:
            break
    bench.log.info(f"table rounds (VERIFY, state): {states}, LMS cycles {chan.lms_cycles}")
    loop.stop()
    assert c.state == State.TRACKING, f"state {State(c.state).name}, table EPs {c.kept_table_eps}"
    assert not chan.errors, "; ".join(chan.errors)
