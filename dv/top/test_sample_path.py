import os

import cocotb
import numpy as np

from model.build import LAT_TOTAL, STAGE_LUT, STAGE_POLY
from model.ingress import AT_SAMPLE
from tb_cover_sample import GAP_PATTERNS, cover_gap_pattern, covered
from tb_sample import (
    TAIL,
    Stimulus,
    assert_latency,
    check_channels,
    configure_cfr,
    counters,
    index_at,
    latency_of,
    poly_words,
    prepared,
    swap_monitor_check,
    write_all_tables,
)
from tb_stimulus import gap_pattern, gaussian_iq, random_iq, sinc_pulse

SEED = 20260
RANDOM_CYCLES = int(os.environ.get("HDP_RANDOM_CYCLES", "4000"))


# RANDOM TRAFFIC
@cocotb.test()
async def random_traffic_identity(dut):
    """Identity tables and CFR off: every sample leaves unchanged exactly LAT_TOTAL cycles later."""
    bench, models = await prepared(dut)
    rng = np.random.default_rng(SEED)
    n = RANDOM_CYCLES
    stim = Stimulus(n, bench.channels)
    for channel in range(bench.channels):
        stim.valid[: n - TAIL, channel] = gap_pattern(rng, n - TAIL, channel)
        stim.i[:, channel], stim.q[:, channel] = random_iq(rng, n, unique=True)
    rec = await bench.run(stim)

    for channel in range(bench.channels):
        cover_gap_pattern(GAP_PATTERNS[channel % len(GAP_PATTERNS)])
    assert check_channels(models, stim, rec, dut._log) == 0
    for channel in range(bench.channels):
        seen = latency_of(stim, rec, channel)
        accepted = int(stim.valid[:, channel].sum())
        dut._log.info("ch%d: %d samples, latencies %s", channel, len(seen), sorted(set(seen.tolist())))
        assert len(seen) == accepted
        assert set(seen.tolist()) <= {LAT_TOTAL}


