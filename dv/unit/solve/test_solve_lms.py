"""LMS jobs of hdp_solve against the binary32 reference of the table update, with a stand-in for the
LMS passes of hdp_corr."""

import math

import numpy as np

import cocotb
from cocotb.triggers import FallingEdge

import lms_reference as ref
from test_solve import (
    CAPTURE_LEN,
    COEF_MAX,
    JOB_EP,
    JOB_LMS,
    JOB_SOLVE,
    LUT_NODES,
    ST_FAULT,
    ST_OK,
    ST_ROLLED_BACK,
    ST_SINGULAR,
    Bench,
    Correlator,
    capture,
    f32_bits,
)

LMS_BLOCK = 16
LMS_FRAME = 19
IDENTITY = [(ref.ONE, 0)] * LUT_NODES
X_MAX = 2**17 - 1
E_MAX = 2**18 - 1
VERIFY_MARGIN = f32_bits(0.1)
# Cost of an LMS job (units/lms.rst, Cycle cost): node loops and fixed part of a job that writes the
# table and of one that ends with SINGULAR, and what the rise test adds
LMS_NODE_LOOPS = 6
LMS_FIXED_CYCLES = 305
LMS_SINGULAR_NODE_LOOPS = 4
LMS_SINGULAR_FIXED_CYCLES = 301
LMS_RISE_CYCLES = 65


def lms_samples(length, seed, full_scale_at=None, amplitudes=(0.02, 0.98)):
    """Analysis samples of an aligned capture: x_al in Q15, e = x_al - y~ from a PA whose gain sags
    and turns with the envelope, and the gain-table envelope of x_al. Sample full_scale_at is at full
    scale on the last node, and the one after it has the widest x and e of the sample format."""
    rng = np.random.default_rng(seed)
    samples = []
    for index in range(length):
        amplitude = rng.uniform(*amplitudes)
        phase = rng.uniform(0, 2 * math.pi)
        x = amplitude * complex(math.cos(phase), math.sin(phase))
        if index == full_scale_at:
            x = complex((2**15 - 1) / 2**15, 0)
        gain = 1 - 0.08 * abs(x) ** 2 * complex(math.cos(0.4), math.sin(0.4))
        noise = complex(*rng.normal(0, 2e-4, 2))
        y = x * gain + noise
        x_i, x_q = (int(np.clip(round(part * 2**15), -X_MAX - 1, X_MAX))
                    for part in (x.real, x.imag))
        e_i = int(np.clip(x_i - round(y.real * 2**15), -E_MAX - 1, E_MAX))
        e_q = int(np.clip(x_q - round(y.imag * 2**15), -E_MAX - 1, E_MAX))
        scale = (LUT_NODES - 1) * min(abs(complex(x_i, x_q)) / 2**15, 1.0)
        node = min(int(scale), LUT_NODES - 2)
        frac = int(min(4096, round((scale - node) * 4096)))
        if index == full_scale_at:
            node, frac = LUT_NODES - 2, 4096
        if full_scale_at is not None and index == full_scale_at + 1:
            x_i, x_q, e_i, e_q = -X_MAX - 1, X_MAX, -E_MAX - 1, E_MAX
            node, frac = LUT_NODES - 2, 4096
        samples.append(dict(x_i=x_i, x_q=x_q, e_i=e_i, e_q=e_q, node=node, frac=frac))
    return samples


def single_step_samples(length, e_i, e_q):
    """x = 1 on node 0 with error (e_i, e_q) in the first sample, and x = 0 in the rest. The first
    sample sees D = 0 and the others add exact zeros, so with mu = 2^-1 node 0 of F is
    F0 + (e_i + j e_q) 2^-16 and every other node keeps F0."""
    first = dict(x_i=2**15, x_q=0, e_i=e_i, e_q=e_q, node=0, frac=0)
    rest = dict(x_i=0, x_q=0, e_i=0, e_q=0, node=0, frac=0)
    return [first] + [dict(rest) for _ in range(length - 1)]


