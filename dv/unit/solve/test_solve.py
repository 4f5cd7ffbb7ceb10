"""hdp_solve against NumPy least squares, with a NumPy stand-in for the correlator and the replica."""

import math
import os
import random
import sys

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fma"))
from fp_vectors import ref_fma, same_result  # noqa: E402

POLY_ORDER = int(os.environ.get("SOLVE_POLY_ORDER", "5"))
MEMORY_DEPTH = int(os.environ.get("SOLVE_MEMORY_DEPTH", "3"))
LUT_NODES = int(os.environ.get("SOLVE_LUT_NODES", "32"))
CROSS_TERMS = int(os.environ.get("SOLVE_CROSS_TERMS", "2"))
NUM_COEFS = POLY_ORDER * MEMORY_DEPTH
XTERM_LAG_MAX = 3
NODES = 64
CAPTURE_LEN = 1024
LANES = 4
INDEX_BITS = 6
LANE_BITS = 2 + 2 * INDEX_BITS
PASS_OVERHEAD = 30  # the correlator takes count + 30 cycles per pass
CLOCK_PS = 2713
JOB_SOLVE, JOB_LMS, JOB_EP = 2, 3, 4
MODE_ILA, MODE_TWO_PASS = 0, 1
ST_OK, ST_ROLLED_BACK, ST_SINGULAR, ST_FAULT = 0, 1, 11, 15
STAGE_POLY, STAGE_LUT = 0, 1
LAMBDA_EXP = 20
SINGULAR_THRESHOLD = 2.0**-14
COEF_ONE = 2**15
COEF_MAX = 2**17 - 1
# replica load, 34 passes, then 8,000 cycles of solving and 3,000 of conversion
JOB_BUDGET_KM15 = 48_000
# Watchdogs: a job or a wait inside one gets twice the longest documented job of its size, a handshake
# a quarter of that
SOLVE_MAX = NUM_COEFS + (POLY_ORDER - 1) * CROSS_TERMS
JOB_LIMIT = 200_000 if SOLVE_MAX <= 23 else 800_000 if SOLVE_MAX <= 40 else 2_000_000
WAIT_LIMIT = JOB_LIMIT // 4


def f32_bits(value):
    return int(np.array(value, dtype=np.float32).view(np.uint32))


def bits_f32(bits):
    return float(np.array(bits, dtype=np.uint32).view(np.float32))


def signed18(value):
    return value - ((value >> 17) << 18)


# BASIS AND REFERENCE FITS
def qcoef(order, power):
    sign = -1 if (power + order) % 2 else 1
    return sign * math.factorial(order + power) / (
        math.factorial(power - 1) * math.factorial(power + 1) * math.factorial(order - power))


def qpoly(order, envelope):
    return sum(qcoef(order, power) * envelope ** (power - 1) for power in range(1, order + 1))


def analysis_rows(terms):
    """Samples n that every column can form: n >= M - 1, and with cross terms three more lags and
    one lead."""
    if not terms:
        return slice(MEMORY_DEPTH - 1, CAPTURE_LEN)
    return slice(MEMORY_DEPTH - 1 + XTERM_LAG_MAX, CAPTURE_LEN - 1)


def pairing_word(terms):
    """PAIRING word of (j, d, l) terms."""
    return sum((1 | (d << 1) | ((l & 7) << 4)) << (8 * j) for j, d, l in terms)


def basis(signal, terms=()):
    """Columns psi_(k,m)(n) = s(n-m) q_k(|s(n-m)|) at column (k-1) M + m, then the cross columns
    s(n-d) q_k(|s(n-d-l)|) of the e-th enabled term at K M + e (K-1) + k - 2, over analysis_rows."""
    rows = analysis_rows(terms)
    n = np.arange(len(signal))[rows]
    columns = np.zeros((len(n), NUM_COEFS + (POLY_ORDER - 1) * len(terms)), dtype=complex)
    for order in range(1, POLY_ORDER + 1):
        for delay in range(MEMORY_DEPTH):
            delayed = signal[n - delay]
            columns[:, (order - 1) * MEMORY_DEPTH + delay] = delayed * qpoly(order, np.abs(delayed))
    for e, (_, d, l) in enumerate(sorted(terms)):
        for order in range(2, POLY_ORDER + 1):
            columns[:, NUM_COEFS + e * (POLY_ORDER - 1) + order - 2] = \
                signal[n - d] * qpoly(order, np.abs(signal[n - d - l]))
    return columns


def equilibrated_lstsq(psi, target, lam):
    gram = psi.conj().T @ psi
    scale = 1 / np.sqrt(np.real(np.diag(gram)))
    scaled = psi * scale
    size = psi.shape[1]
    augmented = np.vstack([scaled, math.sqrt(lam) * np.eye(size)])
    rhs = np.concatenate([target, np.zeros(size)])
    z = np.linalg.lstsq(augmented, rhs, rcond=None)[0]
    equilibrated = scaled.conj().T @ scaled
    return scale * z, np.linalg.cond(equilibrated)


def table_model(coefficients):
    """Node gains of every tap, unrounded, with one = 2^15."""
    nodes = np.arange(NODES) / (NODES - 1)
    tables = np.zeros((MEMORY_DEPTH, NODES), dtype=complex)
    for order in range(1, POLY_ORDER + 1):
        for delay in range(MEMORY_DEPTH):
            tables[delay] += coefficients[(order - 1) * MEMORY_DEPTH + delay] * qpoly(order, nodes)
    return tables * COEF_ONE


