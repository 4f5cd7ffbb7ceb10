import cocotb
import numpy as np

from model.build import LAT_INGRESS, LAT_LUT, LAT_MAG, STAGE_LUT, STAGE_POLY
from model.ingress import AT_NEXT_TDD, AT_NOW, AT_SAMPLE
from model.wide import LANES, LAT_CFR_WIDE
from tb_sample import TAIL, SampleBench, Stimulus
from tb_stimulus import random_lut_table, random_poly_table
from tb_wide import (bank_read_check, check_pairs, latency_check, pair_models, pairs_built, set_wide,
                     swap_monitor_check, valid_beats_before, wide_latency)
from test_wide_sample import full_tables, narrow_traffic, wide_bench, wide_traffic

SEED = 2718
INDEX_MASK = (1 << 32) - 1


async def run_and_check(dut, bench, models, stim, latency=True, flushes=None):
    rec = await bench.run(stim)
    mismatches = check_pairs(models, stim, rec, dut._log, flushes)
    monitors = swap_monitor_check(models, rec, dut._log, stim)
    banks = bank_read_check(models, rec, dut._log, stim)
    for model in models:
        for lane in range(LANES):
            dut._log.info("pair %d lane %d: tags in cycles %s", model.pair, lane,
                          [s[0] for s in model.last[lane].swaps])
    assert mismatches == 0
    assert monitors == 0
    assert banks == 0
    if latency:
        assert not latency_check(models, stim, rec, dut._log)
    return rec


def valid_beat_at(stim, pair, count):
    """Cycle of the valid beat with the given number of valid beats before it."""
    even = 2 * pair
    seen = np.cumsum(stim.valid[:, even]) - stim.valid[:, even]
    hits = np.nonzero((seen == count) & (stim.valid[:, even] == 1))[0]
    return int(hits[0])


