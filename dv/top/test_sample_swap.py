import copy

import cocotb
import numpy as np

from model.build import LAT_CFR, LAT_INGRESS, LAT_LUT, LAT_MAG, LAT_TOTAL, STAGE_LUT, STAGE_POLY
from model.ingress import AT_NEXT_TDD, AT_NOW, AT_SAMPLE
from tb_sample import (
    TAIL,
    Stimulus,
    assert_latency,
    bank_read_check,
    check_channels,
    index_at,
    poly_words,
    prepared,
    swap_monitor_check,
    write_all_tables,
)
from tb_cover_sample import cover_reset_position, covered
from tb_stimulus import gap_pattern, gaussian_iq, random_lut_table, random_poly_table

SEED = 31337


def boundary_report(models, stim, rec, log):
    """For every swap, the first output that differs from a run without it must be the tagged one.

    The model without the swap shows what the old banks give. The design output must leave those
    values exactly at the tagged sample, not one sample earlier or later.
    """
    failures = 0
    for channel, model in enumerate(models):
        for cycle, lut, poly in model.last.swaps:
            out = cycle + LAT_TOTAL
            if out >= stim.cycles or not stim.rst_n[cycle:out].all():
                continue
            kept = Stimulus(stim.cycles, stim.channels, stim.rst_n, stim.valid, stim.i, stim.q, stim.tdd)
            kept.events = [e for e in stim.events
                           if not (e[1] == channel and e[2] == "arm" and e[0] == armed_at(model, cycle))]
            old = copy.deepcopy(model.before).run(kept, channel)
            new = model.last
            seen = rec.i[:, channel] + 1j * rec.q[:, channel]
            was = old.i + 1j * old.q
            will = new.i + 1j * new.q
            window = range(max(out - 8, 0), min(out + 40, stim.cycles))
            departs = [k for k in window if rec.valid[k, channel] and seen[k] != was[k]]
            should = [k for k in window if new.valid[k] and will[k] != was[k]]
            first = departs[0] if departs else None
            want = should[0] if should else None
            log.info("ch%d swap (lut %d, poly %d) tagged in cycle %d: first output off the old banks in "
                     "cycle %s, expected %s", channel, lut, poly, cycle, first, want)
            if first != want:
                failures += 1
    return failures


def armed_at(model, tagged):
    """Cycle of the arm pulse that produced the tag on the given cycle."""
    return max(c for c in model.arm_cycles if c < tagged)


def moderate_traffic(rng, stim, rms=9000):
    n = stim.cycles
    for channel in range(stim.channels):
        stim.valid[: n - TAIL, channel] = gap_pattern(rng, n - TAIL, channel)
        stim.i[:, channel], stim.q[:, channel] = gaussian_iq(rng, n, rms)


async def run_and_check(dut, bench, models, stim, latency=True):
    for channel, model in enumerate(models):
        model.before = copy.deepcopy(model)
        model.arm_cycles = sorted(e[0] for e in stim.events if e[1] == channel and e[2] == "arm")
    rec = await bench.run(stim)
    mismatches = check_channels(models, stim, rec, dut._log)
    monitors = swap_monitor_check(models, rec, dut._log, stim)
    banks = bank_read_check(models, rec, dut._log, stim)
    boundaries = boundary_report(models, stim, rec, dut._log)
    assert mismatches == 0
    assert monitors == 0
    assert banks == 0
    assert boundaries == 0
    if latency:
        assert_latency(stim, rec, dut._log)
    return rec


# SWAP AT A SAMPLE INDEX
@cocotb.test()
async def swap_at_sample(dut):
    """Both stages, then each alone, then both again, each at a valid-sample index, under gaps."""
    bench, models = await prepared(dut)
    build = bench.build
    rng = np.random.default_rng(SEED)
    span = 700 + 300 * bench.channels
    n = 4 * span + TAIL
    stim = Stimulus(n, bench.channels)
    moderate_traffic(rng, stim)

    cycle, _ = write_all_tables(stim, rng, build, 2)
    for channel in range(bench.channels):
        stim.arm(cycle + 1, channel, AT_SAMPLE, sample=index_at(stim, channel, cycle + 1) + 20)
    # gain table alone, back to its identity bank
    a = span
    for channel in range(bench.channels):
        stim.arm(a, channel, AT_SAMPLE, lut=True, poly=False, sample=index_at(stim, channel, a) + 7)
    # polynomial alone, into a freshly written bank
    b = 2 * span
    cycle = b
    for channel in range(bench.channels):
        cycle = stim.table(cycle, channel, STAGE_POLY, random_poly_table(rng, build.memory_depth))
    for channel in range(bench.channels):
        stim.arm(cycle + 1, channel, AT_SAMPLE, lut=False, poly=True,
                 sample=index_at(stim, channel, cycle + 1) + 11)
    # both again
    c = 3 * span
    cycle = c
    for channel in range(bench.channels):
        cycle = stim.table(cycle, channel, STAGE_LUT, random_lut_table(rng, build.lut_nodes))
    for channel in range(bench.channels):
        stim.arm(cycle + 1, channel, AT_SAMPLE, sample=index_at(stim, channel, cycle + 1) + 3)
    await run_and_check(dut, bench, models, stim)
    assert covered("sample.swap.stages")