def to_fixed(tables):
    """18-bit table gains, rounded to nearest even and saturated."""
    def part(values):
        return np.clip(np.round(values), -COEF_MAX - 1, COEF_MAX)
    return part(tables.real) + 1j * part(tables.imag)


def replica(signal, tables):
    """Output of the replica actuator with fixed-point tables, rows n >= M - 1."""
    scale = (NODES - 1) * np.minimum(np.abs(signal), 1.0)
    index = np.minimum(np.floor(scale).astype(int), NODES - 2)
    frac = scale - index
    out = np.zeros(len(signal) - (MEMORY_DEPTH - 1), dtype=complex)
    for delay in range(MEMORY_DEPTH):
        gain = (tables[delay, index] * (1 - frac) + tables[delay, index + 1] * frac) / COEF_ONE
        term = signal * gain
        out += term[MEMORY_DEPTH - 1 - delay:len(signal) - delay]
    return out


# CAPTURES
def postdistort(y, gain=0.3, turn=0.2, memory=0.05, cross=0.0):
    """A smooth inverse of a compressing amplifier, with a little memory, and with cross terms on the
    neighbouring envelopes when cross is set."""
    r = np.abs(y)
    x = y * (1 + gain * r**2) * np.exp(-1j * turn * r**2)
    x[1:] -= memory * y[:-1]
    x[:-1] += cross * y[:-1] * r[1:] ** 2
    x[1:] -= 0.7j * cross * y[1:] * r[:-1] ** 2
    return x


def capture(kind, seed, **amplifier):
    rng = np.random.default_rng(seed)
    n = np.arange(CAPTURE_LEN)
    if kind == "zero":
        x = np.zeros(CAPTURE_LEN, dtype=complex)
        return x, x.copy()
    if kind == "tone":
        x = 0.5 * np.exp(1j * 0.01 * n)
        return x, x.copy()
    # The basis is orthogonal for a uniform envelope, so the observation gets one. The cross columns
    # pair s(n - d) with q_k of another sample, and their orders are orthogonal only for an envelope
    # of density r^2, which the cross-term captures take.
    if kind == "pa_cross":
        y = 0.95 * rng.uniform(0, 1, CAPTURE_LEN) ** (1 / 3)
        y = y * np.exp(2j * np.pi * rng.uniform(0, 1, CAPTURE_LEN))
        return postdistort(y, cross=0.08, **amplifier), y
    y = rng.uniform(0, 0.95, CAPTURE_LEN) * np.exp(2j * np.pi * rng.uniform(0, 1, CAPTURE_LEN))
    return postdistort(y, **amplifier), y