def same_bits(got, want):
    """Bit for bit, except that every NaN matches every NaN."""
    def nan(bits):
        return (bits & 0x7F80_0000) == 0x7F80_0000 and (bits & 0x7F_FFFF) != 0
    return all(g == w or (nan(g) and nan(w)) for pair in zip(got, want) for g, w in zip(*pair))


def expected_blocks(length, sweeps):
    blocks = []
    for _ in range(sweeps):
        for first in range(0, length, LMS_BLOCK):
            blocks.append((first, min(LMS_BLOCK, length - first)))
    return blocks


async def setup(dut, seed, length=CAPTURE_LEN, full_scale_at=None):
    bench = Bench(dut)
    await bench.start()
    x, y = capture("pa", seed=seed)
    bench.correlator = Correlator(x, y)
    bench.lms_stream = lms_samples(length, seed, full_scale_at)
    return bench


async def run_lms(bench, channel, length, sweeps, mu_exp, start_table, **job):
    """Runs one LMS job and checks its table writes and the stored copy against the reference. A
    table that the reference finds outside the table range must end the job with SINGULAR, with no
    table write and the shadow copy as it was. Returns the reference table, the cycles and EP."""
    dut = bench.dut
    delta = ref.update_loop(bench.lms_stream[:length], sweeps, mu_exp, LUT_NODES)
    table = ref.final_table(delta, start_table)
    in_range = ref.in_table_range(table)
    if not in_range:
        shadow_before = await bench.read_table(channel, shadow=True)

    since = bench.cycle
    passes_before = len(bench.lms_passes)
    pass_cycles_before = bench.correlator.pass_cycles
    status, ep, rose, close, cycles = await bench.run_job(
        JOB_LMS, channel=channel, length=length, sweeps=sweeps, exponent=mu_exp, **job)
    writes = [w for w in bench.lut_writes if w[3] >= since]

    if in_range:
        assert status == ST_OK, f"status {status} of an LMS job"
        assert [w[1] for w in writes] == list(range(LUT_NODES)), "gain-table writes not node by node"
        assert all(w[0] == channel for w in writes), "a gain-table write names another channel"
        for node, (_, _, value, _) in enumerate(writes):
            want = complex(ref.to_fixed(table[node][0]), ref.to_fixed(table[node][1]))
            assert value == want, f"node {node}: table write {value}, reference {want}"
        stored = await bench.read_table(channel, shadow=True)
        assert same_bits(stored, table), (
            f"shadow table copy differs, first node "
            f"{next(k for k in range(LUT_NODES) if stored[k] != table[k])}")
    else:
        assert status == ST_SINGULAR, f"status {status} of an LMS job out of the table range"
        assert not writes, f"{len(writes)} gain-table writes from an LMS out of the table range"
        stored = await bench.read_table(channel, shadow=True)
        assert stored == shadow_before, "an LMS out of the table range changed the shadow copy"

    job_passes = bench.lms_passes[passes_before:]
    blocks = [(first, count) for first, count, _, _ in job_passes]
    assert blocks == expected_blocks(length, sweeps), "LMS passes are not the blocks of the sweeps"

    # cost of units/lms.rst: EP pass, frames, the node loops, first block and a fixed part
    ep_pass = bench.correlator.pass_cycles - pass_cycles_before
    first_block = job_passes[0][3] - job_passes[0][2] + 1
    frames = LMS_FRAME * (length * sweeps + 3)
    node_loops = (LMS_NODE_LOOPS if in_range else LMS_SINGULAR_NODE_LOOPS) * LUT_NODES
    fixed = cycles - ep_pass - frames - node_loops - first_block
    dut._log.info(f"LMS len {length}, sweeps {sweeps}, mu 2^-{mu_exp}, N {LUT_NODES}: status "
                  f"{status}, {cycles} cycles from request to done (EP pass {ep_pass}, frames "
                  f"{frames}, first block {first_block}, fixed {fixed})")
    want = (LMS_FIXED_CYCLES if in_range else LMS_SINGULAR_FIXED_CYCLES)
    want += LMS_RISE_CYCLES if job.get("verify") else 0
    assert fixed == want, f"fixed part {fixed}, units/lms.rst gives {want}"
    return table, cycles, ep


