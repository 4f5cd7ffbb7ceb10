"""hdp_solve against numpy.linalg.lstsq, with a NumPy stand-in for the correlator on the pass interface."""

import math
import os

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

POLY_ORDER = int(os.environ.get("SOLVE_POLY_ORDER", "5"))
MEMORY_DEPTH = int(os.environ.get("SOLVE_MEMORY_DEPTH", "3"))
NUM_COEFS = POLY_ORDER * MEMORY_DEPTH
CAPTURE_LEN = 1024
LANES = 4
LANE_BITS = 2 + 2 * 5
PASS_DELAY = 16  # cycles the stand-in correlator takes per pass
JOB_SOLVE = 2
JOB_EP = 4
JOB_LMS = 3
ST_OK, ST_ROLLED_BACK, ST_BAD_COMMAND, ST_SINGULAR, ST_FAULT = 0, 1, 2, 11, 15
LAMBDA_EXP = 20
SINGULAR_THRESHOLD = 2.0**-14
BUDGET_SOLVE_AND_CONVERT = 8000 + 3000


def f32_bits(value):
    return int(np.array(value, dtype=np.float32).view(np.uint32))


def bits_f32(bits):
    return float(np.array(bits, dtype=np.uint32).view(np.float32))


def qcoef(order, power):
    sign = -1 if (power + order) % 2 else 1
    return sign * math.factorial(order + power) / (
        math.factorial(power - 1) * math.factorial(power + 1) * math.factorial(order - power))


def qpoly(order, envelope):
    return sum(qcoef(order, power) * envelope ** (power - 1) for power in range(1, order + 1))


def basis(signal):
    """Columns psi_(k,m)(n) = s(n-m) q_k(|s(n-m)|), column (k-1) M + m, rows n >= M - 1."""
    rows = len(signal) - (MEMORY_DEPTH - 1)
    columns = np.zeros((rows, NUM_COEFS), dtype=complex)
    for order in range(1, POLY_ORDER + 1):
        for delay in range(MEMORY_DEPTH):
            delayed = signal[MEMORY_DEPTH - 1 - delay:len(signal) - delay]
            columns[:, (order - 1) * MEMORY_DEPTH + delay] = delayed * qpoly(order, np.abs(delayed))
    return columns


def postdistort(y):
    """A smooth inverse of a compressing amplifier, with a little memory."""
    r = np.abs(y)
    x = y * (1 + 0.3 * r**2) * np.exp(-0.2j * r**2)
    x[1:] -= 0.05 * y[:-1]
    return x


def capture(kind, seed):
    rng = np.random.default_rng(seed)
    n = np.arange(CAPTURE_LEN)
    if kind == "zero":
        x = np.zeros(CAPTURE_LEN, dtype=complex)
        return x, x.copy()
    if kind == "tone":
        x = 0.5 * np.exp(1j * 0.01 * n)
        return x, x.copy()
    # The basis is orthogonal for a uniform envelope, so the observation gets one.
    y = rng.uniform(0, 0.95, CAPTURE_LEN) * np.exp(2j * np.pi * rng.uniform(0, 1, CAPTURE_LEN))
    x = postdistort(y)
    return x, y


class Correlator:
    """Sums R, p and the EP sums of one capture in float64 and hands them out as binary32."""

    def __init__(self, x, y):
        self.x = x
        self.y = y
        target = x[MEMORY_DEPTH - 1:]
        self.psi_y = basis(y)
        self.psi_x = basis(x)
        self.target = target
        self.ep_sums = (np.sum(np.abs(x - y) ** 2), np.sum(np.abs(x) ** 2))
        self.r_y = self.psi_y.conj().T @ self.psi_y
        self.p_y = self.psi_y.conj().T @ target
        self.passes = 0
        self.pass_cycles = 0

    def lane_result(self, op, a, b):
        r, p = self.r_y, self.p_y
        if op == 1:
            return complex(r[a, b])
        if op == 2:
            return complex(p[a])
        if op == 3:
            return complex(self.ep_sums[0], self.ep_sums[1])
        return 0j