class Correlator:
    """Sums R, p and the EP sums of one capture in float64 and hands them out as binary32.

    The target of p is the replica output from the tables that the solver last loaded.
    """

    def __init__(self, x, y, terms=()):
        self.x = x
        self.y = y
        self.terms = terms
        self.rows = analysis_rows(terms)
        self.psi = {0: basis(y, terms), 1: basis(x, terms)}
        self.gram = {key: psi.conj().T @ psi for key, psi in self.psi.items()}
        self.ep_sums = (np.sum(np.abs(x - y) ** 2), np.sum(np.abs(x) ** 2))
        self.cache = {}
        self.passes = 0
        self.pass_cycles = 0

    def p_vector(self, basis_on_x, tables):
        key = (basis_on_x, tables.tobytes())
        if key not in self.cache:
            target = replica(self.x, tables)[self.rows.start - (MEMORY_DEPTH - 1):]
            self.cache[key] = self.psi[basis_on_x].conj().T @ target[:self.psi[basis_on_x].shape[0]]
        return self.cache[key]

    def lane_result(self, op, a, b, basis_on_x, tables):
        if op == 1:
            return complex(self.gram[basis_on_x][a, b])
        if op == 2:
            return complex(self.p_vector(basis_on_x, tables)[a])
        if op == 3:
            return complex(self.ep_sums[0], self.ep_sums[1])
        return 0j


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.correlator = None
        self.lms_stream = None  # the analysis samples that LMS passes return
        self.lms_passes = []  # (first, count, accept cycle, done cycle) of every LMS pass
        self.lms_latency = 40  # cycles from the accept to the first sample
        self.lms_gaps = random.Random(11)
        self.pass_busy = False
        self.lms_pass_busy = False
        self.abort_at = None  # ("accept" or "done", pass number): abort in that cycle of the pass
        self.pass_done_cycles = []
        self.table_writes = []
        self.cross_writes = []  # as table_writes, the tap naming the cross term
        self.pairing_writes = []  # (replica, PAIRING word, cycle, channel)
        self.lut_writes = []  # (channel, node, value, cycle) of gain-table writes
        self.replica_tables = np.zeros((MEMORY_DEPTH, NODES), dtype=complex)
        self.fma_checked = 0
        self.fma_bad = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, period_high=1357, unit="ps").start())
        for name in ("job_req", "job_kind", "job_channel", "job_len", "job_mode", "job_exponent",
                     "job_verify", "job_ep_base", "job_ep_prev", "job_ep_prev_valid",
                     "job_abort", "pass_ready", "pass_done", "pass_result", "bank_clear",
                     "bank_poly_active", "win_req", "win_addr", "job_sweeps", "bank_lut_active",
                     "verify_floor", "pass_sample_valid", "pass_sample", "job_pairing"):
            getattr(dut, name).value = 0
        dut.conv_threshold.value = f32_bits(1e-3)
        dut.singular_threshold.value = f32_bits(SINGULAR_THRESHOLD)
        dut.verify_margin.value = f32_bits(0.1)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.serve_passes())
        cocotb.start_soon(self.watch_tables())

    @property
    def cycle(self):
        return int(get_sim_time(unit="ps")) // CLOCK_PS

    def abort_in(self, event):
        if self.abort_at != (event, self.correlator.passes):
            return False
        self.dut.job_abort.value = 1
        self.abort_at = None
        return True

    async def serve_passes(self):
        """Accepts a pass, answers it count + 30 cycles later, and finishes it even after an abort."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.pass_req.value):
                continue
            dut.pass_ready.value = 1
            if int(dut.pass_lms.value):
                await self.serve_lms_pass()
                continue
            assert int(dut.pass_first.value) == 0, "a correlation pass names a first sample"
            abort_pulse = self.abort_in("accept")
            lanes = int(dut.pass_lane.value)
            count = int(dut.pass_count.value)
            basis_on_x = int(dut.pass_basis_on_x.value)
            tables = self.replica_tables.copy()
            accepted = self.cycle
            self.pass_busy = True
            await FallingEdge(dut.clk)
            dut.pass_ready.value = 0
            if abort_pulse:
                dut.job_abort.value = 0
            word = 0
            for lane in range(LANES):
                field = (lanes >> (lane * LANE_BITS)) & ((1 << LANE_BITS) - 1)
                mask = (1 << INDEX_BITS) - 1
                op, a, b = field >> (2 * INDEX_BITS), (field >> INDEX_BITS) & mask, field & mask
                value = self.correlator.lane_result(op, a, b, basis_on_x, tables)
                pair = (f32_bits(value.imag) << 32) | f32_bits(value.real)
                word |= pair << (lane * 64)
            while self.cycle < accepted + count + PASS_OVERHEAD:
                await FallingEdge(dut.clk)
            dut.pass_result.value = word
            dut.pass_done.value = 1
            abort_pulse = self.abort_in("done")
            self.pass_done_cycles.append(self.cycle)
            await FallingEdge(dut.clk)
            dut.pass_done.value = 0
            if abort_pulse:
                dut.job_abort.value = 0
            self.pass_busy = False
            self.correlator.passes += 1
            self.correlator.pass_cycles += count + PASS_OVERHEAD + 1

    async def serve_lms_pass(self):
        """Stands in for hdp_corr: pushes samples first .. first + count - 1 after a latency, with
        idle cycles between some of them, and gives done one cycle after the last push."""
        dut = self.dut
        first, count = int(dut.pass_first.value), int(dut.pass_count.value)
        assert int(dut.pass_lane.value) == 0, "an LMS pass asks for sums"
        self.lms_passes.append((first, count, self.cycle))
        self.pass_busy = True
        self.lms_pass_busy = True
        await FallingEdge(dut.clk)
        dut.pass_ready.value = 0
        for _ in range(self.lms_latency - 1):
            await FallingEdge(dut.clk)
        for index in range(first, first + count):
            while self.lms_gaps.random() < 0.2:
                dut.pass_sample_valid.value = 0
                await FallingEdge(dut.clk)
            dut.pass_sample.value = pack_sample(self.lms_stream[index])
            dut.pass_sample_valid.value = 1
            await FallingEdge(dut.clk)
        dut.pass_sample_valid.value = 0
        dut.pass_done.value = 1
        self.pass_done_cycles.append(self.cycle)
        self.lms_passes[-1] += (self.cycle,)
        await FallingEdge(dut.clk)
        dut.pass_done.value = 0
        self.pass_busy = False
        self.lms_pass_busy = False

    async def watch_tables(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.tbl_pairing_wr.value):
                assert not int(dut.tbl_valid.value), "pairing written with a table node"
                self.pairing_writes.append((int(dut.tbl_replica.value), int(dut.tbl_pairing.value),
                                            self.cycle, int(dut.tbl_channel.value)))
            if not int(dut.tbl_valid.value):
                continue
            data = int(dut.tbl_data.value)
            value = complex(signed18(data & 0x3FFFF), signed18(data >> 18))
            replica_write = int(dut.tbl_replica.value)
            tap, node = int(dut.tbl_tap.value), int(dut.tbl_node.value)
            stage = int(dut.tbl_stage.value)
            if stage == STAGE_LUT:
                assert not replica_write and tap == 0, "gain-table write to the replica or a tap"
                self.lut_writes.append((int(dut.tbl_channel.value), node, value, self.cycle))
                continue
            assert stage == STAGE_POLY, f"table write to stage {stage}"
            if int(dut.tbl_cross.value):
                self.cross_writes.append((replica_write, tap, node, value, self.cycle,
                                          int(dut.tbl_channel.value)))
                continue
            self.table_writes.append((replica_write, tap, node, value, self.cycle,
                                      int(dut.tbl_channel.value)))
            if replica_write:
                self.replica_tables[tap, node] = value

    async def check_fmas(self):
        """Checks every operation of the four FMAs against softfloat as it finishes."""
        units = [getattr(self.dut.u_dut.u_cfma, name).u_fma_monitor
                 for name in ("u_fma_re_first", "u_fma_im_first", "u_fma_re_second",
                              "u_fma_im_second")]
        while True:
            await FallingEdge(self.dut.clk)
            for unit in units:
                if not int(unit.logged.value):
                    continue
                a, b, c, y = (int(unit.logged_a.value), int(unit.logged_b.value),
                              int(unit.logged_c.value), int(unit.logged_y.value))
                self.fma_checked += 1
                if not same_result(y, ref_fma(a, b, c)):
                    self.fma_bad.append(f"{a:08x} {b:08x} {c:08x} -> {y:08x}")

    async def request_job(self, kind, channel=0, mode=MODE_ILA, verify=0, ep_base=0.0,
                          ep_prev=0.0, ep_prev_valid=0, length=CAPTURE_LEN, exponent=LAMBDA_EXP,
                          sweeps=0, pairing=0):
        """Presents a job until it is accepted and returns the cycle of the request."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.job_kind.value = kind
        dut.job_channel.value = channel
        dut.job_len.value = length
        dut.job_mode.value = mode
        dut.job_exponent.value = exponent
        dut.job_sweeps.value = sweeps
        dut.job_pairing.value = pairing
        dut.job_verify.value = verify
        dut.job_ep_base.value = ep_base if isinstance(ep_base, int) else f32_bits(ep_base)
        dut.job_ep_prev.value = f32_bits(ep_prev)
        dut.job_ep_prev_valid.value = ep_prev_valid
        dut.job_req.value = 1
        requested = self.cycle
        await self.until(lambda: int(dut.job_ready.value), "job_ready")
        await FallingEdge(dut.clk)
        dut.job_req.value = 0
        return requested

    async def until(self, condition, what, limit=WAIT_LIMIT):
        start = self.cycle
        while not condition():
            await FallingEdge(self.dut.clk)
            assert self.cycle - start < limit, f"watchdog: no {what} in {limit} cycles"

    async def wait_done(self, requested, limit=JOB_LIMIT):
        dut = self.dut
        while not int(dut.job_done.value):
            await FallingEdge(dut.clk)
            assert self.cycle - requested < limit, f"watchdog: job never finished in {limit} cycles"
        return (int(dut.job_status.value), bits_f32(int(dut.job_ep.value)),
                int(dut.job_ep_rose.value), int(dut.job_ep_close.value), self.cycle - requested)

    async def run_job(self, kind, **job):
        requested = await self.request_job(kind, **job)
        return await self.wait_done(requested)

    async def window_read(self, address):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.win_addr.value = address
        dut.win_req.value = 1
        await FallingEdge(dut.clk)
        await self.until(lambda: int(dut.win_ack.value), "window ack")
        dut.win_req.value = 0
        return int(dut.win_rdata.value), int(dut.win_err.value)

    async def read_coefficients(self, channel, shadow):
        base = channel * 1024 + (0x040 if shadow else 0x000)
        values = []
        for index in range(NUM_COEFS):
            re, _ = await self.window_read(base + 2 * index)
            im, _ = await self.window_read(base + 2 * index + 1)
            values.append(complex(bits_f32(re), bits_f32(im)))
        return np.array(values)

    async def read_cross(self, channel, shadow):
        """Cross coefficients i = j (K - 1) + k - 2 of every built term, and the pairing word."""
        base = channel * 1024 + (0x1C0 if shadow else 0x180)
        values = []
        for index in range((POLY_ORDER - 1) * CROSS_TERMS):
            re, _ = await self.window_read(base + 2 * index)
            im, _ = await self.window_read(base + 2 * index + 1)
            values.append(complex(bits_f32(re), bits_f32(im)))
        pairing, _ = await self.window_read(channel * 1024 + (0x201 if shadow else 0x200))
        return np.array(values), pairing

    async def read_table(self, channel, shadow):
        """Bit pairs (re, im) of every node of a table copy, through the window."""
        base = channel * 1024 + (0x100 if shadow else 0x080)
        values = []
        for node in range(LUT_NODES):
            re, err_re = await self.window_read(base + 2 * node)
            im, err_im = await self.window_read(base + 2 * node + 1)
            assert not err_re and not err_im, "window error with no job running"
            values.append((re, im))
        return values

    def writes(self, replica_write, since=0):
        return [w for w in self.table_writes if w[0] == replica_write and w[4] >= since]