@cocotb.test()
async def lms_matches_reference(dut):
    """Identity F0, then the result committed as the active copy and adapted again."""
    bench = await setup(dut, seed=21, full_scale_at=37)
    channel = 1
    first_table, _, ep = await run_lms(bench, channel, CAPTURE_LEN, 4, 9, IDENTITY)
    want_ep = bench.correlator.ep_sums[0] / bench.correlator.ep_sums[1]
    assert abs(ep - want_ep) <= 1e-5 * want_ep, f"ep {ep} expected {want_ep}"
    active = await bench.read_table(channel, shadow=False)
    assert active == IDENTITY, "the active table copy changed"

    # the sequencer commits the candidate: bank 1 becomes active
    dut.bank_lut_active.value = 1 << channel
    await FallingEdge(dut.clk)
    assert await bench.read_table(channel, shadow=False) == first_table
    assert await bench.read_table(channel, shadow=True) == IDENTITY
    length = 200  # the last block of each sweep is short
    await run_lms(bench, channel, length, 2, 5, first_table)

    # CLEAR sets identity in both copies
    dut.bank_clear.value = 1 << channel
    await FallingEdge(dut.clk)
    dut.bank_clear.value = 0
    assert await bench.read_table(channel, shadow=True) == IDENTITY
    assert await bench.read_table(channel, shadow=False) == IDENTITY


@cocotb.test()
async def lms_step_sizes(dut):
    """Several mu, one and four sweeps, a full-scale sample on the last node, short captures."""
    bench = await setup(dut, seed=22, length=96, full_scale_at=5)
    bench.lms_latency = 12
    cocotb.start_soon(bench.check_fmas())
    for channel, (mu_exp, sweeps) in enumerate(((3, 1), (12, 4), (31, 1), (1, 1))):
        await run_lms(bench, channel % 4, 96, sweeps, mu_exp, IDENTITY)
    dut._log.info(f"{bench.fma_checked} FMAs checked against softfloat")
    assert bench.fma_checked > 4 * 7 * 96 * 7, "the monitor saw too few operations"
    assert not bench.fma_bad, f"{len(bench.fma_bad)} FMAs differ, first {bench.fma_bad[:5]}"


@cocotb.test()
async def lms_window_busy(dut):
    """The coefficient window answers with an error while an LMS job runs, and with the tables
    after it."""
    bench = await setup(dut, seed=29, length=64, full_scale_at=10)
    requested = await bench.request_job(JOB_LMS, channel=1, length=64, sweeps=1, exponent=8)
    assert await bench.window_read(1 * 1024 + 0x100) == (0, 1), "no error while LMS runs"
    assert await bench.window_read(1 * 1024 + 0x080) == (0, 1), "no error while LMS runs"
    status, _, _, _, _ = await bench.wait_done(requested)
    assert status == ST_OK
    assert await bench.window_read(1 * 1024 + 0x080) == (ref.ONE, 0)
    re, err = await bench.window_read(1 * 1024 + 0x100 + 2 * (LUT_NODES - 1))
    assert not err and re != ref.ONE, "the last node of the shadow copy was not written"
    assert await bench.window_read(1 * 1024 + 0x100 + 2 * LUT_NODES) == (0, 0), "node N is mapped"


@cocotb.test()
async def lms_rise_rolls_back(dut):
    """With job.verify, a rise ends the job with ROLLED_BACK and nothing written, and no rise goes
    on to a full job."""
    bench = await setup(dut, seed=23, length=64)
    want_ep = bench.correlator.ep_sums[0] / bench.correlator.ep_sums[1]
    status, _, rose, _, _ = await bench.run_job(JOB_LMS, channel=2, length=64, sweeps=1,
                                                exponent=8, verify=1, ep_base=want_ep * 0.5)
    assert status == ST_ROLLED_BACK and rose == 1, f"status {status}, rose {rose}"
    assert not bench.lut_writes, "a rolled-back LMS wrote the gain table"
    assert not bench.lms_passes, "a rolled-back LMS asked for samples"
    assert await bench.read_table(2, shadow=True) == IDENTITY

    await run_lms(bench, 2, 64, 1, 8, IDENTITY, verify=1, ep_base=want_ep)


