import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "params"))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402

from model import align, control, gmp, lsq  # noqa: E402
from model.build import COEF_ONE, COEF_W, POLY_NODES, XTERM_LAG_MAX, XTERM_LEAD  # noqa: E402
from model.control import ControlModel, Status  # noqa: E402
from model.gmp import Structure, Term  # noqa: E402
from model.lut import interpolate, round_saturate  # noqa: E402
from model.mag import envelope  # noqa: E402
from params_tests import DRIVE, SETTLE, SOURCE_LEN, channel_pa, white_signal  # noqa: E402
from tb_control import Bench  # noqa: E402
from tb_loop import LOOP_DELAY, AdaptingChannel, Loop, Source, configure_channels, read_capture  # noqa: E402
from test_xterm_adapt import COEF_PAIRING_ACTIVE, COEF_PAIRING_SHADOW, padded, staged_coefs, write_pairing  # noqa: E402

CAPTURE_LEN = 256
ALIGN_WIN = 8
LAMBDA_EXP = 20
GAP_SHARE = 0.1
GAP_SEED = 37
FULL_SCALE = 0x8000
VERIFY_MARGIN = 1e38  # no rollback, the VERIFY only has to complete
LSTSQ_TOLERANCE = 1e-3
CONDITION_MAX = 1e3
SOLVE_TIMEOUT = 600000


# STIMULUS AND START


def cross_bank_terms(count):
    """Term 1 with d = 0 and l = +1 behind a disabled term 0, or term 0 where the build has one term."""
    terms = [Term()] * count
    terms[min(1, count - 1)] = Term(True, 0, 1)
    return tuple(terms)


async def started(dut, channel=0):
    """The loop of the parameter benches with a tenth of the transmit cycles left empty."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(GAP_SEED)
    source = Source(bench.channels, SOURCE_LEN)
    for c in range(bench.channels):
        source.set_channel(c, white_signal(SOURCE_LEN, 500 + 17 * c))
        source.valid[:, c] = rng.random(SOURCE_LEN) >= GAP_SHARE
    loop = Loop(bench, source, DRIVE)
    for c in range(bench.channels):
        drive, taps = channel_pa(c)
        loop.set_pa(c, drive=drive, taps=taps)
    loop.start()
    await configure_channels(bench, LOOP_DELAY, SETTLE)
    await bench.write_reg("EP_PEAK", FULL_SCALE)
    await bench.write_reg("VERIFY_MARGIN", control.f32_bits(VERIFY_MARGIN))
    model = ControlModel(bench.channels, verify_margin=VERIFY_MARGIN, nodes=bench.nodes)
    chan = AdaptingChannel(bench, loop, model, channel, ep_peak=FULL_SCALE)
    await bench.cycles(2000)
    return bench, loop, chan


# REPLICA OF A BANK


def node_words(gains):
    """Gains at the table nodes as the solver writes them: times 2^15, rounded to nearest even and
    saturated to 18 bits, (re, im) per node."""
    top = (1 << (COEF_W - 1)) - 1
    scaled = np.round(np.asarray(gains) * COEF_ONE)
    parts = [np.clip(scaled.real, -top - 1, top), np.clip(scaled.imag, -top - 1, top)]
    return np.stack(parts, axis=-1).astype(np.int64)


def bank_tables(memory, cross, structure):
    """Memory tap tables and the tables of the enabled cross terms of a polynomial copy."""
    nodes = np.arange(POLY_NODES) / (POLY_NODES - 1)
    gains = lsq.tap_gains(memory, nodes, structure.order, structure.depth)
    taps = [node_words(gains[:, m]) for m in range(structure.depth)]
    tables = gmp.cross_tables(cross, structure.order)
    return taps, {j: node_words(tables[j]) for j in structure.enabled}


def replica_output(image, taps, terms, structure):
    """Replica actuator on the reference memory, r(a) at every address."""
    x_i, x_q = image.ref_i, image.ref_q
    index, frac = envelope(x_i, x_q, POLY_NODES)
    products = [(m, m, taps[m]) for m in range(structure.depth)]
    for j, table in terms.items():
        term = structure.terms[j]
        products.append((term.delay, term.delay + term.offset, table))
    acc_i = np.zeros(len(x_i), dtype=np.int64)
    acc_q = np.zeros(len(x_i), dtype=np.int64)
    for data_delay, envelope_delay, table in products:
        g_i, g_q = interpolate(table, gmp.shifted(index, envelope_delay), gmp.shifted(frac, envelope_delay))
        d_i, d_q = gmp.shifted(x_i, data_delay), gmp.shifted(x_q, data_delay)
        acc_i += d_i * g_i - d_q * g_q
        acc_q += d_i * g_q + d_q * g_i
    r_i, r_q, _ = round_saturate(acc_i, acc_q)
    return r_i, r_q


# CAPTURE AND REFERENCE FITS


class AlignedCapture:
    """x_al and y~ of the capture, from XTERM_LAG_MAX + M - 1 samples ahead of n = 0 to the lead."""

    def __init__(self, image, alignment, depth):
        self.image = image
        self.alignment = alignment
        self.back = depth - 1 + XTERM_LAG_MAX
        self.first = -self.back
        self.count = image.length + self.back + XTERM_LEAD
        self.rows = slice(self.back, self.back + image.length)
        self.x_i, self.x_q, self.y_i, self.y_q = align.stream(image, alignment, self.first, self.count)

    def target(self, taps, terms, structure):
        """r_al of a replica that holds the given tables."""
        r_i, r_q = replica_output(self.image, taps, terms, structure)
        weights = (self.alignment.base_shift, self.alignment.weights)
        return (align.farrow(r_i, self.first, self.count, *weights),
                align.farrow(r_q, self.first, self.count, *weights))

    def fit(self, basis, target, structure):
        """lstsq on the correlator's basis of x_al or y~, with the condition number."""
        s_i, s_q = (self.x_i, self.x_q) if basis == "x" else (self.y_i, self.y_q)
        return gmp.lstsq_fixed(s_i, s_q, *target, self.rows, structure, 2.0 ** -LAMBDA_EXP)