def written_tables(writes):
    tables = np.full((MEMORY_DEPTH, NODES), np.nan, dtype=complex)
    for _, tap, node, value, _, _ in writes:
        tables[tap, node] = value
    return tables


def cross_table_model(coefficients, terms):
    """Node gains of every cross table of the build, unrounded, from the packed coefficients."""
    nodes = np.arange(NODES) / (NODES - 1)
    tables = np.zeros((CROSS_TERMS, NODES), dtype=complex)
    for e, (j, _, _) in enumerate(sorted(terms)):
        for order in range(2, POLY_ORDER + 1):
            tables[j] += coefficients[NUM_COEFS + e * (POLY_ORDER - 1) + order - 2] * qpoly(order, nodes)
    return tables * COEF_ONE


def check_cross_writes(bench, replica_write, since, coefficients, terms):
    """Every cross table written once after since, within 2 LSB of the model, then the pairing."""
    writes = [w for w in bench.cross_writes if w[0] == replica_write and w[4] >= since]
    assert len(writes) == NODES * CROSS_TERMS, f"{len(writes)} cross-table writes"
    tables = np.full((CROSS_TERMS, NODES), np.nan, dtype=complex)
    for _, tap, node, value, _, _ in writes:
        tables[tap, node] = value
    worst = float(np.max(np.abs(tables - cross_table_model(coefficients, terms))))
    pairings = [p for p in bench.pairing_writes if p[0] == replica_write and p[2] >= since]
    assert len(pairings) == 1, f"{len(pairings)} pairing writes"
    assert pairings[0][1] == pairing_word(terms), f"pairing {pairings[0][1]:08x}"
    assert pairings[0][2] > max(w[4] for w in writes), "pairing written before its tables"
    return worst


