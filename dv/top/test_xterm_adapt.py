import cocotb
import numpy as np

from model import align, control, gmp, lsq, pa, signals
from model.control import At, ControlModel, State, Status
from model.gmp import Structure, Term
from tb_control import Bench
from tb_loop import (LAT_PORT, LAT_TAP, AdaptingChannel, Loop, Source, configure_channels, last_window, output_window,
                     read_capture, wait_loop)
from tb_rounds import RepeatedRounds

PAIRING_BASE = 0x080
COEF_CROSS_ACTIVE = 0x600
COEF_CROSS_SHADOW = 0x700
COEF_PAIRING_ACTIVE = 0x800
COEF_PAIRING_SHADOW = 0x804

CAPTURE_LEN = 1024
WIN = 64
LAMBDA_EXP = 20
FULL_SCALE = 0x8000
SOURCE_LEN = 16384
MODEL_MARGIN = 16  # source rows ahead of a capture that fill the history of the float model
ACLR_WINDOW = 8192
ACLR_GAIN_MIN = 20.0
ACLR_MODEL_TOLERANCE = 1.5
LSTSQ_TOLERANCE = 1e-3
CONDITION_MAX = 1e3
ROUND_BUDGET = 60000
XTERM_ROUND_BUDGET = 120000
SOLVE_TIMEOUT = 700000  # the solve of n = 52 takes about 447,000 cycles

# Pairing of the linearization runs: the lead and the first lag around the newest sample
LINEARIZATION_TERMS = (Term(True, 0, 1), Term(True, 0, -1))

# Filter ahead of the TWT for the second PA, which puts more memory in front of the nonlinearity
PRE_TAPS = (1.0, 0.3 + 0.15j, -0.1 + 0.08j)

# The lstsq captures need an observation whose envelope spreads over the whole range of the orthogonal
# set, so the source is white and uniform on the disc of full-scale radius and the PA is driven gently.
# The condition number rises tenfold when the peak of y~ falls from 1.0 to 0.96 of full scale, and on
# the loop's 16-QAM it lies above 1e4.
DISC_RADIUS = 1.0
LSTSQ_DRIVE = 0.15
LSTSQ_ADC_SCALE = 1.4


# BUILD AND REGISTERS


async def cross_terms(bench):
    return (await bench.read_reg("BUILD")) >> 20 & 7


def padded(terms, count):
    terms = list(terms)[:count]
    return tuple(terms + [Term()] * (count - len(terms)))


async def write_pairing(bench, model, channel, terms):
    word = gmp.pairing_word(terms)
    await bench.write(PAIRING_BASE + 4 * channel, word)
    model.write_pairing(channel, word)


async def read_pairs(bench, channel, offset, count):
    base = control.WIN_COEF + control.WIN_COEF_STRIDE * channel + offset
    words = [await bench.read(base + 4 * w) for w in range(2 * count)]
    values = np.array([control.bits_f32(w) for w in words])
    return values[0::2] + 1j * values[1::2]


async def staged_coefs(bench, channel, structure, active=False):
    """Memory and cross coefficients of one copy in the column order of model.gmp, and the whole cross
    array of the copy."""
    memory = await read_pairs(bench, channel, control.COEF_POLY_ACTIVE if active else control.COEF_POLY_SHADOW,
                              structure.order * structure.depth)
    count = len(structure.terms) * (structure.order - 1)
    cross = await read_pairs(bench, channel, COEF_CROSS_ACTIVE if active else COEF_CROSS_SHADOW, count)
    cross = cross.reshape(len(structure.terms), structure.order - 1)
    enabled = [cross[j] for j in structure.enabled]
    return np.concatenate([memory] + enabled), cross


# MODEL SELF-CHECK