# SWAPS AT EVEN AND ODD T
@cocotb.test()
async def wide_swap_even_odd(dut):
    """Swaps at an even and an odd sample index, an odd T followed by a long gap, a rollback at the
    next beat, CLEAR, a swap at the next TDD edge and a dropped arm, against the combined model."""
    bench, models = await wide_bench(dut)
    build = bench.build
    rng = np.random.default_rng(SEED)
    span = 900
    n = 7 * span + TAIL
    stim = Stimulus(n, bench.channels)
    wide_traffic(rng, stim, 0, 9000, gaps=0.15)
    narrow_traffic(rng, stim, range(LANES, bench.channels), 9000)

    # both stages at an even T
    lut, poly = full_tables(rng, build)
    cycle = stim.table(2, 0, STAGE_LUT, lut)
    cycle = stim.table(cycle, 0, STAGE_POLY, poly)
    stim.arm(cycle + 1, 0, AT_SAMPLE, sample=2 * valid_beats_before(stim, 0, cycle + 2) + 40)

    # gain table alone at an odd T on the last valid beat before a gap of 300 beats
    base = span
    target = 2 * valid_beats_before(stim, 0, base + 60) + 1
    beat = valid_beat_at(stim, 0, target // 2)
    stim.valid[beat + 1:beat + 301, :LANES] = 0
    stim.arm(base, 0, AT_SAMPLE, lut=True, poly=False, sample=target)
    dut._log.info("odd T %d on the beat of cycle %d, then a gap", target, beat)

    # polynomial alone into a new bank at an odd T on a gap-free stretch
    base = 2 * span
    cycle = stim.table(base, 0, STAGE_POLY, list(random_poly_table(rng, build.memory_depth)))
    stim.arm(cycle + 1, 0, AT_SAMPLE, lut=False, poly=True,
             sample=2 * valid_beats_before(stim, 0, cycle + 2) + 17)

    # rollback of the polynomial at the next beat, the next beat being a gap
    base = 3 * span
    stim.valid[base + 1, :LANES] = 0
    stim.arm(base, 0, AT_NOW, lut=False, poly=True)

    # CLEAR with both stages out of identity
    base = 4 * span
    cycle = stim.table(base, 0, STAGE_LUT, random_lut_table(rng, build.lut_nodes))
    stim.arm(cycle + 1, 0, AT_NOW, lut=True, poly=False)
    stim.clear(cycle + 300, 0)

    # next TDD edge, armed while the flag is high, then a dropped arm
    base = 5 * span
    lut, poly = full_tables(rng, build)
    cycle = stim.table(base, 0, STAGE_LUT, lut)
    cycle = stim.table(cycle, 0, STAGE_POLY, poly)
    stim.arm(cycle + 1, 0, AT_NEXT_TDD)
    stim.tdd[cycle + 40:cycle + 70, :LANES] = 0
    drop = 6 * span
    stim.arm(drop, 0, AT_SAMPLE, sample=2 * valid_beats_before(stim, 0, drop + 1) + 81)
    stim.disarm(drop + 20, 0)
    for channel in range(LANES, bench.channels):
        stim.arm(drop, channel, AT_NOW)
    await run_and_check(dut, bench, models, stim)
    assert len(models[0].last[1].swaps) == 6, f"the stimulus gave {models[0].last[1].swaps}"


@cocotb.test()
async def wide_swap_odd_then_gap_each_stage(dut):
    """Odd T with the next cycle a gap, and odd T on the beat before the TDD flag falls, for each
    stage, so the even lane follows on a gap and on a gated beat."""
    bench, models = await wide_bench(dut)
    build = bench.build
    rng = np.random.default_rng(SEED + 1)
    span = 700
    n = 4 * span + TAIL
    stim = Stimulus(n, bench.channels)
    wide_traffic(rng, stim, 0, 9000, gaps=0.0)
    cycle = 2
    for number, (lut, poly) in enumerate(((True, True), (True, False), (False, True), (True, True))):
        tables = full_tables(rng, build)
        base = number * span + 2
        cycle = stim.table(base, 0, STAGE_LUT, tables[0]) if lut else base
        cycle = stim.table(cycle, 0, STAGE_POLY, tables[1]) if poly else cycle
        target = 2 * valid_beats_before(stim, 0, cycle + 100) + 1
        beat = valid_beat_at(stim, 0, target // 2)
        if number % 2:
            stim.tdd[beat + 1:beat + 20, :LANES] = 0
        else:
            stim.valid[beat + 1:beat + 5, :LANES] = 0
        stim.arm(cycle + 1, 0, AT_SAMPLE, lut=lut, poly=poly, sample=target)
    await run_and_check(dut, bench, models, stim)


# LAST SAMPLE INDEX
@cocotb.test()
async def wide_swap_last_index(dut):
    """T = 2^32 - 1 and 2^32 - 2 wait for the index to wrap: no lane swaps within the run, and an
    arm for a near T afterwards still lands on its sample."""
    bench, models = await wide_bench(dut)
    build = bench.build
    rng = np.random.default_rng(SEED + 2)
    n = 2400
    stim = Stimulus(n, bench.channels)
    wide_traffic(rng, stim, 0, 9000, gaps=0.1)
    lut, poly = full_tables(rng, build)
    cycle = stim.table(2, 0, STAGE_LUT, lut)
    cycle = stim.table(cycle, 0, STAGE_POLY, poly)
    stim.arm(cycle + 1, 0, AT_SAMPLE, sample=INDEX_MASK)
    later = cycle + 600
    stim.disarm(later - 1, 0)
    stim.arm(later, 0, AT_SAMPLE, lut=False, poly=True, sample=INDEX_MASK - 1)
    last = later + 600
    stim.disarm(last - 1, 0)
    stim.arm(last, 0, AT_SAMPLE, sample=2 * valid_beats_before(stim, 0, last + 1) + 9)
    rec = await run_and_check(dut, bench, models, stim)
    lanes = models[0].last
    assert [s[0] for s in lanes[1].swaps] == [valid_beat_at(stim, 0, valid_beats_before(stim, 0, last + 1) + 4)]
    assert not rec.tag_issued[:last, :LANES].any(), "a lane tagged a sample before the index wrapped"


# RESET DURING A SWAP
def reset_points(build):
    cfr_end = LAT_INGRESS + LAT_CFR_WIDE
    return {
        "arm cycle": 0,
        "tagged beat": 1,
        "even lane follows": 2,
        "tag in the CFR": 30,
        "tag at the gain table": cfr_end + LAT_MAG,
        "tag at the polynomial stage": cfr_end + LAT_LUT + LAT_MAG,
        "tag at the output": wide_latency(build),
    }


@cocotb.test()
async def wide_reset_during_swap(dut):
    """Reset with an odd-T tag at each point in flight: both lanes return to narrow pass-through with
    bank select 0, and no swap pulse follows."""
    bench = SampleBench(dut)
    await bench.start()
    await bench.release_reset()
    assert pairs_built(dut, bench.channels)
    build = bench.build
    rng = np.random.default_rng(SEED + 3)
    failures = []
    for name, offset in reset_points(build).items():
        await set_wide(bench, 1)
        models = pair_models(bench, {0})
        n = 1400
        stim = Stimulus(n, bench.channels)
        wide_traffic(rng, stim, 0, 9000, gaps=0.0)
        lut, poly = full_tables(rng, build)
        cycle = stim.table(2, 0, STAGE_LUT, lut)
        cycle = stim.table(cycle, 0, STAGE_POLY, poly)
        arm = cycle + 20
        stim.arm(arm, 0, AT_SAMPLE, sample=2 * valid_beats_before(stim, 0, arm + 1) + 1)
        reset = arm + offset
        stim.rst_n[reset] = 0
        dut._log.info("reset at the %s, cycle %d", name, reset)
        rec = await bench.run(stim)
        mismatches = check_pairs(models, stim, rec, dut._log, label=f"{name}: ")
        monitors = swap_monitor_check(models, rec, dut._log, stim)
        after = slice(reset + 1, n)
        if mismatches or monitors:
            failures.append(name)
        if rec.lut_active[after, :LANES].any() or rec.poly_active[after, :LANES].any():
            failures.append(f"{name}: bank select not 0 after reset")
        latency = build.latency
        k = np.arange(reset + 1, n - latency)
        k = k[(stim.valid[k, 0] & rec.tready[k, 0]) == 1]
        for channel in range(LANES):
            if not np.array_equal(rec.i[k + latency, channel], stim.i[k, channel]):
                failures.append(f"{name}: ch{channel} not a pass-through after reset")
    assert not failures, "; ".join(failures)