def relative_error(got, want):
    return np.linalg.norm(got - want) / np.linalg.norm(want)


def pack_sample(sample):
    """hdp_lms_sample_t: x_q, x_i (18 bits), e_q, e_i (19 bits), node (6), frac (13), MSB first."""
    word = 0
    for name, width in (("x_q", 18), ("x_i", 18), ("e_q", 19), ("e_i", 19), ("node", 6),
                        ("frac", 13)):
        word = (word << width) | (sample[name] & ((1 << width) - 1))
    return word


# TESTS
@cocotb.test()
async def ila_matches_lstsq(dut):
    bench = Bench(dut)
    await bench.start()
    x, y = capture("pa", seed=1)
    bench.correlator = Correlator(x, y)
    status, ep, rose, close, cycles = await bench.run_job(JOB_SOLVE, channel=1)
    assert status == ST_OK, f"status {status}"

    psi_y = bench.correlator.psi[0]
    expected, condition = equilibrated_lstsq(psi_y, x[MEMORY_DEPTH - 1:], 2.0**-LAMBDA_EXP)
    got = await bench.read_coefficients(channel=1, shadow=True)
    error = relative_error(got, expected)
    passes = bench.correlator.passes
    pass_cycles = bench.correlator.pass_cycles
    dut._log.info(f"K M = {NUM_COEFS}: condition {condition:.1f}, relative error {error:.2e}")
    dut._log.info(f"job {cycles} cycles from request to done: {passes} passes in {pass_cycles}, "
                  f"{cycles - pass_cycles} outside passes")
    assert condition <= 1e3, f"capture not well conditioned ({condition:.1f})"
    assert error <= 1e-3, f"relative error {error:.2e} above 1e-3"

    want_ep = bench.correlator.ep_sums[0] / bench.correlator.ep_sums[1]
    assert abs(ep - want_ep) <= 1e-5 * want_ep, f"ep {ep} expected {want_ep}"
    assert rose == 0 and close == 0

    expected_passes = math.ceil((NUM_COEFS * (NUM_COEFS + 1) // 2 + NUM_COEFS + 1) / LANES)
    assert passes == expected_passes, f"{passes} passes, expected {expected_passes}"

    # tables: replica load of the identity, then the shadow bank
    replica_writes = bench.writes(1)
    shadow_writes = bench.writes(0)
    assert len(replica_writes) == NODES * MEMORY_DEPTH
    assert len(shadow_writes) == NODES * MEMORY_DEPTH
    assert all(w[5] == 1 for w in bench.table_writes), "a table write names another channel"
    identity = np.zeros((MEMORY_DEPTH, NODES), dtype=complex)
    identity[0] = COEF_ONE
    assert np.array_equal(written_tables(replica_writes), identity), "replica is not identity"
    worst = np.max(np.abs(written_tables(shadow_writes) - table_model(got)))
    dut._log.info(f"largest table difference {worst:.2f} LSB")
    assert worst <= 2, f"table differs by {worst:.2f} LSB"

    if CROSS_TERMS:
        for replica_write in (0, 1):
            worst = check_cross_writes(bench, replica_write, 0, got, [])
            assert worst == 0, "a disabled cross term has a table that is not zero"

    if NUM_COEFS == 15:
        assert cycles <= JOB_BUDGET_KM15, f"{cycles} cycles, budget {JOB_BUDGET_KM15}"


# Pairings of the cross-term tests, (j, d, l) of the enabled terms
CROSS_PAIRINGS = {
    1: [(0, 0, 1)],
    2: [(0, 0, 1), (1, 0, -1)],
    4: [(0, 0, 1), (1, 0, -1), (2, 1, 2), (3, MEMORY_DEPTH - 1, 3)],
}
# One ILA round with two cross terms, CAPTURE to commit-ready, must stay under 120,000 cycles. The
# capture and ALIGN take about 8,000 of them, so the solver gets the rest.
JOB_BUDGET_CROSS2 = 112_000


@cocotb.test(skip=CROSS_TERMS == 0)
async def ila_cross_matches_lstsq(dut):
    """ILA with every cross term of the build enabled, against lstsq on the same basis."""
    bench = Bench(dut)
    await bench.start()
    terms = CROSS_PAIRINGS[CROSS_TERMS]
    x, y = capture("pa_cross", seed=5)
    bench.correlator = Correlator(x, y, terms)
    size = NUM_COEFS + (POLY_ORDER - 1) * len(terms)
    status, _, _, _, cycles = await bench.run_job(JOB_SOLVE, channel=2, pairing=pairing_word(terms))
    assert status == ST_OK, f"status {status}"

    target = x[bench.correlator.rows][:bench.correlator.psi[0].shape[0]]
    expected, condition = equilibrated_lstsq(bench.correlator.psi[0], target, 2.0**-LAMBDA_EXP)
    got = await bench.read_coefficients(channel=2, shadow=True)
    cross, pairing = await bench.read_cross(channel=2, shadow=True)
    packed = [cross[j * (POLY_ORDER - 1):(j + 1) * (POLY_ORDER - 1)] for j, _, _ in sorted(terms)]
    error = relative_error(np.concatenate([got] + packed), expected)
    passes = bench.correlator.passes
    pass_cycles = bench.correlator.pass_cycles
    dut._log.info(f"n = {size}: condition {condition:.1f}, relative error {error:.2e}, cross "
                  f"coefficients up to {np.max(np.abs(expected[NUM_COEFS:])):.3f}")
    dut._log.info(f"job {cycles} cycles from request to done: {passes} passes in {pass_cycles}, "
                  f"{cycles - pass_cycles} outside passes")
    assert condition <= 1e3, f"capture not well conditioned ({condition:.1f})"
    assert error <= 1e-3, f"relative error {error:.2e} above 1e-3"
    expected_passes = math.ceil((size * (size + 1) // 2 + size + 1) / LANES)
    assert passes == expected_passes, f"{passes} passes, expected {expected_passes}"
    worst = check_cross_writes(bench, 0, 0, expected, terms)
    dut._log.info(f"largest cross-table difference {worst:.2f} LSB")
    assert worst <= 2, f"cross table differs by {worst:.2f} LSB"

    # the staged pairing, and zero for every cross coefficient of a term the job left off
    enabled = {j for j, _, _ in terms}
    for j in range(CROSS_TERMS):
        if j not in enabled:
            assert not np.any(cross[j * (POLY_ORDER - 1):(j + 1) * (POLY_ORDER - 1)]), f"term {j}"
    assert pairing == pairing_word(terms), f"staged pairing {pairing:08x}"
    _, active_pairing = await bench.read_cross(channel=2, shadow=False)
    assert active_pairing == 0, "the identity copy shows a pairing"
    if len(terms) == 2 and NUM_COEFS == 15:
        assert cycles <= JOB_BUDGET_CROSS2, f"{cycles} cycles, budget {JOB_BUDGET_CROSS2}"


@cocotb.test(skip=CROSS_TERMS == 0)
async def replica_loads_active_cross_bank(dut):
    """After the staged copy becomes active, the next SOLVE loads its cross tables and pairing into
    the replica, whatever pairing that SOLVE uses."""
    await replica_loads(dut, CROSS_PAIRINGS[CROSS_TERMS])


@cocotb.test(skip=CROSS_TERMS < 2)
async def replica_loads_cross_bank_after_gap(dut):
    """As above with only the last term of the build enabled in the active copy. The active copy keeps
    each term in its own columns, so a conversion that took the packed columns of a fit would read the
    zeros of term 0."""
    await replica_loads(dut, CROSS_PAIRINGS[CROSS_TERMS][-1:])


async def replica_loads(dut, terms):
    bench = Bench(dut)
    await bench.start()
    x, y = capture("pa_cross", seed=7)
    bench.correlator = Correlator(x, y, terms)
    status, _, _, _, _ = await bench.run_job(JOB_SOLVE, channel=0, pairing=pairing_word(terms))
    assert status == ST_OK, f"status {status}"
    staged = list(await bench.read_coefficients(channel=0, shadow=True))
    cross, _ = await bench.read_cross(channel=0, shadow=True)
    packed = []
    for j, _, _ in sorted(terms):
        packed += list(cross[j * (POLY_ORDER - 1):(j + 1) * (POLY_ORDER - 1)])
    coefficients = np.array(staged + packed)

    await FallingEdge(dut.clk)
    dut.bank_poly_active.value = 1  # the staged copy of channel 0 is now the active one
    other = CROSS_PAIRINGS[CROSS_TERMS][:1]
    bench.correlator = Correlator(x, y, other)
    since = bench.cycle
    status, _, _, _, _ = await bench.run_job(JOB_SOLVE, channel=0, pairing=pairing_word(other))
    assert status == ST_OK, f"status {status}"
    worst = check_cross_writes(bench, 1, since, coefficients, terms)
    dut._log.info(f"replica cross tables within {worst:.2f} LSB of the active copy")
    assert worst <= 2, f"replica cross table differs by {worst:.2f} LSB"
    _, active_pairing = await bench.read_cross(channel=0, shadow=False)
    assert active_pairing == pairing_word(terms), f"active pairing {active_pairing:08x}"


@cocotb.test()
async def two_pass_matches_numpy(dut):
    """The second fit takes its target from the replica tables that the first fit wrote."""
    await check_two_pass(dut, seed=6)


async def check_two_pass(dut, seed, **amplifier):
    bench = Bench(dut)
    await bench.start()
    x, y = capture("pa", seed=seed, **amplifier)
    bench.correlator = Correlator(x, y)
    status, _, _, _, cycles = await bench.run_job(JOB_SOLVE, channel=2, mode=MODE_TWO_PASS)
    assert status == ST_OK, f"status {status}"

    lam = 2.0**-LAMBDA_EXP
    first, condition_first = equilibrated_lstsq(bench.correlator.psi[0], x[MEMORY_DEPTH - 1:], lam)
    first_tables = to_fixed(table_model(first))
    target = replica(x, first_tables)
    second, condition_second = equilibrated_lstsq(bench.correlator.psi[1], target, lam)
    got = await bench.read_coefficients(channel=2, shadow=True)
    error = relative_error(got, second)
    dut._log.info(f"two_pass: conditions {condition_first:.1f} and {condition_second:.1f}, "
                  f"relative error of F {error:.2e}, {cycles} cycles, "
                  f"{bench.correlator.passes} passes")
    assert condition_first <= 1e3 and condition_second <= 1e3, "capture not well conditioned"
    assert error <= 1e-3, f"relative error of F {error:.2e} above 1e-3"
    # F differs from P only through the table rounding and interpolation
    assert relative_error(second, first) > 5e-3, "this capture does not tell F from P"

    replica_writes = bench.writes(1)
    assert len(replica_writes) == 2 * NODES * MEMORY_DEPTH, "expected identity, then P"
    loaded = written_tables(replica_writes[NODES * MEMORY_DEPTH:])
    worst = np.max(np.abs(loaded - first_tables))
    dut._log.info(f"replica tables of P differ from NumPy by at most {worst:.0f} LSB")
    assert worst <= 2, f"replica table of P differs by {worst:.0f} LSB"

    shadow = written_tables(bench.writes(0))
    worst = np.max(np.abs(shadow - table_model(got)))
    assert worst <= 2, f"shadow table of F differs by {worst:.2f} LSB"


async def abort_level(bench, requested):
    """Holds job_abort high until done, as the sequencer does, and returns status and done cycle."""
    dut = bench.dut
    dut.job_abort.value = 1
    status, _, _, _, _ = await bench.wait_done(requested)
    done = bench.cycle
    await FallingEdge(dut.clk)
    dut.job_abort.value = 0
    return status, done


async def pulse_abort_when(bench, condition):
    dut = bench.dut
    await bench.until(condition, "abort condition", JOB_LIMIT)
    dut.job_abort.value = 1
    aborted = bench.cycle
    await FallingEdge(dut.clk)
    dut.job_abort.value = 0
    return aborted


@cocotb.test()
async def abort_waits_for_pass(dut):
    """An abort in a pass ends the job only after that pass has returned, and the next job runs."""
    bench = Bench(dut)
    await bench.start()
    x, y = capture("pa", seed=7)
    bench.correlator = Correlator(x, y)
    expected, _ = equilibrated_lstsq(bench.correlator.psi[0], x[MEMORY_DEPTH - 1:],
                                     2.0**-LAMBDA_EXP)

    # in the fifth correlation pass, with the abort held as a level
    requested = await bench.request_job(JOB_SOLVE, channel=3)
    await bench.until(lambda: bench.correlator.passes >= 4 and bench.pass_busy, "fifth pass", JOB_LIMIT)
    aborted = bench.cycle
    owed = len(bench.pass_done_cycles)
    status, done = await abort_level(bench, requested)
    assert status == ST_FAULT, f"status {status} after an abort in a pass"
    assert len(bench.pass_done_cycles) == owed + 1, "done came before the accepted pass returned"
    returned = bench.pass_done_cycles[owed]
    dut._log.info(f"abort in cycle {aborted}, pass returned in {returned}, done in {done}")
    assert returned < done <= returned + 4, "done is not right behind the returned pass"
    assert not bench.writes(0), "a shadow table was written"
    assert int(dut.job_busy.value) == 0
    got = await bench.read_coefficients(channel=3, shadow=True)
    assert got[0] == 1 and not np.any(got[1:]), "the shadow copy changed"

    bench.correlator.passes = 0
    status, _, _, _, _ = await bench.run_job(JOB_SOLVE, channel=3)
    assert status == ST_OK, f"status {status} after the abort"
    first = await bench.read_coefficients(channel=3, shadow=True)
    assert relative_error(first, expected) <= 1e-3

    # in the shadow table writes of the final conversion, as a one-cycle pulse
    start = bench.cycle
    requested = await bench.request_job(JOB_SOLVE, channel=3)
    aborted = await pulse_abort_when(bench, lambda: len(bench.writes(0, since=start)) >= 10)
    status, _, _, _, _ = await bench.wait_done(requested)
    assert status == ST_FAULT, f"status {status} after an abort in the table writes"
    assert bench.cycle - aborted <= 3, "done came late after an abort with no pass running"
    late = [w for w in bench.table_writes if w[4] > aborted]
    assert not late, f"{len(late)} table writes after the abort"
    kept = await bench.read_coefficients(channel=3, shadow=True)
    assert np.array_equal(kept, first), "the aborted job wrote the coefficient store"

    status, _, _, _, _ = await bench.run_job(JOB_SOLVE, channel=3)
    assert status == ST_OK
    again = await bench.read_coefficients(channel=3, shadow=True)
    assert relative_error(again, expected) <= 1e-3


async def abort_on_pass_event(dut, event):
    """Aborts in the cycle of the accept or the done of the fifth pass, then runs a full job."""
    bench = Bench(dut)
    await bench.start()
    x, y = capture("pa", seed=9)
    bench.correlator = Correlator(x, y)
    expected, _ = equilibrated_lstsq(bench.correlator.psi[0], x[MEMORY_DEPTH - 1:],
                                     2.0**-LAMBDA_EXP)
    bench.abort_at = (event, 4)
    status, _, _, _, _ = await bench.run_job(JOB_SOLVE, channel=1)
    assert bench.abort_at is None, f"the abort at the {event} of pass 4 was never given"
    assert status == ST_FAULT, f"status {status} after an abort at a pass {event}"
    assert len(bench.pass_done_cycles) == 5, "done came before the accepted pass returned"
    assert bench.cycle - bench.pass_done_cycles[-1] <= 5, "done came late after the pass returned"

    bench.correlator.passes = 0
    bench.correlator.pass_cycles = 0
    status, _, _, _, cycles = await bench.run_job(JOB_SOLVE, channel=1)
    assert status == ST_OK, f"status {status} of the job after the abort"
    got = await bench.read_coefficients(channel=1, shadow=True)
    assert relative_error(got, expected) <= 1e-3
    expected_passes = math.ceil((NUM_COEFS * (NUM_COEFS + 1) // 2 + NUM_COEFS + 1) / LANES)
    assert bench.correlator.passes == expected_passes
    if NUM_COEFS == 15:
        assert cycles <= JOB_BUDGET_KM15, f"{cycles} cycles, budget {JOB_BUDGET_KM15}"


@cocotb.test()
async def abort_with_pass_done(dut):
    await abort_on_pass_event(dut, "done")


@cocotb.test()
async def abort_with_pass_accept(dut):
    await abort_on_pass_event(dut, "accept")


@cocotb.test()
async def zero_capture_is_singular(dut):
    bench = Bench(dut)
    await bench.start()
    x, y = capture("zero", seed=2)
    bench.correlator = Correlator(x, y)
    status, _, _, _, _ = await bench.run_job(JOB_SOLVE, channel=2)
    assert status == ST_SINGULAR, f"status {status}"
    assert not bench.writes(0), "a shadow table was written"
    got = await bench.read_coefficients(channel=2, shadow=True)
    assert got[0] == 1 and not np.any(got[1:]), "shadow copy is not identity"


@cocotb.test()
async def single_tone_is_singular(dut):
    bench = Bench(dut)
    await bench.start()
    x, y = capture("tone", seed=3)
    bench.correlator = Correlator(x, y)
    status, _, _, _, _ = await bench.run_job(JOB_SOLVE, channel=0)
    assert status == ST_SINGULAR, f"status {status}"
    assert not bench.writes(0), "a shadow table was written"


@cocotb.test()
async def ep_job_and_verify(dut):
    bench = Bench(dut)
    await bench.start()
    x, y = capture("pa", seed=4)
    bench.correlator = Correlator(x, y)
    want = bench.correlator.ep_sums[0] / bench.correlator.ep_sums[1]
    status, ep, rose, close, _ = await bench.run_job(JOB_EP, verify=1, ep_base=want * 0.5,
                                                    ep_prev=want * 1.0001, ep_prev_valid=1)
    assert status == ST_OK
    assert abs(ep - want) <= 1e-5 * want
    assert rose == 1, "EP twice the base did not count as a rise"
    assert close == 1

    status, _, rose, close, _ = await bench.run_job(JOB_EP, verify=1, ep_base=want,
                                                   ep_prev=want * 2, ep_prev_valid=1)
    assert status == ST_OK and rose == 0 and close == 0

    status, _, rose, _, _ = await bench.run_job(JOB_SOLVE, verify=1, ep_base=want * 0.5)
    assert status == ST_ROLLED_BACK and rose == 1
    assert not bench.writes(0), "a rolled-back solve wrote a table"
    assert not bench.writes(1), "a rolled-back solve loaded the replica"


@cocotb.test()
async def window_identity_and_busy(dut):
    bench = Bench(dut)
    await bench.start()
    assert await bench.window_read(3 * 1024 + 0x000) == (f32_bits(1.0), 0)
    assert await bench.window_read(3 * 1024 + 0x001) == (0, 0)
    assert await bench.window_read(3 * 1024 + 0x002) == (0, 0)
    assert await bench.window_read(3 * 1024 + 0x040) == (f32_bits(1.0), 0)
    assert await bench.window_read(3 * 1024 + 0x080 + 2 * 5) == (f32_bits(1.0), 0)
    assert await bench.window_read(3 * 1024 + 0x100 + 2 * 5 + 1) == (0, 0)
    assert await bench.window_read(3 * 1024 + 0x200) == (0, 0)

    x, y = capture("pa", seed=8)
    bench.correlator = Correlator(x, y)
    requested = await bench.request_job(JOB_SOLVE, channel=0)
    assert await bench.window_read(3 * 1024 + 0x000) == (0, 1), "no error while a job runs"
    await bench.wait_done(requested)
    assert await bench.window_read(3 * 1024 + 0x000) == (f32_bits(1.0), 0)


@cocotb.test()
async def every_fma_matches_softfloat(dut):
    """Checks each operation that the solver issues during a solve against softfloat."""
    bench = Bench(dut)
    await bench.start()
    cocotb.start_soon(bench.check_fmas())
    x, y = capture("pa", seed=5)
    bench.correlator = Correlator(x, y)
    status, _, _, _, _ = await bench.run_job(JOB_SOLVE, channel=0)
    assert status == ST_OK
    await ClockCycles(dut.clk, 4)
    dut._log.info(f"{bench.fma_checked} solver FMAs checked against softfloat")
    assert bench.fma_checked > 1000, "the monitor saw too few operations"
    assert not bench.fma_bad, f"{len(bench.fma_bad)} FMAs differ, first {bench.fma_bad[:5]}"