# SWAP AT THE NEXT TDD ON
@cocotb.test()
async def swap_next_tdd(dut):
    """The tag goes on the first cycle with tdd_tx_on high after a low one, counted from the arm."""
    bench, models = await prepared(dut)
    build = bench.build
    rng = np.random.default_rng(SEED + 1)
    n = 3000 + 300 * bench.channels
    stim = Stimulus(n, bench.channels)
    moderate_traffic(rng, stim)
    done, _ = write_all_tables(stim, rng, build, 2)

    # armed while on, off for a while, on again
    arm1 = done + 20
    off1 = arm1 + 50
    for channel in range(bench.channels):
        stim.arm(arm1, channel, AT_NEXT_TDD)
        stim.tdd[off1:off1 + 30 + 7 * channel, channel] = 0
    # armed in a low cycle followed by a high one: the arm cycle counts as the previous cycle
    arm2 = off1 + 400
    for channel in range(bench.channels):
        stim.tdd[arm2 - 5:arm2 + 1, channel] = 0
        stim.arm(arm2, channel, AT_NEXT_TDD, lut=True, poly=False)
    # the rising edge falls on a gap
    arm3 = arm2 + 400
    for channel in range(bench.channels):
        stim.arm(arm3, channel, AT_NEXT_TDD, lut=False, poly=True)
        stim.tdd[arm3 + 10:arm3 + 30, channel] = 0
        stim.valid[arm3 + 30, channel] = 0
    # a low flag only before the arm never triggers
    arm4 = arm3 + 400
    for channel in range(bench.channels):
        stim.tdd[arm4 - 20:arm4 - 10, channel] = 0
        stim.arm(arm4, channel, AT_NEXT_TDD)
        stim.tdd[arm4 + 300:arm4 + 302, channel] = 0
    await run_and_check(dut, bench, models, stim)
    assert covered("sample.swap.on_gap")


# SWAP NOW, DISARM AND RE-ARM
@cocotb.test()
async def swap_now_and_disarm(dut):
    """AT_NOW tags the next cycle, valid or not. A disarm drops an arm, and the next arm counts.

    An arm while armed is left to the unit bench, because the sequencer never issues one and its
    checker forbids it.
    """
    bench, models = await prepared(dut)
    build = bench.build
    rng = np.random.default_rng(SEED + 2)
    n = 3000 + 300 * bench.channels
    stim = Stimulus(n, bench.channels)
    moderate_traffic(rng, stim)
    done, _ = write_all_tables(stim, rng, build, 2)

    now1 = done + 30
    for channel in range(bench.channels):
        stim.arm(now1, channel, AT_NOW)
    # next cycle is a gap
    now2 = now1 + 300
    for channel in range(bench.channels):
        stim.valid[now2 + 1, channel] = 0
        stim.arm(now2, channel, AT_NOW, lut=True, poly=False)
    # armed far ahead and dropped
    drop = now2 + 300
    for channel in range(bench.channels):
        stim.arm(drop, channel, AT_SAMPLE, sample=index_at(stim, channel, drop) + 40)
        stim.disarm(drop + 20, channel)
    # armed far ahead, dropped, and armed again for a nearer sample
    again = drop + 400
    for channel in range(bench.channels):
        stim.arm(again, channel, AT_SAMPLE, sample=index_at(stim, channel, again) + 200)
        stim.disarm(again + 10, channel)
        stim.arm(again + 11, channel, AT_SAMPLE, lut=False, poly=True,
                 sample=index_at(stim, channel, again + 11) + 15)
    await run_and_check(dut, bench, models, stim)


# RESET AROUND A SWAP
RESET_POINTS = {
    "arm cycle": 0,
    "tagged cycle": 1,
    "tag in the CFR": 40,
    "tag at the gain table": LAT_INGRESS + LAT_CFR + LAT_MAG,
    "between the stages": LAT_INGRESS + LAT_CFR + LAT_LUT - 2,
    "tag at the polynomial stage": LAT_INGRESS + LAT_CFR + LAT_LUT + LAT_MAG,
    "tag at the output": LAT_TOTAL,
    "after the swap": 200,
}


