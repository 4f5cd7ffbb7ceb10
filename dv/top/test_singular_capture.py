from math import factorial

import cocotb
import numpy as np

from model import align, control, mag, pa, signals
from model.build import LAT_TOTAL
from model.control import GLOBAL, ControlModel, Outcome, Status
from model.fixed import saturate
from tb_control import Bench
from tb_loop import LOOP_DELAY, LAT_TAP, Loop, Source, configure_channels, input_word, obs_memory_word

ROWS = 16384
CAPTURE_LEN = 1024
WIN = 64
LAMBDA_EXP = 20
TONE_FREQUENCY = 0.0371  # cycles per sample

# The tone amplitude puts |x|^2 / 2^16 halfway between two integers, so the squared envelope of the
# search is the same integer on every sample, whatever the rounding of I and Q
TONE_AMPLITUDE = np.sqrt(65536 * 4000.5) / 32768

# The tone lies above the reset EP_PEAK on every sample, which would leave the ALIGN gain no samples. Its
# channel runs with EP_PEAK at full scale, where nothing is left out, as firmware would set it for a tone.
TONE_EP_PEAK = 0x8000

# Tone channel rows: TDD low, then zeros with TDD high, then the tone. A tdd_on capture pushed in the
# low part starts on the first zero row, so the tone comes on at analysis sample 100, inside the
# correlation length of the delay search.
TDD_LOW_ROWS = 1024
TONE_EDGE = align.A0 + 100
TONE_FIRST = TDD_LOW_ROWS + TONE_EDGE


# INDEPENDENT PIVOTS


def envelope_constants(order):
    return [[(-1) ** (l + k) * factorial(k + l) // (factorial(l - 1) * factorial(l + 1) * factorial(k - l))
             for l in range(1, k + 1)] for k in range(1, order + 1)]


def basis_columns(s_i, s_q, count, order, depth):
    """psi of the correlator on the basis signal of n = -(depth-1) .. count-1, one column per coefficient."""
    s_i = np.asarray(s_i, dtype=np.int64)
    s_q = np.asarray(s_q, dtype=np.int64)
    index, frac = mag.envelope(saturate(s_i, 16), saturate(s_q, 16), 64)
    r15 = ((4096 * index + frac) * 266305 + (1 << 20)) >> 21
    psi = []
    for c in envelope_constants(order):
        h = np.full(len(s_i), c[-1] << 16, dtype=np.int64)
        for value in reversed(c[:-1]):
            h = ((h * r15) >> 15) + (value << 16)
        part_i = saturate((s_i * h + (1 << 15)) >> 16, 18)
        part_q = saturate((s_q * h + (1 << 15)) >> 16, 18)
        psi.append((part_i + 1j * part_q) / 32768.0)
    columns = np.zeros((count, order * depth), dtype=complex)
    for k in range(order):
        for m in range(depth):
            columns[:, k * depth + m] = psi[k][depth - 1 - m:depth - 1 - m + count]
    return columns


def equilibrated_pivots(image, alignment, order, depth, lam):
    """Diagonal of R and the Cholesky pivots of D R D + lambda I, in double precision."""
    _, _, y_i, y_q = align.stream(image, alignment, first=1 - depth, count=image.length + depth - 1)
    columns = basis_columns(y_i, y_q, image.length, order, depth)
    r = columns.conj().T @ columns
    diagonal = np.real(np.diag(r))
    if np.any(diagonal < np.finfo(np.float32).tiny):
        return diagonal, None
    scale = 1.0 / np.sqrt(diagonal)
    equilibrated = r * np.outer(scale, scale)
    np.fill_diagonal(equilibrated, 1.0 + lam)
    return diagonal, np.real(np.diag(np.linalg.cholesky(equilibrated))) ** 2


# STIMULUS


def tone_rows():
    n = np.arange(ROWS)
    x = TONE_AMPLITUDE * np.exp(2j * np.pi * TONE_FREQUENCY * n)
    x[:TONE_FIRST] = 0.0
    return x


def singular_loop(bench, tone, qam=()):
    source = Source(bench.channels, ROWS)
    for c in range(bench.channels):
        source.set_channel(c, np.zeros(ROWS))
    for c in qam:
        source.set_channel(c, signals.qam16(ROWS, 0.2, seed=3 + 101 * c, periodic=True))
    source.set_channel(tone, tone_rows())
    source.tdd[:TDD_LOW_ROWS, tone] = 0

    # Drive of the QAM loop of the other benches
    drive = pa.obo_drive(signals.from_fixed(*signals.to_fixed(signals.qam16(ROWS, 0.2, seed=3, periodic=True))))
    return Loop(bench, source, drive)