@cocotb.test()
async def random_traffic(dut):
    """Both CFR stages, random tables committed at a sample index, gaps on every channel."""
    bench, models = await prepared(dut)
    build = bench.build
    rng = np.random.default_rng(SEED + 1)
    pulse = sinc_pulse(0.1)
    for channel in range(bench.channels):
        await configure_cfr(bench, models, channel, (18000, 19660), (4, 2), (pulse, None))

    n = RANDOM_CYCLES + 300 * bench.channels
    stim = Stimulus(n, bench.channels)
    for channel in range(bench.channels):
        stim.valid[: n - TAIL, channel] = gap_pattern(rng, n - TAIL, channel)
        stim.i[:, channel], stim.q[:, channel] = gaussian_iq(rng, n, 9830)
        burst = int(rng.integers(n // 4, n // 2))
        stim.i[burst:burst + 40, channel], stim.q[burst:burst + 40, channel] = random_iq(rng, 40)

    done, _ = write_all_tables(stim, rng, build, 2)
    for channel in range(bench.channels):
        target = index_at(stim, channel, done + 10) + 30
        stim.arm(done + 10, channel, AT_SAMPLE, lut=True, poly=True, sample=target)
        back = index_at(stim, channel, (done + n) // 2) + int(rng.integers(1, 20))
        stim.arm((done + n) // 2, channel, AT_SAMPLE, lut=bool(channel % 2), poly=not channel % 2,
                 sample=back)
    rec = await bench.run(stim)

    mismatches = check_channels(models, stim, rec, dut._log)
    swap_monitor_check(models, rec, dut._log, stim)
    assert mismatches == 0
    assert_latency(stim, rec, dut._log)
    saturated, skipped = counters(dut, bench.channels)
    for channel, model in enumerate(models):
        dut._log.info("ch%d: saturated %d (model %d), skipped %d (model %d)", channel,
                      saturated[channel], model.last.saturated, skipped[channel], model.last.skipped)
        assert saturated[channel] == model.last.saturated
        assert skipped[channel] == model.last.skipped
    assert covered("sample.saturated") and covered("sample.cfr.skipped")


# ENVELOPE AT FULL SCALE
def full_scale_samples(rng, count):
    """Samples at or above full scale, including the exact full-scale points on both axes."""
    exact = [(-32768, 0), (0, -32768), (-32768, -32768), (32767, 32767), (-32768, 32767)]
    angle = rng.uniform(0, 2 * np.pi, count - len(exact))
    radius = rng.uniform(32768, 46340, count - len(exact))
    rest = [(int(np.clip(round(r * np.cos(a)), -32768, 32767)),
             int(np.clip(round(r * np.sin(a)), -32768, 32767))) for r, a in zip(radius, angle)]
    points = exact + [p for p in rest if p[0] ** 2 + p[1] ** 2 >= 32768**2]
    return np.array(points, dtype=np.int64)


@cocotb.test()
async def full_scale_last_node(dut):
    """An envelope at or above full scale uses the last node exactly, in both tables."""
    bench, models = await prepared(dut)
    build = bench.build
    rng = np.random.default_rng(SEED + 2)
    ones = np.tile([1 << 15, 0], (build.lut_nodes, 1))
    lut_table = [ones.copy()]
    lut_table[0][-1] = (9000, -7000)  # last node far from its neighbour
    lut_table[0][-2] = (20000, 5000)
    poly_ones = [np.tile([1 << 15, 0], (64, 1))] + [np.zeros((64, 2), dtype=np.int64)] * (build.memory_depth - 1)
    poly_table = [t.copy() for t in poly_ones]
    poly_table[0][-1] = (11000, 6000)
    poly_table[0][-2] = (25000, -3000)

    points = full_scale_samples(rng, 200)
    count = len(points)
    lut_write = 2 + bench.channels * build.lut_nodes
    lut_phase = lut_write + 40
    poly_write = lut_phase + count + 4 + bench.channels * poly_words(build)
    poly_phase = poly_write + 40
    n = poly_phase + count + TAIL
    stim = Stimulus(n, bench.channels)
    cycle = 2
    for channel in range(bench.channels):
        cycle = stim.table(cycle, channel, STAGE_LUT, lut_table)
    for channel in range(bench.channels):
        stim.arm(cycle + 2, channel, AT_SAMPLE, lut=True, poly=False, sample=1)
    for channel in range(bench.channels):
        stim.valid[0, channel] = 1
        for base in (lut_phase, poly_phase):
            stim.valid[base:base + count, channel] = 1
            stim.i[base:base + count, channel] = points[:, 0]
            stim.q[base:base + count, channel] = points[:, 1]

    # The gain table goes back to its identity bank and the polynomial table comes in
    cycle = lut_phase + count + 4
    for channel in range(bench.channels):
        cycle = stim.table(cycle, channel, STAGE_POLY, poly_table)
    for channel in range(bench.channels):
        stim.arm(cycle + 2, channel, AT_SAMPLE, lut=True, poly=True, sample=1 + count)
    rec = await bench.run(stim)

    assert check_channels(models, stim, rec, dut._log) == 0

    # Independent check: x times the last node, with no interpolation involved
    last_lut = complex(*lut_table[0][-1]) / (1 << 15)
    last_poly = complex(*poly_table[0][-1]) / (1 << 15)
    for channel in range(bench.channels):
        for base, gain in ((lut_phase, last_lut), (poly_phase, last_poly)):
            x = points[:, 0] + 1j * points[:, 1]
            seen = rec.i[base + LAT_TOTAL:base + LAT_TOTAL + count, channel] + 1j * rec.q[
                base + LAT_TOTAL:base + LAT_TOTAL + count, channel]
            want = x * gain
            assert rec.valid[base + LAT_TOTAL:base + LAT_TOTAL + count, channel].all()
            error = np.abs(seen - want)
            dut._log.info("ch%d phase %d: worst distance from x * last node %.2f LSB", channel, base,
                          error.max())
            assert error.max() <= 1.0
    assert covered("sample.last_node")


# TDD GATING
@cocotb.test()
async def tdd_gating(dut):
    """Samples that entered with tdd_tx_on low leave as zero, valid unchanged, at the same latency."""
    bench, models = await prepared(dut)
    rng = np.random.default_rng(SEED + 3)
    n = 2500
    stim = Stimulus(n, bench.channels)
    for channel in range(bench.channels):
        stim.valid[: n - TAIL, channel] = gap_pattern(rng, n - TAIL, channel)
        stim.i[:, channel], stim.q[:, channel] = random_iq(rng, n, unique=True)
        tdd = np.ones(n, dtype=np.int64)
        k = int(rng.integers(0, 50))
        while k < n:
            length = int(rng.integers(1, 120))
            tdd[k:k + length] = 0
            k += length + int(rng.integers(1, 200))
        tdd[5 + channel] = 0  # a single-cycle off period
        stim.tdd[:, channel] = tdd
    rec = await bench.run(stim)

    assert check_channels(models, stim, rec, dut._log) == 0
    assert_latency(stim, rec, dut._log)
    for channel in range(bench.channels):
        gated = (stim.tdd[: n - LAT_TOTAL, channel] == 0) & (stim.valid[: n - LAT_TOTAL, channel] == 1)
        out = slice(LAT_TOTAL, n)
        assert not rec.i[out, channel][gated].any() and not rec.q[out, channel][gated].any()
        assert rec.valid[out, channel][gated].all()
        dut._log.info("ch%d: %d gated samples", channel, int(gated.sum()))
    assert covered("sample.tdd.off_length")


# RESET
@cocotb.test()
async def reset_handshake(dut):
    """tready is low in reset and rises in the cycle after the first edge that samples rst_n high.

    A sample is presented in every cycle, so one that is accepted while tready is low comes out.
    """
    bench, models = await prepared(dut)
    rng = np.random.default_rng(SEED + 4)
    n = 700
    stim = Stimulus(n, bench.channels)
    stim.valid[: n - TAIL, :] = 1
    for channel in range(bench.channels):
        stim.i[:, channel], stim.q[:, channel] = random_iq(rng, n, unique=True)
    stim.rst_n[100:104] = 0  # long reset
    stim.rst_n[300] = 0  # one-cycle reset
    stim.rst_n[440:442] = 0
    rec = await bench.run(stim)

    mismatches = check_channels(models, stim, rec, dut._log)
    for k in np.nonzero(stim.rst_n == 0)[0]:
        assert not rec.tready[k].any(), f"tready high in reset cycle {k}"
        assert not rec.tready[k + 1].any(), f"tready high in cycle {k + 1}, after a reset edge"
    assert mismatches == 0
    assert covered("sample.reset.length")


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset under traffic with CFR and tables active, then a transfer in the first cycle after it.

    No sample in flight survives, every register reads as an invalid zero sample, the tables return
    to identity with bank select 0, and the sample index restarts at zero.
    """
    bench, models = await prepared(dut)
    build = bench.build
    rng = np.random.default_rng(SEED + 5)
    pulse = sinc_pulse(0.12)
    for channel in range(bench.channels):
        await configure_cfr(bench, models, channel, (17000, 18500), (3, 5), (pulse, pulse))

    n = 1200 * bench.channels + 1500
    stim = Stimulus(n, bench.channels)
    for channel in range(bench.channels):
        stim.valid[: n - TAIL, channel] = gap_pattern(rng, n - TAIL, channel)
        stim.i[:, channel], stim.q[:, channel] = gaussian_iq(rng, n, 9000)
    done, _ = write_all_tables(stim, rng, build, 2)
    for channel in range(bench.channels):
        stim.arm(done + 2, channel, AT_SAMPLE, sample=index_at(stim, channel, done + 2) + 5)

    # one-cycle reset with traffic, then a sample in the first cycle that accepts one
    first = done + 300
    stim.rst_n[first] = 0
    stim.valid[first:first + 4, :] = 1
    # tables again, committed at sample 0 of the new count, then a three-cycle reset
    again, _ = write_all_tables(stim, rng, build, first + 2)
    for channel in range(bench.channels):
        stim.arm(again + 2, channel, AT_SAMPLE, sample=index_at(stim, channel, again + 2) + 3)
    second = again + 400
    stim.rst_n[second:second + 3] = 0
    stim.valid[second + 3:second + 6, :] = 1
    rec = await bench.run(stim)

    assert check_channels(models, stim, rec, dut._log) == 0
    for k in (first + 1, second + 3):
        assert not rec.lut_active[k].any() and not rec.poly_active[k].any()