def model_errors():
    """The float structure against itself, lstsq and the correlator's integer basis."""
    errors = []
    rng = np.random.default_rng(7)
    length = 3000

    def disc(count):
        return DISC_RADIUS * np.sqrt(rng.uniform(0, 1, count)) * np.exp(2j * np.pi * rng.uniform(0, 1, count))

    builds = ((5, 3, LINEARIZATION_TERMS), (5, 3, (Term(True, 2, 3), Term(True, 1, -1))),
              (7, 4, (Term(True, 0, -1), Term(True, 1, 1), Term(True, 3, 3), Term(True, 2, 2))),
              (3, 1, (Term(), Term(True, 0, 2))))
    for order, depth, terms in builds:
        structure = Structure(order, depth, terms)
        label = f"K {order} M {depth} pairing {gmp.pairing_word(terms):#010x}"
        x = disc(length)
        rows = slice(structure.history, length - structure.lead)

        # A record that is exactly the structure is recovered
        truth = gmp.identity_coefs(structure)
        truth += 0.05 * (rng.standard_normal(structure.size) + 1j * rng.standard_normal(structure.size))
        y = gmp.actuator(x, truth, structure)
        fitted = gmp.fit_rows(x, y, rows, structure, 1e-14)
        error = np.linalg.norm(fitted - truth) / np.linalg.norm(truth)
        if error > 1e-8:
            errors.append(f"{label}: fit of an exact structure is {error:.1e} from it")

        # Cholesky of the equilibrated normal equations against lstsq, with lambda
        fitted = gmp.fit_rows(x, y, rows, structure, 2.0 ** -LAMBDA_EXP)
        reference = lsq.lstsq_reference(gmp.basis(x, structure)[rows], y[rows], 2.0 ** -LAMBDA_EXP)
        error = np.linalg.norm(fitted - reference) / np.linalg.norm(reference)
        if error > 1e-9:
            errors.append(f"{label}: Cholesky {error:.1e} from lstsq")
        condition = gmp.condition(x, structure, rows)
        if condition > CONDITION_MAX:
            errors.append(f"{label}: disc stimulus has condition number {condition:.0f}")

        # Tables of the cross terms evaluate the same polynomial as the columns
        _, cross = gmp.split(truth, structure)
        tables = gmp.cross_tables(cross, order)
        for j in structure.enabled:
            nodes = np.arange(64) / 63
            q = lsq.envelope_polynomials(nodes, order)[:, 1:]
            if np.max(np.abs(tables[j] - q @ cross[j])) > 1e-12:
                errors.append(f"{label}: cross table {j} differs from its polynomial")
        if any(np.any(cross[j]) for j in range(len(terms)) if j not in structure.enabled):
            errors.append(f"{label}: a disabled term holds coefficients")

        # Integer basis of the correlator against the float basis. The CORDIC envelope error times the
        # slope of q_7 reaches about 6e-3, so the basis is held to 1e-2 and Horner alone to 1e-3.
        x_i = np.round(x.real * 32768).astype(np.int64)
        x_q = np.round(x.imag * 32768).astype(np.int64)
        r15 = gmp.envelope_q15(x_i, x_q)
        distance = np.max(np.abs(gmp.horner_q16(r15, order) / 65536 - lsq.envelope_polynomials(r15 / 32768, order)))
        if distance > 1e-3:
            errors.append(f"{label}: integer Horner {distance:.1e} from the float polynomials")
        b_i, b_q = gmp.fixed_basis(x_i, x_q, structure)
        distance = np.max(np.abs((b_i + 1j * b_q) / 32768 - gmp.basis((x_i + 1j * x_q) / 32768, structure))[rows])
        if distance > 1e-2:
            errors.append(f"{label}: integer basis {distance:.1e} from the float basis")
        fixed, condition = gmp.lstsq_fixed(x_i, x_q, x_i, x_q, rows, structure, 2.0 ** -LAMBDA_EXP)
        if abs(fixed[0] - 1.0) > 1e-4 or np.max(np.abs(fixed[1:])) > 1e-4:
            errors.append(f"{label}: lstsq of the identity on the integer basis gives {fixed[:3]}")

    # Leaving q_1 in a cross term makes R singular, because its column is a memory column
    structure = Structure(5, 3, LINEARIZATION_TERMS)
    x = disc(length)
    rows = slice(structure.history, length - structure.lead)
    columns = gmp.basis(x, structure)[rows]
    duplicate = np.hstack([columns, gmp.shifted(x, 0)[rows, None]])
    if np.linalg.matrix_rank(duplicate) == duplicate.shape[1]:
        errors.append("the q_1 column of a cross term at d = 0 is independent of the memory columns")

    # Pairing word and its checks
    terms = (Term(True, 3, -1), Term(False, 7, 3), Term(True, 0, 2), Term(True, 1, 1))
    word = gmp.pairing_word(terms)
    if word != 0x13213E77 or tuple(gmp.word_terms(word, 4)) != terms:
        errors.append(f"pairing word {word:#010x} does not round-trip")
    checks = {(Term(True, 0, 1), Term(True, 0, 1)): False, (Term(True, 0, 1), Term(False, 0, 1)): True,
              (Term(True, 3, 1),): False, (Term(True, 2, 0),): False, (Term(True, 2, -2),): False,
              (Term(True, 2, -1), Term(True, 2, 3)): True}
    for pairing, valid in checks.items():
        if gmp.pairing_valid(pairing, 3) != valid:
            errors.append(f"pairing {pairing} at M = 3 judged {not valid}")
    return errors


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_xterm_model(dut):
    """The float structure recovers an exact structure, equals lstsq, and matches the integer basis."""
    errors = model_errors()
    assert not errors, "; ".join(errors)


