import copy

import cocotb
import numpy as np

from model import pairing
from model.build import LAT_CFR, LAT_INGRESS, LAT_LUT, LAT_MAG, LAT_TOTAL, STAGE_LUT, STAGE_POLY
from model.ingress import AT_NOW, AT_SAMPLE
from tb_sample import POLY_READ_DELAY, TAIL, Stimulus, check_channels, index_at, prepared
from tb_stimulus import random_cross_tables, random_lut_table, random_poly_table
from test_sample_swap import moderate_traffic, run_and_check

SEED = 4417


def pairing_word(terms):
    return pairing.pack([pairing.Term(True, d, l) for d, l in terms])


def term_schedule(build, rounds):
    """Pairings of every channel and round that, together, enable every legal (d, l).

    Each bank takes up to CROSS_TERMS distinct terms, and the rotation moves each term to another
    channel and term slot from round to round."""
    every = pairing.every_term(build.memory_depth)
    slots = build.cross_terms
    schedule = []
    position = 0
    for number in range(rounds):
        if number == rounds - 1:
            position += 1
        row = []
        for _ in range(build.num_channels):
            terms = [every[(position + t) % len(every)] for t in range(min(slots, len(every)))]
            position += len(terms)
            row.append(terms)
        schedule.append(row)
    return schedule