class Channel:
    """Commands of one channel, each record against the control model, and its captures rebuilt from the
    loop records."""

    def __init__(self, bench, loop, model, channel, ep_peak=None):
        self.bench = bench
        self.loop = loop
        self.model = model
        self.ch = channel
        self.image = None
        self.alignment = None
        self.threshold = control.bits_f32(GLOBAL["SINGULAR_THRESHOLD"].reset)
        self.ep_peak = GLOBAL["EP_PEAK"].reset if ep_peak is None else ep_peak
        self.log = bench.log

    def expect(self, cmd, record, outcome=None):
        expected = self.model.execute(cmd, outcome or Outcome())
        assert record.tag == cmd.tag, f"record {record} for {cmd}"
        self.log.info(f"{record}, model {Status(expected).name}")
        assert record.status == expected, (f"ch{self.ch} {control.Op(cmd.op).name}: seen {Status(record.status).name}, "
                                           f"model {Status(expected).name}")
        return record

    async def run(self, cmd, outcome=None):
        record = await self.bench.run(cmd, 400000)
        self.expect(cmd, record, outcome)
        if cmd.op != control.Op.STATUS:
            await self.check_status()
        return record

    async def capture(self, trig_tdd=False):
        pushed = self.loop.cycle
        await self.run(control.capture(self.ch, CAPTURE_LEN, trig_tdd))
        self.image = await self.read_capture(pushed)
        self.alignment = align.align(self.image, WIN, GLOBAL["ALIGN_CORR_LEN"].reset,
                                     GLOBAL["ALIGN_MIN_PEAK"].reset, self.ep_peak)

    async def read_capture(self, since):
        """Both memories read in full and explained by one window start in the loop records."""
        width = CAPTURE_LEN + control.CAP_MARGIN
        ref = [await self.bench.read(control.WIN_REF + 4 * a) for a in range(width)]
        obs = [await self.bench.read(control.WIN_OBS + 4 * a) for a in range(width)]
        loop = self.loop
        for start in range(since, loop.cycle - width - LOOP_DELAY + 1):
            if any(loop.reference_tap(self.ch, start + a) != ref[a] for a in range(16)):
                continue
            if [loop.reference_tap(self.ch, start + a) for a in range(width)] != ref:
                continue
            sent = loop.obs_sent[start + LOOP_DELAY:start + LOOP_DELAY + width]
            if all(valid and tag == self.ch for valid, tag, _ in sent) and \
                    [obs_memory_word(data) for _, _, data in sent] == obs:
                self.log.info(f"ch{self.ch} capture starts at loop cycle {start}, source row "
                              f"{loop.input_index(start - LAT_TAP)}")
                return align.CaptureImage.from_words(ref, obs, CAPTURE_LEN)
        raise AssertionError(f"ch{self.ch}: the capture memories match no window of the loop records")

    async def align(self):
        outcome = Outcome(align="ok" if self.alignment.status == align.ALIGN_OK else "range")
        return await self.run(control.align(self.ch, WIN), outcome)

    def singular(self):
        """SOLVE outcome from the equilibrated pivots of the aligned capture."""
        if self.alignment.status != align.ALIGN_OK:
            return False
        bench = self.bench
        diagonal, pivots = equilibrated_pivots(self.image, self.alignment, bench.order, bench.depth,
                                               2.0 ** -LAMBDA_EXP)
        if pivots is None:
            self.log.info(f"ch{self.ch}: zero diagonal in R, {diagonal}")
            return True
        self.log.info(f"ch{self.ch}: least pivot {pivots.min():.3e} at column {pivots.argmin()}, "
                      f"threshold {self.threshold:.3e}")
        return bool(pivots.min() < self.threshold)

    def solve_outcome(self, ep):
        return Outcome(ep=ep, singular=self.singular())

    async def solve(self):
        cmd = control.solve(self.ch, LAMBDA_EXP)
        record = await self.bench.run(cmd, 400000)
        outcome = self.solve_outcome(await self.bench.ep(self.ch))
        self.check_ep(record, outcome.ep)
        self.expect(cmd, record, outcome)
        await self.check_status()
        return record

    def check_ep(self, record, ep):
        if record.status not in (Status.OK, Status.SINGULAR, Status.ROLLED_BACK):
            return
        expected = align.error_power(*align.stream(self.image, self.alignment), peak=self.ep_peak)
        assert abs(ep - expected) <= 1e-5 * expected, f"ch{self.ch} EP {ep:.6e}, model {expected:.6e}"

    async def check_status(self):
        await self.run(control.status(self.ch))
        seen = await self.bench.read_reg("SNAP_STATUS", self.ch)
        expected = self.model.chan[self.ch].snap_status
        assert seen == expected, (f"ch{self.ch} SNAP_STATUS {control.decode_status(seen)}, "
                                  f"model {control.decode_status(expected)}")
        snap_ep = control.bits_f32(await self.bench.read_reg("SNAP_EP", self.ch))
        assert snap_ep == self.model.chan[self.ch].snap_ep, f"ch{self.ch} SNAP_EP {snap_ep:.6e}"
        live = await self.bench.read_reg("STATUS", self.ch)
        assert live == expected, f"ch{self.ch} STATUS {control.decode_status(live)}"
        return control.decode_status(seen)

    async def copies(self):
        """Polynomial and table copies, active and shadow, as the coefficient window reads them."""
        base = control.WIN_COEF + control.WIN_COEF_STRIDE * self.ch
        words = {}
        coefs = 2 * self.bench.order * self.bench.depth
        for name, offset, count in (("poly active", control.COEF_POLY_ACTIVE, coefs),
                                    ("poly shadow", control.COEF_POLY_SHADOW, coefs),
                                    ("table active", control.COEF_LUT_ACTIVE, 2 * self.bench.nodes),
                                    ("table shadow", control.COEF_LUT_SHADOW, 2 * self.bench.nodes)):
            words[name] = [await self.bench.read(base + offset + 4 * w) for w in range(count)]
        return words

    def identity_copies(self):
        one = control.f32_bits(1.0)
        coefs = 2 * self.bench.order * self.bench.depth
        poly = [one] + [0] * (coefs - 1)
        table = [one, 0] * self.bench.nodes
        return {"poly active": poly, "poly shadow": poly, "table active": table, "table shadow": table}