@cocotb.test()
async def reset_during_swap(dut):
    """Reset in the cycle of the arm, of the tagged sample and with the tag anywhere in flight.

    After every reset the outputs are pass-through with bank select 0 and no swap pulse follows.
    """
    bench, models = await prepared(dut)
    build = bench.build
    rng = np.random.default_rng(SEED + 3)
    write = bench.channels * (build.lut_nodes + poly_words(build))
    period = write + 500
    n = period * len(RESET_POINTS) + TAIL
    stim = Stimulus(n, bench.channels)
    moderate_traffic(rng, stim)
    for number, (name, offset) in enumerate(RESET_POINTS.items()):
        base = number * period + 2
        done, _ = write_all_tables(stim, rng, build, base)
        arm = done + 20
        for channel in range(bench.channels):
            stim.arm(arm, channel, AT_NOW)
        stim.rst_n[arm + offset] = 0
        dut._log.info("reset %s in cycle %d", name, arm + offset)
        cover_reset_position(name)
    rec = await run_and_check(dut, bench, models, stim, latency=False)
    for k in np.nonzero(stim.rst_n == 0)[0]:
        assert not rec.lut_active[k + 1].any() and not rec.poly_active[k + 1].any()
    assert covered("sample.reset.tag_position")



@cocotb.test()
async def reset_with_commit_armed(dut):
    """Reset while a commit waits for its sample, then the same sample index again after reset.

    The reset drops the armed commit, so the outputs stay pass-through with bank select 0 and no swap
    pulse follows, also when the restarted sample counter passes the index that the commit waited for.
    """
    bench, models = await prepared(dut)
    build = bench.build
    rng = np.random.default_rng(SEED + 5)
    write = bench.channels * (build.lut_nodes + poly_words(build))
    wait = 300
    n = 8 * (write + wait) + TAIL
    stim = Stimulus(n, bench.channels)
    moderate_traffic(rng, stim)
    done, _ = write_all_tables(stim, rng, build, 2)
    arm = done + 20
    targets = []
    for channel in range(bench.channels):
        target = index_at(stim, channel, arm) + wait
        targets.append(target)
        stim.arm(arm, channel, AT_SAMPLE, sample=target)
    reset = arm + wait // 3
    stim.rst_n[reset] = 0
    dut._log.info("reset in cycle %d with commits armed for samples %s", reset, targets)
    rec = await run_and_check(dut, bench, models, stim, latency=False)
    after = slice(reset + 1, n)
    assert not rec.lut_active[after].any() and not rec.poly_active[after].any()
    assert not rec.lut_swapped[after].any() and not rec.poly_swapped[after].any()
    assert not rec.tag_issued[after].any()
    for channel, target in enumerate(targets):
        assert index_at(stim, channel, n - TAIL) > target, "the restarted counter must pass the armed index"

# CLEAR
@cocotb.test()
async def clear_restores_identity(dut):
    """CLEAR puts both stages back to pass-through with the select kept, and a later commit works.

    The cycle in which CLEAR acts is not specified at the ports, so the outputs of the samples that
    read their tables within a few cycles of it are not compared.
    """
    bench, models = await prepared(dut)
    build = bench.build
    rng = np.random.default_rng(SEED + 4)
    n = 2500 + 600 * bench.channels
    stim = Stimulus(n, bench.channels)
    moderate_traffic(rng, stim)
    done, _ = write_all_tables(stim, rng, build, 2)
    for channel in range(bench.channels):
        stim.arm(done + 1, channel, AT_SAMPLE, sample=index_at(stim, channel, done + 1) + 10)
    clear_at = done + 400
    for channel in range(bench.channels):
        stim.clear(clear_at, channel)
    again, _ = write_all_tables(stim, rng, build, clear_at + 300)
    for channel in range(bench.channels):
        stim.arm(again + 1, channel, AT_SAMPLE, sample=index_at(stim, channel, again + 1) + 10)

    masks = []
    for channel in range(bench.channels):
        mask = np.zeros(n, dtype=bool)
        mask[clear_at + LAT_TOTAL - 120:clear_at + LAT_TOTAL - 80] = True
        masks.append(mask)
    for channel, model in enumerate(models):
        model.before = copy.deepcopy(model)
    rec = await bench.run(stim)
    assert check_channels(models, stim, rec, dut._log, masks=masks) == 0
    for channel in range(bench.channels):
        assert rec.lut_active[clear_at + 5, channel] == 1 and rec.poly_active[clear_at + 5, channel] == 1