def equilibrated_lstsq(psi, target, lam):
    gram = psi.conj().T @ psi
    scale = 1 / np.sqrt(np.real(np.diag(gram)))
    scaled = psi * scale
    augmented = np.vstack([scaled, math.sqrt(lam) * np.eye(NUM_COEFS)])
    rhs = np.concatenate([target, np.zeros(NUM_COEFS)])
    z = np.linalg.lstsq(augmented, rhs, rcond=None)[0]
    equilibrated = scaled.conj().T @ scaled
    return scale * z, np.linalg.cond(equilibrated)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.correlator = None
        self.table_writes = []
        self.fma_log = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for name in ("job_req", "job_kind", "job_channel", "job_len", "job_mode", "job_exponent",
                     "job_verify", "job_ep_base", "job_ep_prev", "job_ep_prev_valid",
                     "job_abort", "pass_ready", "pass_done", "pass_result", "bank_clear",
                     "bank_poly_active", "win_req", "win_addr"):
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

    async def serve_passes(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.pass_req.value):
                continue
            dut.pass_ready.value = 1
            lanes = int(dut.pass_lane.value)
            await FallingEdge(dut.clk)
            dut.pass_ready.value = 0
            word = 0
            for lane in range(LANES):
                field = (lanes >> (lane * LANE_BITS)) & ((1 << LANE_BITS) - 1)
                op, a, b = field >> 10, (field >> 5) & 31, field & 31
                value = self.correlator.lane_result(op, a, b)
                pair = (f32_bits(value.imag) << 32) | f32_bits(value.real)
                word |= pair << (lane * 64)
            self.correlator.passes += 1
            await ClockCycles(dut.clk, PASS_DELAY)
            await FallingEdge(dut.clk)
            dut.pass_result.value = word
            dut.pass_done.value = 1
            await FallingEdge(dut.clk)
            dut.pass_done.value = 0
            self.correlator.pass_cycles += PASS_DELAY + 3

    async def watch_tables(self):
        dut = self.dut
        cycle = 0
        while True:
            await RisingEdge(dut.clk)
            cycle += 1
            if int(dut.tbl_valid.value):
                data = int(dut.tbl_data.value)
                re = data & 0x3FFFF
                im = data >> 18
                re -= (re >> 17) << 18
                im -= (im >> 17) << 18
                self.table_writes.append((int(dut.tbl_replica.value), int(dut.tbl_tap.value),
                                          int(dut.tbl_node.value), complex(re, im), cycle))

    async def run_job(self, kind, channel=0, mode=0, verify=0, ep_base=0.0, ep_prev=0.0,
                      ep_prev_valid=0):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.job_kind.value = kind
        dut.job_channel.value = channel
        dut.job_len.value = CAPTURE_LEN
        dut.job_mode.value = mode
        dut.job_exponent.value = LAMBDA_EXP
        dut.job_verify.value = verify
        dut.job_ep_base.value = f32_bits(ep_base)
        dut.job_ep_prev.value = f32_bits(ep_prev)
        dut.job_ep_prev_valid.value = ep_prev_valid
        dut.job_req.value = 1
        while not int(dut.job_ready.value):
            await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.job_req.value = 0
        cycles = 1
        while not int(dut.job_done.value):
            await FallingEdge(dut.clk)
            cycles += 1
            assert cycles < 200_000, "job never finished"
        return (int(dut.job_status.value), bits_f32(int(dut.job_ep.value)),
                int(dut.job_ep_rose.value), int(dut.job_ep_close.value), cycles)

    async def window_read(self, address):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.win_addr.value = address
        dut.win_req.value = 1
        while True:
            await FallingEdge(dut.clk)
            if int(dut.win_ack.value):
                break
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


def table_model(coefficients):
    """Node gains of every tap from the coefficients, as 18-bit values with one = 2^15."""
    nodes = np.arange(64) / 63
    tables = np.zeros((MEMORY_DEPTH, 64), dtype=complex)
    for order in range(1, POLY_ORDER + 1):
        for delay in range(MEMORY_DEPTH):
            tables[delay] += coefficients[(order - 1) * MEMORY_DEPTH + delay] * qpoly(order, nodes)
    return tables * 2**15