async def wait_row(bench, loop, first, last):
    """Waits until the source row presented to the channels lies in first .. last - 1."""
    while not first <= loop.input_index(loop.cycle) < last:
        await bench.cycles(16)


def identity_output(loop, channel, first, last):
    """Cycles of first .. last - 1 whose output differs from the input an identity channel passes through."""
    return [k for k in range(first, last)
            if loop.tx_raw[k] >> (32 * channel) & 0xFFFFFFFF != input_word(loop, channel, k - LAT_TOTAL)]


async def constant_tone(bench, loop, chan, errors):
    """A tone of constant envelope, which the search cannot align."""
    ch = chan.ch
    await wait_row(bench, loop, TONE_FIRST + 256, ROWS - 4096)
    await chan.capture()
    v, _, _ = align.covariances(chan.image, GLOBAL["ALIGN_CORR_LEN"].reset, WIN)
    if v != 0 or chan.alignment.status != align.ALIGN_RANGE:
        errors.append(f"ch{ch} tone: the model gives V = {v} and status {chan.alignment.status}, the case needs "
                      f"V = 0 and ALIGN_RANGE")
    await chan.align()
    await chan.run(control.solve(ch, LAMBDA_EXP))
    await chan.run(control.commit(ch))


async def tone_switched_on(bench, loop, chan, errors):
    """The tone switched on inside the correlation length, which aligns and leaves a singular matrix."""
    ch = chan.ch
    await wait_row(bench, loop, 96, TDD_LOW_ROWS - 512)
    await chan.capture(trig_tdd=True)
    singular = chan.singular()
    if chan.alignment.status != align.ALIGN_OK or not singular:
        errors.append(f"ch{ch} tone switched on: the model aligns with status {chan.alignment.status} and the "
                      f"pivots give SINGULAR {singular}, the case needs OK and SINGULAR")
    await chan.align()


async def zero_capture(bench, loop, chan):
    ch = chan.ch
    await chan.capture()
    assert chan.alignment.status == align.ALIGN_RANGE, f"ch{ch} zero capture: the model aligns it"
    await chan.align()
    await chan.run(control.solve(ch, LAMBDA_EXP))
    await chan.run(control.commit(ch))


async def unchanged(chan, before, first, errors):
    """Identity copies before and after, the output equal to the input and no round in STATUS."""
    ch = chan.ch
    await chan.bench.cycles(LAT_TOTAL + 64)
    last = chan.loop.cycle - 1
    after = await chan.copies()
    status = control.decode_status(await chan.bench.read_reg("STATUS", ch))
    if status["state"] != control.State.IDLE or status["round"] != 0 or status["poly_staged"]:
        errors.append(f"ch{ch} STATUS {status}, IDLE with no round and nothing staged expected")
    identity = chan.identity_copies()
    for name in before:
        if before[name] != identity[name] or after[name] != identity[name]:
            errors.append(f"ch{ch} {name} copy is not identity before and after")
    wrong = identity_output(chan.loop, ch, first, last)
    if wrong:
        errors.append(f"ch{ch}: {len(wrong)} output samples of cycles {first} .. {last - 1} differ from the "
                      f"identity channel, first at cycle {wrong[0]}")
    chan.log.info(f"ch{ch}: copies identity and output equal to the input over {last - first} cycles")