# SOLVER AGAINST LSTSQ


def disc_loop(bench, channel, seed=23):
    rng = np.random.default_rng(seed)
    source = Source(bench.channels, SOURCE_LEN)
    radius = DISC_RADIUS * np.sqrt(rng.uniform(0, 1, SOURCE_LEN))
    source.set_channel(channel, radius * np.exp(2j * np.pi * rng.uniform(0, 1, SOURCE_LEN)))
    return Loop(bench, source, LSTSQ_DRIVE, adc_scale=LSTSQ_ADC_SCALE)


def lstsq_pairings(order, depth, count):
    """Pairings for the lstsq check: the linearization pairing, the lead and largest lag on the oldest
    tap, one term enabled in the last slot, and every term of the build enabled."""
    last = depth - 1
    every = [Term(True, d, l) for d, l in ((0, -1), (last, 3), (min(1, last), 1), (last, 2))]
    pairings = [padded(LINEARIZATION_TERMS, count), padded((Term(True, last, 3), Term(True, last, -1)), count),
                tuple([Term()] * (count - 1) + [Term(True, last // 2, 2)])]
    if count > 2:
        pairings.append(padded(every, count))
    return pairings


async def lstsq_cases(dut, every_only=False):
    """One capture of channel 0, then a SOLVE for each pairing, each staged copy against lstsq. A SOLVE with
    every term of the largest build enabled takes about 450,000 cycles, so that build can ask for it alone."""
    bench = Bench(dut)
    await bench.start()
    count = await cross_terms(bench)
    assert count > 0, "the build has no cross terms"
    ch = 0
    loop = disc_loop(bench, ch)
    loop.start()
    await configure_channels(bench)

    # Nearly every disc sample lies above the reset EP_PEAK, which would leave EP at 0/0
    await bench.write_reg("EP_PEAK", FULL_SCALE)
    await wait_loop(bench, loop, 3000)
    model = ControlModel(bench.channels, nodes=bench.nodes)
    chan = AdaptingChannel(bench, loop, model, ch, ep_peak=FULL_SCALE)
    await chan.step(control.capture(ch, CAPTURE_LEN))
    await chan.step(control.align(ch, WIN))
    assert chan.aligned is not None, "the model finds no alignment of the disc capture"
    image, _ = await read_capture(bench, loop, ch, CAPTURE_LEN, chan.capture_pushed)
    alignment = align.align(image, WIN, chan.corr_len, chan.min_peak, chan.ep_peak)

    errors = []
    results = []
    pairings = lstsq_pairings(bench.order, bench.depth, count)
    for terms in pairings[-1:] if every_only else pairings:
        structure = Structure(bench.order, bench.depth, terms)
        word = gmp.pairing_word(terms)
        await write_pairing(bench, model, ch, terms)
        record = await chan.step(control.solve(ch, LAMBDA_EXP), timeout_cycles=SOLVE_TIMEOUT)
        if record.status != Status.OK:
            errors.append(f"pairing {word:#010x}: SOLVE {Status(record.status).name}")
            continue

        # The first SOLVEs after reset fit against the identity replica, so the target is x_al
        history = structure.history
        x_i, x_q, y_i, y_q = align.stream(image, alignment, -history, CAPTURE_LEN + history + 1)
        rows = slice(history, history + CAPTURE_LEN)
        expected, condition = gmp.lstsq_fixed(y_i, y_q, x_i, x_q, rows, structure, 2.0 ** -LAMBDA_EXP)
        seen, cross = await staged_coefs(bench, ch, structure)
        error = np.linalg.norm(seen - expected) / np.linalg.norm(expected)
        float_basis = lsq.lstsq_reference(gmp.basis((y_i + 1j * y_q) / 32768, structure)[rows],
                                          ((x_i + 1j * x_q) / 32768)[rows], 2.0 ** -LAMBDA_EXP)
        drift = np.linalg.norm(seen - float_basis) / np.linalg.norm(float_basis)
        results.append((word, structure.size, condition, error))
        bench.log.info(f"pairing {word:#010x}: n {structure.size}, condition {condition:.0f}, relative error "
                       f"{error:.2e} (float basis {drift:.2e})")
        if condition > CONDITION_MAX:
            errors.append(f"pairing {word:#010x}: capture condition number {condition:.0f}, the stimulus is wrong")
        elif error > LSTSQ_TOLERANCE:
            worst = int(np.argmax(np.abs(seen - expected)))
            errors.append(f"pairing {word:#010x}: relative error {error:.2e}, worst coefficient {worst} "
                          f"{seen[worst]:.6f} against {expected[worst]:.6f}")
        idle = [j for j in range(count) if not terms[j].enable and np.any(cross[j])]
        if idle:
            errors.append(f"pairing {word:#010x}: cross coefficients of disabled terms {idle} are not zero")
        shadow = await bench.read(control.WIN_COEF + control.WIN_COEF_STRIDE * ch + COEF_PAIRING_SHADOW)
        if shadow != word:
            errors.append(f"pairing {word:#010x}: shadow bank pairing reads {shadow:#010x}")
    loop.stop()
    assert not errors, "; ".join(errors)
    return results


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_solve_matches_lstsq(dut):
    """ILA with cross terms enabled against numpy.linalg.lstsq on a well-conditioned capture."""
    await lstsq_cases(dut)


# ILA ROUND CYCLES


async def round_cycles(bench, chan, terms):
    """Cycles from the push of CAPTURE to the record of SOLVE, with the completion FIFO polled every 16."""
    ch = chan.ch
    await write_pairing(bench, chan.model, ch, terms)
    commands = [control.capture(ch, CAPTURE_LEN, trig_tdd=True), control.align(ch, WIN),
                control.solve(ch, LAMBDA_EXP)]
    chan.capture_pushed = chan.loop.cycle
    start = bench.cycle
    for cmd in commands:
        await bench.push(cmd)
    while (await bench.queue_status())[1] < len(commands):
        await bench.cycles(16)
    cycles = bench.cycle - start
    for cmd in commands:
        record = await bench.pop()
        outcome = control.Outcome(ep=await bench.ep(ch)) if cmd.op == control.Op.SOLVE else None
        expected = chan.model.execute(cmd, outcome)
        assert record.tag == cmd.tag and record.status == expected, (
            f"pairing {gmp.pairing_word(terms):#010x}: {record}, model {Status(expected).name}")
    return cycles


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def test_round_cycles(dut):
    """One ILA round with two cross terms enabled under 120,000 cycles, with none under 60,000."""
    bench = Bench(dut)
    await bench.start()
    count = await cross_terms(bench)
    loop = qam_pair_loop(bench, 2 % bench.channels, 3 % bench.channels)
    loop.start()
    await configure_channels(bench)
    await wait_loop(bench, loop, 9000)
    model = ControlModel(bench.channels, nodes=bench.nodes)
    chan = AdaptingChannel(bench, loop, model, 2 % bench.channels)

    errors = []
    for terms, budget in ((padded((), count), ROUND_BUDGET), (padded(LINEARIZATION_TERMS, count), XTERM_ROUND_BUDGET)):
        structure = Structure(bench.order, bench.depth, terms)
        cycles = await round_cycles(bench, chan, terms)
        bench.log.info(f"{len(structure.enabled)} cross terms, n {structure.size}: {cycles} cycles from CAPTURE "
                       f"to commit-ready, budget {budget}")
        if cycles >= budget:
            errors.append(f"{len(structure.enabled)} cross terms: {cycles} cycles, budget {budget}")

        # The round must have fitted the terms it was timed with
        word = gmp.pairing_word(terms)
        shadow = await bench.read(control.WIN_COEF + control.WIN_COEF_STRIDE * chan.ch + COEF_PAIRING_SHADOW)
        coefs, cross = await staged_coefs(bench, chan.ch, structure)
        fitted = [j for j in range(count) if np.any(cross[j])]
        bench.log.info(f"pairing {word:#010x}: staged coefficient 0 {coefs[0]:.4f}, largest cross coefficient "
                       f"{np.max(np.abs(cross), initial=0.0):.4f}")
        if not np.any(coefs):
            errors.append(f"pairing {word:#010x}: every staged coefficient reads zero")
        if shadow != word or fitted != structure.enabled:
            errors.append(f"pairing {word:#010x}: the staged pairing reads {shadow:#010x} and terms {fitted} "
                          f"hold cross coefficients")
    loop.stop()
    assert not errors, "; ".join(errors)


# LINEARIZATION WITH AND WITHOUT CROSS TERMS


def qam_pair_loop(bench, cross_channel, plain_channel, pre_taps=(1.0,), seed=3):
    """The loop's 16-QAM with one signal on the two compared channels, so that their figures differ only
    by the structure."""
    source = Source(bench.channels, SOURCE_LEN)
    for c in range(bench.channels):
        source.set_channel(c, signals.qam16(SOURCE_LEN, 0.2, seed=seed + 101 * c, periodic=True))
    source.set_channel(plain_channel, source.x[:, cross_channel])
    drive = pa.obo_drive(source.x[:, cross_channel], 2.0, pre_taps=pre_taps)
    loop = Loop(bench, source, drive)
    for path in loop.paths:
        path.pa = pa.PowerAmplifier(drive, pa.MEMORY_TAPS, pre_taps)
    return loop


class Comparison:
    """Two channels adapted side by side, one with cross terms and one without, each beside its float
    model on the rows the block captured."""

    def __init__(self, bench, loop, count, cross_channel, plain_channel, pre_taps):
        assert cross_channel != plain_channel, "the comparison needs two channels"
        self.bench = bench
        self.loop = loop
        self.model = ControlModel(bench.channels, nodes=bench.nodes)
        self.terms = padded(LINEARIZATION_TERMS, count)
        self.lanes = {}
        amplifier = pa.PowerAmplifier(loop.paths[cross_channel].pa.drive, pa.MEMORY_TAPS, pre_taps)
        for name, channel, terms in (("cross", cross_channel, self.terms), ("plain", plain_channel, padded((), count))):
            structure = Structure(bench.order, bench.depth, terms)
            reference = gmp.GmpLoop(amplifier.block, structure, 2.0 ** -LAMBDA_EXP, CAPTURE_LEN, bench.nodes)
            self.lanes[name] = (AdaptingChannel(bench, loop, self.model, channel), reference, terms)
        self.aclr = {}

    def rows(self, chan):
        row = self.loop.input_index(chan.capture_start + align.A0 - LAT_TAP)
        return np.roll(self.loop.source.x[:, chan.ch], MODEL_MARGIN - row)

    async def start(self):
        for chan, _, terms in self.lanes.values():
            await write_pairing(self.bench, self.model, chan.ch, terms)

    async def poly_round(self, rounds):
        """One attempt on every lane whose count wants more, each counted by its own RepeatedRounds."""
        verdicts = {}
        for name, (chan, reference, _) in self.lanes.items():
            if not rounds[name].more():
                continue
            label = f"round {rounds[name].number} attempt {rounds[name].attempt}"
            await chan.step(control.capture(chan.ch, CAPTURE_LEN, trig_tdd=True))
            await chan.step(control.align(chan.ch, WIN))
            rows = self.rows(chan)
            await chan.step(control.solve(chan.ch, LAMBDA_EXP))
            await chan.commit()
            record = await chan.verify()
            verdicts[name] = f"{label} {Status(record.status).name}"
            if record.status == Status.OK:
                reference.round(rows, start=MODEL_MARGIN)

            # A rolled-back round is repeated from the bank that is active again
            rounds[name].record(record.status)
        return verdicts

    async def poly_rounds(self, count, label):
        """Polynomial rounds until every lane has kept count of them, or one gave up."""
        rounds = {name: RepeatedRounds(count) for name in self.lanes}
        while any(r.more() for r in rounds.values()):
            verdicts = await self.poly_round(rounds)
            self.bench.log.info(f"{label}: VERIFY {verdicts}")
        for name, (chan, _, _) in self.lanes.items():
            self.bench.log.info(f"{label}, {name} (ch{chan.ch}): {rounds[name].text()}")
            if rounds[name].given_up:
                chan.fail(f"{label}, {name} (ch{chan.ch}): {rounds[name].failure()}")
        return rounds

    async def table_round(self, mu_exp, sweeps):
        verdicts = {}
        for name, (chan, reference, _) in self.lanes.items():
            if chan.model.chan[chan.ch].state == State.TRACKING:
                continue
            await chan.step(control.capture(chan.ch, CAPTURE_LEN, trig_tdd=True))
            await chan.step(control.align(chan.ch, WIN))
            rows = self.rows(chan)
            await chan.lms(mu_exp, sweeps)
            await chan.commit(At.NOW)
            record = await chan.verify()
            verdicts[name] = Status(record.status).name
            if record.status == Status.OK:
                reference.table_round(rows, 2.0 ** -mu_exp, sweeps, start=MODEL_MARGIN)
        return verdicts

    async def check_banks(self, label):
        """The model's gain of the cross terms lies inside the ACLR tolerance on both PAs, so the active bank
        of each channel must also show that it holds its own pairing and cross coefficients."""
        for name, (chan, _, terms) in self.lanes.items():
            structure = Structure(self.bench.order, self.bench.depth, terms)
            word = gmp.pairing_word(terms)
            active = await self.bench.read(control.WIN_COEF + control.WIN_COEF_STRIDE * chan.ch + COEF_PAIRING_ACTIVE)
            _, cross = await staged_coefs(self.bench, chan.ch, structure, active=True)
            fitted = [j for j in range(len(terms)) if np.any(cross[j])]
            if active != word or fitted != structure.enabled:
                chan.fail(f"{label}, {name} (ch{chan.ch}): active pairing {active:#010x}, expected {word:#010x}, "
                          f"terms {fitted} hold cross coefficients")

    def tracking(self):
        return all(chan.model.chan[chan.ch].state == State.TRACKING for chan, _, _ in self.lanes.values())

    async def measure(self, label):
        await wait_loop(self.bench, self.loop, self.loop.cycle + ACLR_WINDOW + 400)
        first = min(last_window(self.loop, chan.ch, ACLR_WINDOW) for chan, _, _ in self.lanes.values())
        figures = {}
        for name, (chan, reference, _) in self.lanes.items():
            seen = signals.aclr_db(await output_window(self.bench, self.loop, chan.ch, first, ACLR_WINDOW))
            row = self.loop.input_index(first - LAT_PORT)
            x = self.loop.source.x[:, chan.ch]
            expected = signals.aclr_db(np.roll(reference.output(x), -row)[:ACLR_WINDOW])
            figures[name] = (seen, expected)
            self.bench.log.info(f"{label}, {name} (ch{chan.ch}): ACLR {seen:.1f} dB, float model {expected:.1f} dB")
        self.aclr[label] = figures

    def errors(self, final):
        """The targets on the figures of the final stage against those without predistortion."""
        errors = [message for chan, _, _ in self.lanes.values() for message in chan.errors]
        if final == "table":
            for name, (chan, _, _) in self.lanes.items():
                state = chan.model.chan[chan.ch].state
                if state != State.TRACKING:
                    errors.append(f"{name} (ch{chan.ch}): state {State(state).name} after the table rounds")
        none = self.aclr["none"]["cross"][0]
        seen, expected = self.aclr[final]["cross"]
        plain_seen, plain_expected = self.aclr[final]["plain"]
        if seen - none < ACLR_GAIN_MIN:
            errors.append(f"{final}: ACLR with cross terms improved {seen - none:.1f} dB, target {ACLR_GAIN_MIN} dB")
        if abs(seen - expected) > ACLR_MODEL_TOLERANCE:
            errors.append(f"{final}: ACLR with cross terms {seen:.1f} dB, float model {expected:.1f} dB")
        gain, model_gain = seen - plain_seen, expected - plain_expected
        self.bench.log.info(f"{final}: gain of the cross terms {gain:+.1f} dB, float model {model_gain:+.1f} dB")
        if abs(gain - model_gain) > ACLR_MODEL_TOLERANCE:
            errors.append(f"{final}: cross terms gain {gain:+.1f} dB over the channel without them, "
                          f"float model {model_gain:+.1f} dB")
        return errors


async def linearization(dut, pre_taps=(1.0,), tables=False, poly_rounds=3, table_rounds=4, mu_exp=9, sweeps=4):
    bench = Bench(dut)
    await bench.start()
    count = await cross_terms(bench)
    assert count >= 2, f"the linearization pairing needs two cross terms, the build has {count}"
    cross_channel, plain_channel = 2 % bench.channels, 3 % bench.channels
    loop = qam_pair_loop(bench, cross_channel, plain_channel, pre_taps)
    loop.start()
    await configure_channels(bench)
    comparison = Comparison(bench, loop, count, cross_channel, plain_channel, pre_taps)
    await comparison.start()
    await wait_loop(bench, loop, 9000)
    await comparison.measure("none")

    await comparison.poly_rounds(poly_rounds, "polynomial rounds")
    await comparison.measure("polynomial")
    await comparison.check_banks("polynomial rounds")
    final = "polynomial"
    if tables:
        for number in range(table_rounds):
            verdicts = await comparison.table_round(mu_exp, sweeps)
            bench.log.info(f"table round {number + 1}: VERIFY {verdicts}")
            if comparison.tracking():
                break
        await comparison.measure("table")
        final = "table"
    loop.stop()
    errors = comparison.errors(final)
    assert not errors, "; ".join(errors)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def test_xterm_three_rounds(dut):
    """Three polynomial rounds with and without cross terms on the requirements' PA, against the float model."""
    await linearization(dut)