@cocotb.test()
async def rise_test_with_floor(dut):
    """EP above base (1 + margin) but within the floor counts as no rise for EP, SOLVE and LMS."""
    bench = await setup(dut, seed=24, length=64)
    ep_value = bench.correlator.ep_sums[0] / bench.correlator.ep_sums[1]
    ep = f32_bits(ep_value)
    # a base whose limit without the floor lies just below EP, and a floor of 1% of EP
    base = f32_bits(ep_value / 1.1 * 0.999)
    floor = f32_bits(ep_value * 0.01)
    assert ref.f32_greater(ep, ref.rise_limit(base, VERIFY_MARGIN, 0)), "base leaves no rise"
    assert not ref.f32_greater(ep, ref.rise_limit(base, VERIFY_MARGIN, floor)), "floor too small"

    for kind in (JOB_EP, JOB_SOLVE, JOB_LMS):
        for floor_bits in (0, floor):
            dut.verify_floor.value = floor_bits
            limit = ref.rise_limit(base, VERIFY_MARGIN, floor_bits)
            want = ref.f32_greater(ep, limit)
            status, got_ep, rose, _, _ = await bench.run_job(
                kind, channel=0, length=64, sweeps=1, exponent=8 if kind == JOB_LMS else 20,
                verify=1, ep_base=base)
            assert f32_bits(got_ep) == ep, "EP differs between jobs of one capture"
            assert rose == want, f"job {kind}, floor {floor_bits:#x}: rose {rose}, expected {want}"
            if kind != JOB_EP:
                assert status == (ST_ROLLED_BACK if want else ST_OK), f"status {status}"
    dut.verify_floor.value = 0


async def abort_then_full_job(bench, channel, when, length=128, sweeps=2, mu_exp=6):
    """Aborts an LMS job when `when` holds, then checks that the next job matches the reference."""
    dut = bench.dut
    requested = await bench.request_job(JOB_LMS, channel=channel, length=length, sweeps=sweeps,
                                        exponent=mu_exp)
    await bench.until(when, "abort point", 400_000)
    dut.job_abort.value = 1
    aborted = bench.cycle
    await FallingEdge(dut.clk)
    dut.job_abort.value = 0
    status, _, _, _, _ = await bench.wait_done(requested)
    done = bench.cycle
    assert status == ST_FAULT, f"status {status} after an abort"
    # a pass accepted up to the cycle of the abort is owed its done
    returned = bench.pass_done_cycles[-1] if bench.pass_done_cycles else 0
    if returned > aborted:
        assert returned < done <= returned + 4, "done not right behind the accepted pass"
    else:
        assert done - aborted <= 24, f"done {done - aborted} cycles after the abort"
    late = [w for w in bench.lut_writes if w[3] > aborted]
    assert not late, f"{len(late)} gain-table writes after the abort"
    assert not [p for p in bench.lms_passes if p[2] > aborted], "an LMS pass after the abort"
    kept = await bench.read_table(channel, shadow=True)
    assert kept == IDENTITY, "the aborted job stored a table"
    bench.lut_writes.clear()
    await run_lms(bench, channel, length, sweeps, mu_exp, IDENTITY)


@cocotb.test()
async def lms_abort_in_loop(dut):
    bench = await setup(dut, seed=25, length=128)
    await abort_then_full_job(
        bench, 3, lambda: len(bench.lms_passes) >= 6 and not bench.lms_pass_busy)


@cocotb.test()
async def lms_abort_in_pass(dut):
    bench = await setup(dut, seed=26, length=128)
    await abort_then_full_job(bench, 0, lambda: len(bench.lms_passes) >= 4 and bench.lms_pass_busy)