# TESTS


@cocotb.test(timeout_time=1200, timeout_unit="ms")
async def single_tone_and_zero_capture(dut):
    """A constant-envelope tone ends at ALIGN, a tone switched on in the capture ends SINGULAR, a zero
    capture ends at ALIGN; nothing is staged or committed and the channel stays identity."""
    bench = Bench(dut)
    await bench.start()
    tone, zero = 1 % bench.channels, 3 % bench.channels
    loop = singular_loop(bench, tone)
    loop.start()
    await configure_channels(bench)
    await bench.write_reg("EP_PEAK", TONE_EP_PEAK)
    model = ControlModel(bench.channels, nodes=bench.nodes)
    errors = []

    # Tone
    chan = Channel(bench, loop, model, tone, TONE_EP_PEAK)
    before = await chan.copies()
    first = loop.cycle
    await constant_tone(bench, loop, chan, errors)
    await tone_switched_on(bench, loop, chan, errors)
    await chan.solve()
    await chan.run(control.commit(tone))
    await unchanged(chan, before, first, errors)

    # Zero capture
    chan = Channel(bench, loop, model, zero, TONE_EP_PEAK)
    first = loop.cycle
    before = await chan.copies()
    await zero_capture(bench, loop, chan)
    await unchanged(chan, before, first, errors)
    loop.stop()
    assert not errors, "; ".join(errors)


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def singular_flag_per_channel(dut):
    """The same cases on two other channels while channel 2 fits and commits a QAM capture;
    the SINGULAR of one channel leaves the other's candidate staged and committed."""
    bench = Bench(dut)
    await bench.start()
    tone, zero, normal = 3 % bench.channels, 0, 2 % bench.channels
    loop = singular_loop(bench, tone, qam=(normal,))
    loop.start()
    await configure_channels(bench)
    model = ControlModel(bench.channels, nodes=bench.nodes)
    errors = []
    singular = Channel(bench, loop, model, tone, TONE_EP_PEAK)
    adapting = Channel(bench, loop, model, normal)
    before = await singular.copies()
    first = loop.cycle

    # Tone, then the tone switched on, aligned
    await bench.write_reg("EP_PEAK", TONE_EP_PEAK)
    await constant_tone(bench, loop, singular, errors)
    await tone_switched_on(bench, loop, singular, errors)

    # SOLVE of the tone and CAPTURE of the QAM channel together
    solve = await bench.push(control.solve(tone, LAMBDA_EXP))
    pushed = loop.cycle
    capture = await bench.push(control.capture(normal, CAPTURE_LEN))
    records = await bench.collect(2, 400000)
    if [r.tag for r in records] != [solve.tag, capture.tag]:
        errors.append(f"records {', '.join(str(r) for r in records)}, SOLVE first as the lease requires")
    by_tag = {r.tag: r for r in records}
    outcome = singular.solve_outcome(await bench.ep(tone))
    singular.check_ep(by_tag[solve.tag], outcome.ep)
    singular.expect(solve, by_tag[solve.tag], outcome)
    adapting.expect(capture, by_tag[capture.tag])
    await singular.check_status()
    await adapting.check_status()
    adapting.image = await adapting.read_capture(pushed)
    adapting.alignment = align.align(adapting.image, WIN, ep_peak=adapting.ep_peak)

    # EP_PEAK back at the QAM level, written once both records are in so that no pass runs across it
    await bench.write_reg("EP_PEAK", adapting.ep_peak)
    await adapting.align()
    await adapting.solve()

    # Both COMMITs together
    commits = [await bench.push(control.commit(c)) for c in (normal, tone)]
    records = {r.tag: r for r in await bench.collect(2, 100000)}
    adapting.expect(commits[0], records[commits[0].tag])
    singular.expect(commits[1], records[commits[1].tag])
    status = await adapting.check_status()
    if status["state"] != control.State.POLY or status["round"] != 1:
        errors.append(f"ch{normal} after its COMMIT: {status}")
    await singular.check_status()
    await unchanged(singular, before, first, errors)

    # Zero capture after the QAM channel's commit
    chan = Channel(bench, loop, model, zero)
    before = await chan.copies()
    first = loop.cycle
    await zero_capture(bench, loop, chan)
    await adapting.check_status()
    await singular.check_status()
    await unchanged(chan, before, first, errors)
    loop.stop()
    assert not errors, "; ".join(errors)