@cocotb.test()
async def ila_matches_lstsq(dut):
    bench = Bench(dut)
    await bench.start()
    x, y = capture("pa", seed=1)
    bench.correlator = Correlator(x, y)
    status, ep, rose, close, cycles = await bench.run_job(JOB_SOLVE, channel=1)
    assert status == ST_OK, f"status {status}"

    expected, condition = equilibrated_lstsq(bench.correlator.psi_y, bench.correlator.target,
                                             2.0**-LAMBDA_EXP)
    got = await bench.read_coefficients(channel=1, shadow=True)
    error = np.linalg.norm(got - expected) / np.linalg.norm(expected)
    dut._log.info(f"K M = {NUM_COEFS}: condition {condition:.1f}, relative error {error:.2e}")
    dut._log.info(f"passes {bench.correlator.passes}, job cycles {cycles}, "
                  f"outside passes {cycles - bench.correlator.pass_cycles}")
    assert condition <= 1e3, f"capture not well conditioned ({condition:.1f})"
    assert error <= 1e-3, f"relative error {error:.2e} above 1e-3"

    want_ep = bench.correlator.ep_sums[0] / bench.correlator.ep_sums[1]
    assert abs(ep - want_ep) <= 1e-5 * want_ep, f"ep {ep} expected {want_ep}"
    assert rose == 0

    expected_passes = math.ceil((NUM_COEFS * (NUM_COEFS + 1) // 2 + NUM_COEFS + 1) / LANES)
    assert bench.correlator.passes == expected_passes

    # tables: replica load of the identity, then the shadow bank
    replica = [w for w in bench.table_writes if w[0] == 1]
    shadow = [w for w in bench.table_writes if w[0] == 0]
    assert len(replica) == 64 * MEMORY_DEPTH and len(shadow) == 64 * MEMORY_DEPTH
    for _, tap, node, value, _ in replica:
        want = 2**15 if tap == 0 else 0
        assert abs(value - want) <= 1, f"replica tap {tap} node {node}: {value}"
    model = table_model(got)
    worst = max(abs(value - model[tap, node]) for _, tap, node, value, _ in shadow)
    dut._log.info(f"largest table difference {worst:.2f} LSB")
    assert worst <= 2, f"table differs by {worst:.2f} LSB"

    # The budget is stated for 15 coefficients; the replica load adds one conversion.
    outside = cycles - bench.correlator.pass_cycles
    if NUM_COEFS == 15:
        assert outside <= BUDGET_SOLVE_AND_CONVERT + 2000, f"{outside} cycles outside passes"


@cocotb.test()
async def zero_capture_is_singular(dut):
    bench = Bench(dut)
    await bench.start()
    x, y = capture("zero", seed=2)
    bench.correlator = Correlator(x, y)
    status, _, _, _, _ = await bench.run_job(JOB_SOLVE, channel=2)
    assert status == ST_SINGULAR, f"status {status}"
    assert not [w for w in bench.table_writes if w[0] == 0], "a shadow table was written"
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
    assert not [w for w in bench.table_writes if w[0] == 0], "a shadow table was written"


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
    assert not [w for w in bench.table_writes if w[0] == 0], "a rolled-back solve wrote a table"


@cocotb.test()
async def lms_is_refused(dut):
    bench = Bench(dut)
    await bench.start()
    status, _, _, _, cycles = await bench.run_job(JOB_LMS)
    assert status == ST_BAD_COMMAND and cycles < 10


@cocotb.test()
async def window_identity_and_busy(dut):
    bench = Bench(dut)
    await bench.start()
    re, err = await bench.window_read(3 * 1024 + 0x000)
    assert (re, err) == (f32_bits(1.0), 0)
    re, err = await bench.window_read(3 * 1024 + 0x002)
    assert (re, err) == (0, 0)
    re, err = await bench.window_read(3 * 1024 + 0x080 + 2 * 5)
    assert (re, err) == (f32_bits(1.0), 0)
    re, err = await bench.window_read(3 * 1024 + 0x200)
    assert (re, err) == (0, 0)


@cocotb.test()
async def every_fma_matches_softfloat(dut):
    """Runs a solve with the FMA monitor on and checks each logged operation with softfloat."""
    import sys

    sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "fma"))
    from fp_vectors import ref_fma, same_result

    log_name = os.environ.get("SOLVE_FMA_LOG", "")
    if not log_name:
        assert False, "SOLVE_FMA_LOG names no log, so the monitor cannot be checked"
    open(log_name, "w").close()
    bench = Bench(dut)
    await bench.start()
    x, y = capture("pa", seed=5)
    bench.correlator = Correlator(x, y)
    status, _, _, _, _ = await bench.run_job(JOB_SOLVE, channel=0)
    assert status == ST_OK
    await ClockCycles(dut.clk, 4)
    checked = 0
    bad = []
    with open(log_name) as log:
        for line in log:
            a, b, c, result = (int(field, 16) for field in line.split())
            checked += 1
            if not same_result(result, ref_fma(a, b, c)):
                bad.append(line.strip())
    dut._log.info(f"{checked} solver FMAs checked against softfloat")
    assert checked > 1000, "the monitor logged too few operations"
    assert not bad, f"{len(bad)} FMAs differ, first {bad[:5]}"