async def aligned_capture(chan):
    bench, loop, ch = chan.bench, chan.loop, chan.ch
    await chan.step(control.capture(ch, CAPTURE_LEN))
    await chan.step(control.align(ch, ALIGN_WIN))
    assert chan.aligned is not None, "the model finds no alignment of the capture"
    image, start = await read_capture(bench, loop, ch, CAPTURE_LEN, chan.capture_pushed)
    alignment = align.align(image, ALIGN_WIN, chan.corr_len, chan.min_peak, chan.ep_peak)
    bench.log.info(f"capture at loop cycle {start}: lag {alignment.lag}, fraction {alignment.mu}/256, "
                   f"gain {alignment.gain}")
    return AlignedCapture(image, alignment, bench.depth)


def judge(label, seen, expected, condition, required=True):
    """Relative error against lstsq, judged where the capture is well conditioned. A capture beyond that
    fails the check unless it only prepares the bank that the check needs."""
    error = float(np.linalg.norm(seen - expected) / np.linalg.norm(expected))
    errors = []
    if condition > CONDITION_MAX:
        if required:
            errors.append(f"{label}: condition number {condition:.0f}, the capture is not well conditioned")
    elif error > LSTSQ_TOLERANCE:
        worst = int(np.argmax(np.abs(seen - expected)))
        errors.append(f"{label}: relative error {error:.2e}, worst coefficient {worst} {seen[worst]:.5f} "
                      f"against {expected[worst]:.5f}")
    return error, errors


# SOLVE AFTER A BANK WITH A CROSS TERM