@cocotb.test()
async def lms_abort_in_table_writes(dut):
    bench = await setup(dut, seed=27, length=128)
    await abort_then_full_job(bench, 1, lambda: len(bench.lut_writes) >= LUT_NODES // 2)


@cocotb.test()
async def lms_fifo_holds_two_blocks(dut):
    """The next block is asked for only when a block of room is free, and the loop waits for the
    first block: with a slow first pass no sample is read before it has arrived."""
    bench = await setup(dut, seed=28, length=80)
    bench.lms_latency = 150
    await run_lms(bench, 2, 80, 1, 7, IDENTITY)
    accepts = [cycle for _, _, cycle, _ in bench.lms_passes]
    dut._log.info(f"LMS pass accepts at {accepts}")
    gaps = np.diff(accepts)
    # after the two blocks that fill the FIFO, a block is asked for about every 16 frames
    assert all(gap >= LMS_BLOCK * LMS_FRAME - 2 * LMS_FRAME for gap in gaps[2:]), gaps


@cocotb.test()
async def lms_divergence_is_singular(dut):
    """mu 2^-1 on a capture at full scale drives the loop unstable until the last two nodes are NaN.
    The job ends with SINGULAR, writes no table node and leaves the shadow copy of an earlier job, and
    every FMA of the diverging loop still matches softfloat."""
    bench = await setup(dut, seed=30, length=128)
    channel = 3
    await run_lms(bench, channel, 128, 1, 9, IDENTITY)
    kept = await bench.read_table(channel, shadow=True)
    assert kept != IDENTITY, "the first job left an identity shadow copy"

    bench.lms_stream = lms_samples(CAPTURE_LEN, 31, amplitudes=(0.99, 1.0))
    diverged = ref.final_table(ref.update_loop(bench.lms_stream, 4, 1, LUT_NODES), IDENTITY)
    non_finite = sum(1 for pair in diverged for part in pair if part & 0x7F80_0000 == 0x7F80_0000)
    dut._log.info(f"mu 2^-1: {non_finite} of {2 * LUT_NODES} parts of F are not finite")
    assert non_finite, "the reference loop did not overflow"

    cocotb.start_soon(bench.check_fmas())
    bench.lut_writes.clear()
    await run_lms(bench, channel, CAPTURE_LEN, 4, 1, IDENTITY)
    assert await bench.read_table(channel, shadow=True) == kept, "the shadow copy changed"
    assert not bench.fma_bad, f"{len(bench.fma_bad)} FMAs differ, first {bench.fma_bad[:5]}"

    # the smallest step of the specification on the same envelopes stays in range
    await run_lms(bench, channel, 128, 4, 4, IDENTITY)


@cocotb.test()
async def lms_range_edges(dut):
    """Node 0 of F set just below and at magnitude 4 in either part, from an earlier job's table made
    active. 4 - 2^-16 rounds to 2^17 and saturates, -(4 - 2^-16) rounds to -2^17, and 4.0 or -4.0
    end the job with SINGULAR."""
    bench = await setup(dut, seed=32, length=16)
    channel = 2
    below = 3 * 2**16 - 1  # 1 + below 2^-16 = 4 - 2^-16

    bench.lms_stream = single_step_samples(16, below, 0)
    first, _, _ = await run_lms(bench, channel, 16, 1, 1, IDENTITY)
    assert first[0][0] == 0x407F_FFC0 and ref.to_fixed(first[0][0]) == COEF_MAX
    dut.bank_lut_active.value = 1 << channel
    await FallingEdge(dut.clk)
    active = await bench.read_table(channel, shadow=False)
    assert active == first, "the committed table does not read back"

    # both parts just below 4 in magnitude: written, the imaginary part rounds to the negative limit
    bench.lms_stream = single_step_samples(16, 0, -(2**18 - 1))
    both, _, _ = await run_lms(bench, channel, 16, 1, 1, active)
    assert ref.to_fixed(both[0][1]) == -COEF_MAX - 1

    # one LSB of F0 more, and exactly -4 in the imaginary part
    for e_i, e_q in ((1, 0), (0, -(2**18))):
        bench.lms_stream = single_step_samples(16, e_i, e_q)
        await run_lms(bench, channel, 16, 1, 1, active)
        assert await bench.read_table(channel, shadow=True) == both, "the shadow copy changed"