def rounds_for_every_term(build):
    per_round = build.num_channels * min(build.cross_terms, len(pairing.every_term(build.memory_depth)))
    return -(-len(pairing.every_term(build.memory_depth)) // per_round) + 1


def stage_bank(stim, rng, build, cycle, channel, terms, lut=False):
    """Memory taps, cross tables and a pairing into the polynomial shadow bank of one channel."""
    if lut:
        cycle = stim.table(cycle, channel, STAGE_LUT, random_lut_table(rng, build.lut_nodes))
    table = list(random_poly_table(rng, build.memory_depth)) + random_cross_tables(rng, build.cross_terms)
    cycle = stim.table(cycle, channel, STAGE_POLY, table)
    stim.pairing(cycle - 1, channel, pairing_word(terms))
    return cycle


def covered_terms(schedule, build):
    seen = {tuple(t) for row in schedule for terms in row for t in terms}
    return set(pairing.every_term(build.memory_depth)) - seen


# EVERY PAIRING, SWAPPED IN AND BACK
@cocotb.test()
async def every_pairing_swaps(dut):
    """Every legal (d, l), the lead included, bit for bit under gaps, swapped in at a sample index.

    Each round stages new tables and a new pairing in every channel and commits them; the last round
    swaps back to the previous bank as a rollback does. Every boundary output is checked against the
    model without the swap, and the latency against the build's."""
    bench, models = await prepared(dut)
    build = bench.build
    assert build.cross_terms > 0, "the build has no cross terms"
    rng = np.random.default_rng(SEED)
    rounds = rounds_for_every_term(build)
    schedule = term_schedule(build, rounds)
    assert not covered_terms(schedule, build), f"terms left out: {covered_terms(schedule, build)}"
    write = build.num_channels * (64 * (build.memory_depth + build.cross_terms) + 1 + build.lut_nodes)
    span = write + 500
    n = (rounds + 1) * span + TAIL
    stim = Stimulus(n, bench.channels)
    moderate_traffic(rng, stim)

    for number, row in enumerate(schedule):
        cycle = number * span + 2
        for channel, terms in enumerate(row):
            cycle = stage_bank(stim, rng, build, cycle, channel, terms, lut=number == 0)
            dut._log.info("round %d ch%d pairing %s", number, channel, terms)
        for channel in range(bench.channels):
            stim.arm(cycle + 1, channel, AT_SAMPLE, lut=number == 0, poly=True,
                     sample=index_at(stim, channel, cycle + 1) + 17 + channel)

    # rollback: the previous bank, tables and pairing, comes back at one sample
    back = rounds * span
    for channel in range(bench.channels):
        stim.arm(back, channel, AT_SAMPLE, lut=False, poly=True, sample=index_at(stim, channel, back) + 9)
    await run_and_check(dut, bench, models, stim)


# LEAD TERM ON GAP EDGES
@cocotb.test()
async def lead_term_gaps(dut):
    """d = 0 with l = -1 looks ahead onto gaps, bursts and the first sample after an idle stretch."""
    bench, models = await prepared(dut)
    build = bench.build
    rng = np.random.default_rng(SEED + 1)
    n = 2600 + 400 * bench.channels
    stim = Stimulus(n, bench.channels)
    moderate_traffic(rng, stim)
    for channel in range(bench.channels):
        stim.valid[1800:1840, channel] = 0
        stim.valid[1900:2100:3, channel] = 0
    terms = [(0, -1), (build.memory_depth - 1, -1)][:build.cross_terms]
    if len(set(terms)) < len(terms):
        terms = terms[:1]
    cycle = 2
    for channel in range(bench.channels):
        cycle = stage_bank(stim, rng, build, cycle, channel, terms)
    for channel in range(bench.channels):
        stim.arm(cycle + 1, channel, AT_NOW, lut=False, poly=True)
    await run_and_check(dut, bench, models, stim)


# PAIRING CHANGE WITHOUT NEW TABLES
@cocotb.test()
async def pairing_only_swap(dut):
    """A bank whose tables stay and whose pairing changes swaps the pairing at the tagged sample.

    The shadow gets the same tables as the active bank and another pairing, so only the cross terms
    tell the banks apart and the first output off the old bank is the tagged one."""
    bench, models = await prepared(dut)
    build = bench.build
    rng = np.random.default_rng(SEED + 2)
    every = pairing.every_term(build.memory_depth)
    write = build.num_channels * (64 * (build.memory_depth + build.cross_terms) + 1)
    n = 3 * write + 1800
    stim = Stimulus(n, bench.channels)
    moderate_traffic(rng, stim)
    tables = []
    cycle = 2
    for channel in range(bench.channels):
        table = list(random_poly_table(rng, build.memory_depth)) + random_cross_tables(rng, build.cross_terms)
        tables.append(table)
        cycle = stim.table(cycle, channel, STAGE_POLY, table)
        stim.pairing(cycle - 1, channel, pairing_word([every[channel % len(every)]]))
    for channel in range(bench.channels):
        stim.arm(cycle + 1, channel, AT_SAMPLE, lut=False, poly=True, sample=index_at(stim, channel, cycle + 1) + 5)
    cycle += 300
    for channel in range(bench.channels):
        cycle = stim.table(cycle, channel, STAGE_POLY, tables[channel])
        other = [every[(channel + 5) % len(every)]]
        stim.pairing(cycle - 1, channel, pairing_word(other))
    for channel in range(bench.channels):
        stim.arm(cycle + 1, channel, AT_SAMPLE, lut=False, poly=True, sample=index_at(stim, channel, cycle + 1) + 13)
    await run_and_check(dut, bench, models, stim)


# CLEAR WITH CROSS TERMS ACTIVE
@cocotb.test()
async def clear_with_cross_terms(dut):
    """CLEAR disables every term of both banks, and every output is from one bank.

    The cycle in which CLEAR acts is not given at the ports, so around it each output must equal the
    model with the old bank or the model after CLEAR, with one change from the first to the second."""
    bench, models = await prepared(dut)
    build = bench.build
    rng = np.random.default_rng(SEED + 3)
    every = pairing.every_term(build.memory_depth)
    write = build.num_channels * (64 * (build.memory_depth + build.cross_terms) + 1)
    n = 2 * write + 1600
    stim = Stimulus(n, bench.channels)
    moderate_traffic(rng, stim)
    cycle = 2
    for channel in range(bench.channels):
        cycle = stage_bank(stim, rng, build, cycle, channel, [(0, -1), every[-1 - channel]][:build.cross_terms])
    for channel in range(bench.channels):
        stim.arm(cycle + 1, channel, AT_SAMPLE, lut=False, poly=True, sample=index_at(stim, channel, cycle + 1) + 10)
    clear_at = cycle + 400
    for channel in range(bench.channels):
        stim.clear(clear_at, channel)
    # one node and a pairing leave the cleared shadow identity, so its terms stay silent after the swap
    cycle = clear_at + 200
    for channel in range(bench.channels):
        stim.pairing(cycle, channel, pairing_word([(0, -1)]))
        cycle = stim.nodes(cycle, channel, STAGE_POLY, [(build.memory_depth, 5, 3000, -2000)])
    for channel in range(bench.channels):
        stim.arm(cycle + 1, channel, AT_NOW, lut=False, poly=True)

    # outputs of the samples that read their tables within 20 cycles of the clear
    window = np.zeros(n, dtype=bool)
    window[clear_at - POLY_READ_DELAY + LAT_TOTAL - 20:clear_at - POLY_READ_DELAY + LAT_TOTAL + 20] = True
    before = [copy.deepcopy(model) for model in models]
    rec = await bench.run(stim)
    assert check_channels(models, stim, rec, dut._log, masks=[window] * bench.channels) == 0

    kept = Stimulus(n, stim.channels, stim.rst_n, stim.valid, stim.i, stim.q, stim.tdd)
    kept.events = [e for e in stim.events if e[2] != "clear"]
    failures = 0
    for channel, model in enumerate(before):
        old = model.run(kept, channel)
        new = models[channel].last
        rows = [k for k in np.nonzero(window)[0] if new.valid[k]]
        states = []
        for k in rows:
            seen = (rec.i[k, channel], rec.q[k, channel])
            is_old = seen == (old.i[k], old.q[k])
            is_new = seen == (new.i[k], new.q[k])
            if not (is_old or is_new):
                failures += 1
                dut._log.error("ch%d cycle %d: %s is neither the old bank %s nor the cleared %s", channel, k,
                               seen, (old.i[k], old.q[k]), (new.i[k], new.q[k]))
            states.append("new" if is_new and not is_old else "old" if is_old and not is_new else "either")
        decided = [s for s in states if s != "either"]
        if "new" in decided and "old" in decided[decided.index("new"):]:
            failures += 1
            dut._log.error("ch%d: an output from the old bank follows a cleared one", channel)
    assert failures == 0


# RESET DURING A SWAP WITH CROSS TERMS
RESET_POINTS = {
    "tagged cycle": 1,
    "tag at the polynomial stage": LAT_INGRESS + LAT_CFR + LAT_LUT + LAT_MAG,
    "tag one behind the look-ahead": LAT_INGRESS + LAT_CFR + LAT_LUT + LAT_MAG + 1,
    "tag at the output": LAT_TOTAL,
}


@cocotb.test()
async def reset_during_cross_swap(dut):
    """Reset with a tag in flight towards a bank with enabled cross terms: pass-through afterwards."""
    bench, models = await prepared(dut)
    build = bench.build
    rng = np.random.default_rng(SEED + 4)
    write = build.num_channels * (64 * (build.memory_depth + build.cross_terms) + 1)
    period = write + 500
    n = period * len(RESET_POINTS) + TAIL
    stim = Stimulus(n, bench.channels)
    moderate_traffic(rng, stim)
    for number, (name, offset) in enumerate(RESET_POINTS.items()):
        cycle = number * period + 2
        for channel in range(bench.channels):
            cycle = stage_bank(stim, rng, build, cycle, channel, [(0, -1), (1 % build.memory_depth, 3)][:build.cross_terms])
        arm = cycle + 20
        for channel in range(bench.channels):
            stim.arm(arm, channel, AT_NOW)
        stim.rst_n[arm + offset] = 0
        dut._log.info("reset %s in cycle %d", name, arm + offset)
    rec = await run_and_check(dut, bench, models, stim, latency=False)
    for k in np.nonzero(stim.rst_n == 0)[0]:
        assert not rec.poly_active[k + 1].any()