async def pairing_change(dut, two_pass):
    """A fit with one cross term is committed and verified, then PAIRING is cleared and the channel is
    fitted again. The replica of that SOLVE holds the active bank with its cross term, so the staged
    copy must match lstsq of the target that bank regenerates."""
    bench, loop, chan = await started(dut)
    count = bench.cross_terms
    assert count > 0, "the build has no cross terms"
    ch = chan.ch
    order, depth = bench.order, bench.depth
    crossed = Structure(order, depth, cross_bank_terms(count))
    plain = Structure(order, depth, padded((), count))
    word = gmp.pairing_word(crossed.terms)
    errors = []

    # FIT WITH THE CROSS TERM
    await write_pairing(bench, chan.model, ch, crossed.terms)
    capture = await aligned_capture(chan)
    record = await chan.step(control.solve(ch, LAMBDA_EXP), timeout_cycles=SOLVE_TIMEOUT)
    assert record.status == Status.OK, f"first SOLVE {Status(record.status).name}"

    # The replica is at identity after reset, so the target is x_al. At order 7 and depth 4 this fit lies
    # above the well-conditioned range (condition number near 4,600). That only costs its own check,
    # because the next target is formed from the active copy as it reads back.
    expected, condition = capture.fit("y", (capture.x_i, capture.x_q), crossed)
    seen, _ = await staged_coefs(bench, ch, crossed)
    error, found = judge(f"PAIRING {word:#010x}", seen, expected, condition, required=False)
    errors += found
    judged = "" if condition <= CONDITION_MAX else ", not judged"
    bench.log.info(f"PAIRING {word:#010x}, n {crossed.size}: condition {condition:.1f}, relative error "
                   f"{error:.2e}{judged}")

    await chan.commit()
    record = await chan.verify()
    assert record.status == Status.OK, f"VERIFY {Status(record.status).name}"
    active, cross = await staged_coefs(bench, ch, crossed, active=True)
    pairing = await bench.read(control.WIN_COEF + control.WIN_COEF_STRIDE * ch + COEF_PAIRING_ACTIVE)
    assert pairing == word and np.array_equal(active, seen), (
        f"active copy after COMMIT: pairing {pairing:#010x}, coefficients equal to the staged ones "
        f"{np.array_equal(active, seen)}")
    taps, terms = bank_tables(active[:order * depth], cross, crossed)

    # FIT WITHOUT CROSS TERMS
    await write_pairing(bench, chan.model, ch, plain.terms)
    capture = await aligned_capture(chan)
    record = await chan.step(control.solve(ch, LAMBDA_EXP, two_pass), timeout_cycles=SOLVE_TIMEOUT)
    assert record.status == Status.OK, f"second SOLVE {Status(record.status).name}"

    target = capture.target(taps, terms, crossed)
    expected, condition = capture.fit("y", target, plain)
    blind, _ = capture.fit("y", capture.target(taps, {}, crossed), plain)
    if two_pass:
        first_taps, _ = bank_tables(expected, np.zeros((count, order - 1)), plain)
        expected, second = capture.fit("x", capture.target(first_taps, {}, plain), plain)
        blind_taps, _ = bank_tables(blind, np.zeros((count, order - 1)), plain)
        blind, _ = capture.fit("x", capture.target(blind_taps, {}, plain), plain)
        bench.log.info(f"condition numbers {condition:.1f} and {second:.1f}")
        condition = max(condition, second)
    mode = "two_pass" if two_pass else "ila"
    seen, cross = await staged_coefs(bench, ch, plain)
    error, found = judge(f"{mode} after PAIRING {word:#010x}", seen, expected, condition)
    errors += found

    # A replica without its cross term must give a fit that the tolerance tells apart
    apart = float(np.linalg.norm(blind - expected) / np.linalg.norm(expected))
    bench.log.info(f"{mode} with PAIRING 0 after {word:#010x}: condition {condition:.1f}, relative error "
                   f"{error:.2e}, {apart:.2e} from the fit of a target without the cross term; "
                   f"a(1, 0) {seen[0]:.5f}, lstsq {expected[0]:.5f}")
    if apart < 2 * LSTSQ_TOLERANCE:
        errors.append(f"the cross term moves the fit by only {apart:.2e}, the stimulus cannot show it")
    if np.any(cross):
        errors.append("the staged copy holds cross coefficients")
    pairing = await bench.read(control.WIN_COEF + control.WIN_COEF_STRIDE * ch + COEF_PAIRING_SHADOW)
    if pairing != 0:
        errors.append(f"staged pairing {pairing:#010x}")
    loop.stop()
    assert not errors, "; ".join(errors)


# TESTS
# Each bench imports these into a test module of its own name.


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def ila_after_cross_bank(dut):
    """SOLVE ila with PAIRING 0 after a committed bank with one cross term, against lstsq of the target
    that the bank regenerates."""
    await pairing_change(dut, two_pass=False)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def two_pass_after_cross_bank(dut):
    """The same with two_pass."""
    await pairing_change(dut, two_pass=True)
