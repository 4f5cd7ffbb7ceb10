import cocotb
import numpy as np

from model import control, lsq
from model.build import LAT_TOTAL
from model.control import ControlModel, Op, Outcome, State, Status
from tb_control import Bench
from tb_loop import configure_channels, qam_loop

LATENCY = LAT_TOTAL
CAPTURE_LEN = 1024
STEADY_LEN = 512
POLY_NODES = 64
SAMPLE_ONE = 1 << 15
OUTPUT_MAX_ERROR = 16  # LSB, tables of 64 nodes against the exact polynomial
OUTPUT_RMS_ERROR = 4.0  # LSB
CHECK_SAMPLES = 2500
SOLVE_RESET_DELAY = 6000  # cycles into the SOLVE
EP_AGREEMENT = 4.0  # two first rounds on one PA
SETTLE_CYCLES = 9000  # loop start to the first capture


# HELPERS

def lane(word, channel):
    return word >> (32 * channel) & 0xFFFFFFFF


def to_complex(word):
    i = word & 0xFFFF
    q = word >> 16 & 0xFFFF
    i -= (i >> 15) << 16
    q -= (q >> 15) << 16
    return complex(i, q)


def input_word(loop, channel, cycle):
    row = loop.input_index(cycle)
    if not loop.source.valid[row, channel] or not loop.tdd_words[row] >> channel & 1:
        return 0
    return lane(loop.words[row], channel)


def node_gains(coefs, order, depth):
    """Tap gains at the 64 node envelopes, rounded to the 18-bit table format."""
    gains = lsq.tap_gains(coefs, np.arange(POLY_NODES) / (POLY_NODES - 1), order, depth)
    return (np.round(gains.real * SAMPLE_ONE) + 1j * np.round(gains.imag * SAMPLE_ONE)) / SAMPLE_ONE


def poly_output(v, coefs, order, depth):
    """Polynomial stage on the table nodes with linear interpolation, in LSB of the output."""
    nodes = node_gains(coefs, order, depth)
    r = np.minimum(np.abs(v), 1.0) * (POLY_NODES - 1)
    index = np.minimum(np.floor(r).astype(int), POLY_NODES - 2)
    frac = r - index
    u = np.zeros(len(v), dtype=complex)
    for m in range(depth):
        gain = nodes[index, m] * (1 - frac) + nodes[index + 1, m] * frac
        term = v * gain
        u[m:] += term[:len(v) - m]
    u = np.round(u.real * SAMPLE_ONE) + 1j * np.round(u.imag * SAMPLE_ONE)
    return np.clip(u.real, -SAMPLE_ONE, SAMPLE_ONE - 1) + 1j * np.clip(u.imag, -SAMPLE_ONE, SAMPLE_ONE - 1)


async def wait_loop(bench, loop, cycle):
    while loop.cycle < cycle:
        await bench.cycles(1 if cycle - loop.cycle < 64 else 64)


class Channel:
    """Commands of one channel with the control model alongside."""

    def __init__(self, bench, loop, model, channel):
        self.bench = bench
        self.loop = loop
        self.model = model
        self.ch = channel
        self.count = bench.order * bench.depth

    async def step(self, cmd, outcome=None, timeout_cycles=400000):
        record = await self.bench.run(cmd, timeout_cycles)
        outcome = outcome or Outcome()
        if cmd.op in (Op.SOLVE, Op.VERIFY):
            outcome.ep = await self.bench.ep(self.ch)
        expected = self.model.execute(cmd, outcome)
        assert record.status == expected, (f"ch{self.ch} {Op(cmd.op).name}: seen {Status(record.status).name}, "
                                           f"model {expected.name}")
        return record

    async def fit(self, length=CAPTURE_LEN):
        await self.step(control.capture(self.ch, length))
        await self.step(control.align(self.ch, 64))
        return await self.step(control.solve(self.ch))

    async def round(self, length=CAPTURE_LEN):
        await self.fit(length)
        await self.step(control.commit(self.ch))
        return await self.step(control.verify(self.ch))

    async def status(self):
        live = await self.bench.channel_status(self.ch)
        modelled = control.decode_status(self.model.chan[self.ch].status_word(self.model.buffer))
        assert live == modelled, f"ch{self.ch} STATUS {live}, model {modelled}"
        return live

    async def copy(self, offset, count):
        base = control.WIN_COEF + control.WIN_COEF_STRIDE * self.ch + offset
        return [await self.bench.read(base + 4 * w) for w in range(2 * count)]

    async def coefs(self, offset=control.COEF_POLY_ACTIVE):
        words = await self.copy(offset, self.count)
        values = [control.bits_f32(w) for w in words]
        return np.array(values[0::2]) + 1j * np.array(values[1::2])

    async def identity_errors(self):
        """Both polynomial copies and both table copies must read as identity."""
        one = control.f32_bits(1.0)
        errors = []
        poly = [one] + [0] * (2 * self.count - 1)
        table = [one, 0] * self.bench.nodes
        for name, offset, expected in (("polynomial active", control.COEF_POLY_ACTIVE, poly),
                                       ("polynomial shadow", control.COEF_POLY_SHADOW, poly),
                                       ("table active", control.COEF_LUT_ACTIVE, table),
                                       ("table shadow", control.COEF_LUT_SHADOW, table)):
            words = await self.copy(offset, len(expected) // 2)
            if words != expected:
                first = next(w for w in range(len(words)) if words[w] != expected[w])
                errors.append(f"{name} copy word {first} reads {words[first]:#010x}, identity {expected[first]:#010x}")
        return errors

    def passthrough_errors(self, first, last):
        loop = self.loop
        bad = [k for k in range(first, last)
               if lane(loop.tx_raw[k + LATENCY], self.ch) != input_word(loop, self.ch, k)]
        if bad:
            return [f"{len(bad)} of {last - first} samples from loop cycle {first} did not pass through, "
                    f"first at {bad[0]}"]
        return []

    def output_errors(self, coefs, first, last):
        """tx_out against the identity bank up to the swap and the committed coefficients after it."""
        loop = self.loop
        bench = self.bench
        lead = bench.depth
        v = np.array([to_complex(input_word(loop, self.ch, k)) for k in range(first - lead, last)]) / SAMPLE_ONE
        new = poly_output(v, coefs, bench.order, bench.depth)[lead:]
        old = np.round(v[lead:] * SAMPLE_ONE)
        seen = np.array([to_complex(lane(loop.tx_raw[k + LATENCY], self.ch)) for k in range(first, last)])
        on_old = np.abs(seen - old) == 0
        swap = int(np.argmin(on_old)) if not on_old.all() else len(seen)
        error = np.abs(seen[swap:] - new[swap:])
        errors = []
        if swap == 0 or swap > len(seen) - CHECK_SAMPLES:
            errors.append(f"swap at sample {swap} of the checked {len(seen)}")
            return errors
        worst = float(error.max())
        rms = float(np.sqrt(np.mean(error ** 2)))
        bench.log.info(f"ch{self.ch}: output on the committed bank from loop cycle {first + swap}, "
                       f"error max {worst:.1f} LSB, rms {rms:.2f} LSB")
        if worst > OUTPUT_MAX_ERROR or rms > OUTPUT_RMS_ERROR:
            errors.append(f"output after the commit differs from the model by up to {worst:.1f} LSB "
                          f"(rms {rms:.2f}), first at loop cycle {first + swap + int(np.argmax(error > 0))}")
        return errors

    async def checked_round(self, length=CAPTURE_LEN):
        """One round whose committed output is checked sample by sample before its VERIFY."""
        await self.fit(length)
        staged = await self.coefs(control.COEF_POLY_SHADOW)
        first = self.loop.cycle
        await self.step(control.commit(self.ch))
        await wait_loop(self.bench, self.loop, first + CHECK_SAMPLES + 2000)
        errors = self.output_errors(staged, first, self.loop.cycle - LATENCY - 10)
        if not np.array_equal(await self.coefs(), staged):
            errors.append("active copy after COMMIT is not the staged candidate")
        record = await self.step(control.verify(self.ch))
        return staged, record, errors


async def start_loop(dut):
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    await wait_loop(bench, loop, SETTLE_CYCLES)
    return bench, loop


def coefficient_distance(a, b):
    return float(np.max(np.abs(np.asarray(a) - np.asarray(b))))


def compare_first_rounds(bench, event, before, after, converged, ep_before, ep_after):
    """The first round after the event starts from identity, so it must verify like the first round
    after reset did. A replica left on the converged polynomial fits the wrong target."""
    near_first = coefficient_distance(after, before)
    near_converged = coefficient_distance(after, converged)
    bench.log.info(f"first round after {event}: {near_first:.3e} from the first round, {near_converged:.3e} "
                   f"from the converged polynomial, verified EP {ep_after:.3e} (first round {ep_before:.3e})")
    errors = []
    if not ep_before / EP_AGREEMENT <= ep_after <= ep_before * EP_AGREEMENT:
        errors.append(f"first round after {event} verified at EP {ep_after:.3e}, the first round at {ep_before:.3e}")
    return errors


# CLEAR AFTER CONVERGENCE

@cocotb.test(timeout_time=900, timeout_unit="ms")
async def test_clear_after_convergence(dut):
    """Three rounds, CLEAR, identity in every copy and on tx_out, then a round like the first one."""
    bench, loop = await start_loop(dut)
    model = ControlModel(bench.channels)
    chan = Channel(bench, loop, model, 1 % bench.channels)
    errors = []

    first_fit, _, found = await chan.checked_round()
    first_ep = await bench.ep(chan.ch)
    errors += found
    for _ in range(2):
        await chan.round()
    live = await chan.status()
    assert live["converged"], f"not converged after three rounds: {live}, EP {await bench.ep(chan.ch):.3e}"
    converged = await chan.coefs()

    await chan.step(control.clear(chan.ch))
    cleared_at = loop.cycle
    live = await chan.status()
    if live["state"] != State.IDLE or live["round"] or live["converged"] or live["lease"]:
        errors.append(f"STATUS after CLEAR {live}")
    if await bench.read_reg("EP", chan.ch) != 0:
        errors.append("EP not zero after CLEAR")
    errors += await chan.identity_errors()
    await wait_loop(bench, loop, cleared_at + LATENCY + 2200)
    errors += chan.passthrough_errors(cleared_at + 20, cleared_at + 2000)

    # The next round fits against the identity bank again, as the first one did
    again, record, found = await chan.checked_round()
    errors += found
    errors += compare_first_rounds(bench, "CLEAR", first_fit, again, converged, first_ep, await bench.ep(chan.ch))
    await chan.status()
    loop.stop()
    assert not errors, "; ".join(errors)


# RESET IN THE MIDDLE OF A SOLVE

@cocotb.test(timeout_time=900, timeout_unit="ms")
async def test_reset_during_solve(dut):
    """Reset while a SOLVE runs on a converged channel: no record, identity, then a fresh round."""
    bench, loop = await start_loop(dut)
    model = ControlModel(bench.channels)
    chan = Channel(bench, loop, model, 0)
    errors = []

    first_fit, _, found = await chan.checked_round()
    first_ep = await bench.ep(chan.ch)
    errors += found
    for _ in range(2):
        await chan.round()
    assert (await chan.status())["converged"], "not converged after three rounds"
    converged = await chan.coefs()

    await chan.step(control.capture(chan.ch, CAPTURE_LEN))
    await chan.step(control.align(chan.ch, 64))
    solve = await bench.push(control.solve(chan.ch))
    await bench.cycles(SOLVE_RESET_DELAY)
    queued, done, _ = await bench.queue_status()
    assert (queued, done) == (0, 0), f"SOLVE finished within {SOLVE_RESET_DELAY} cycles, make the delay shorter"
    await bench.reset()
    model.reset()
    reset_at = loop.cycle

    await configure_channels(bench)
    await bench.cycles(400)
    queued, done, _ = await bench.queue_status()
    if (queued, done) != (0, 0) or await bench.pop() is not None:
        errors.append(f"after reset: queue {queued}, records {done}, SOLVE tag {solve.tag}")
    live = await chan.status()
    if live != control.decode_status(0):
        errors.append(f"STATUS after reset {live}")
    errors += await chan.identity_errors()
    await wait_loop(bench, loop, reset_at + LATENCY + 2200)
    errors += chan.passthrough_errors(reset_at + 20, reset_at + 2000)

    again, record, found = await chan.checked_round()
    errors += found
    errors += compare_first_rounds(bench, "reset", first_fit, again, converged, first_ep, await bench.ep(chan.ch))
    await chan.status()
    loop.stop()
    assert not errors, "; ".join(errors)


# TEN ROUNDS ON A STEADY PA

@cocotb.test(timeout_time=900, timeout_unit="ms")
async def test_ten_rounds_no_fault(dut):
    """Rollbacks by VERIFY noise are allowed, FAULT never is."""
    bench, loop = await start_loop(dut)
    model = ControlModel(bench.channels)
    chan = Channel(bench, loop, model, 3 % bench.channels)
    await bench.write_reg("IRQ_ENABLE", 1 << control.IRQ_FAULT)
    outcomes = []
    for number in range(10):
        record = await chan.round(STEADY_LEN)
        live = await chan.status()
        outcomes.append((Status(record.status).name, live["round"], f"{await bench.ep(chan.ch):.2e}"))
        assert live["state"] != State.FAULT and not live["fault"], f"round {number + 1}: {live}"
        assert not await bench.read_reg("IRQ_STATUS") >> control.IRQ_FAULT & 1, f"round {number + 1}: IRQ_FAULT"
        assert int(dut.irq.value) == 0
    bench.log.info(f"VERIFY, rounds kept and EP after each round: {outcomes}")
    rollbacks = sum(1 for o in outcomes if o[0] == Status.ROLLED_BACK.name)
    assert (await chan.status())["round"] == 10 - rollbacks
    loop.stop()
