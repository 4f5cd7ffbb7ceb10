import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly

from model.build import FRAC_ONE, LAT_LUT, LAT_MPOLY, POLY_NODES, STAGE_LUT, STAGE_POLY
from model.channel import LUT_READ_OFFSET, POLY_READ_OFFSET
from model.control import GLOBAL, ID_VALUE
from model.ingress import AT_NOW, AT_SAMPLE
from model.lut import interpolate, round_saturate
from model.mag import envelope
from tb_sample import TAIL, Stimulus, complete_poly_table, index_at, poly_words, prepared, write_all_tables
from tb_stimulus import gap_pattern, gaussian_iq, random_lut_table, random_poly_table
from test_sample_path import full_scale_samples
from test_sample_swap import moderate_traffic, run_and_check

SEED = 8080
SWAP_WAIT = POLY_READ_OFFSET + 150  # from an arm to the end of its swap, gaps included


def stage_table(rng, build, stage):
    if stage == STAGE_LUT:
        return random_lut_table(rng, build.lut_nodes)
    return complete_poly_table(random_poly_table(rng, build.memory_depth), build)


def arm_all(stim, cycle, lut=True, poly=True, ahead=None):
    """A swap of the given stages on every channel, at the next cycle or a few valid samples ahead."""
    for channel in range(stim.channels):
        if ahead is None:
            stim.arm(cycle, channel, AT_NOW, lut=lut, poly=poly)
        else:
            stim.arm(cycle, channel, AT_SAMPLE, lut=lut, poly=poly, sample=index_at(stim, channel, cycle) + ahead)


# RESET DURING A SWAP OF ONE STAGE

# Reset positions counted from the tagged cycle: just before the stage reads its table, in the read,
# right after its select flipped, and with the tag half way through the stage.
STAGE_CASES = {
    "gain table": (STAGE_LUT, LUT_READ_OFFSET, LAT_LUT),
    "polynomial": (STAGE_POLY, POLY_READ_OFFSET, LAT_MPOLY),
}


def reset_points(read, latency):
    return {"before the read": read - 1, "at the read": read, "after the flip": read + 1,
            "inside the stage": read + latency // 2}


async def read_after_resets(dut, resets, seen):
    """An APB read of ID with its setup phase in the cycle after each reset and its access phase in the
    first cycle with pready, counted like the stimulus that starts in the same step."""
    cycle = -1
    for reset in resets:
        while cycle < reset + 1:
            await FallingEdge(dut.clk)
            cycle += 1
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = GLOBAL["ID"].offset
        await FallingEdge(dut.clk)
        cycle += 1
        dut.penable.value = 1
        await ReadOnly()
        seen.append((reset, int(dut.pready.value), int(dut.prdata.value), int(dut.pslverr.value)))
        await FallingEdge(dut.clk)
        cycle += 1
        dut.psel.value = 0
        dut.penable.value = 0


@cocotb.test()
async def reset_during_stage_swap(dut):
    """Reset with the swap tag of the gain table alone, then of the polynomial alone, at the stage.

    A sample and an APB read are made in the first cycle after every reset. A swap of both stages without any write
    then follows, which must pass every sample through, because reset leaves both banks identity."""
    bench, models = await prepared(dut)
    build = bench.build
    rng = np.random.default_rng(SEED)
    plan = []
    for name, (stage, read, latency) in STAGE_CASES.items():
        for point, offset in reset_points(read, latency).items():
            plan.append((name, stage, point, offset))

    spans = []
    for _, stage, _, offset in plan:
        nodes = build.lut_nodes if stage == STAGE_LUT else poly_words(build)
        spans.append(bench.channels * nodes + offset + 500)
    n = sum(spans) + TAIL
    stim = Stimulus(n, bench.channels)
    moderate_traffic(rng, stim)

    resets = []
    base = 2
    for (name, stage, point, offset), span in zip(plan, spans):
        cycle = base
        for channel in range(bench.channels):
            cycle = stim.table(cycle, channel, stage, stage_table(rng, build, stage))
        arm = cycle + 20
        arm_all(stim, arm, lut=stage == STAGE_LUT, poly=stage == STAGE_POLY)
        reset = arm + 1 + offset
        stim.rst_n[reset] = 0
        stim.valid[reset + 1:reset + 4, :] = 1
        arm_all(stim, reset + 60)
        resets.append(reset)
        dut._log.info("%s swap: reset %s in cycle %d", name, point, reset)
        base += span

    reads = []
    probe = cocotb.start_soon(read_after_resets(dut, resets, reads))
    rec = await run_and_check(dut, bench, models, stim, latency=False)
    await probe
    for reset, ready, data, error in reads:
        assert (ready, data, error) == (1, ID_VALUE, 0), (
            f"read of ID in the first cycle after the reset in cycle {reset}: pready {ready}, "
            f"data {data:#x}, PSLVERR {error}")
    assert len(reads) == len(resets), f"{len(reads)} reads for {len(resets)} resets"
    for reset in resets:
        assert not rec.tready[reset + 1].any(), f"tready in the cycle after the reset in cycle {reset}"
        assert rec.tready[reset + 2].all(), f"no transfer in the first cycle after the reset in cycle {reset}"
        assert not rec.lut_active[reset + 1].any() and not rec.poly_active[reset + 1].any()


# SHADOW WRITES WHILE THE ACTIVE BANK IS READ ON EVERY CLOCK


@cocotb.test()
async def shadow_writes_under_full_traffic(dut):
    """Every channel carries a sample in every cycle while whole shadow banks of both stages are written
    on the solver's write port, with the active banks holding tables, then swapped at a sample index."""
    bench, models = await prepared(dut)
    build = bench.build
    rng = np.random.default_rng(SEED + 1)
    write = bench.channels * (build.lut_nodes + poly_words(build))
    rounds = (("both", True, True), ("both", True, True), ("gain table", True, False), ("polynomial", False, True))
    n = len(rounds) * (write + SWAP_WAIT) + 200 + TAIL
    stim = Stimulus(n, bench.channels)
    for channel in range(bench.channels):
        stim.valid[: n - TAIL, channel] = 1
        stim.i[:, channel], stim.q[:, channel] = gaussian_iq(rng, n, 9000)

    # Each round writes while the banks of the round before are active. A write waits for the swap
    # before it to pass the polynomial stage, as SOLVE and LMS wait behind a COMMIT.
    cycle = 2
    for name, lut, poly in rounds:
        cycle, _ = write_all_tables(stim, rng, build, cycle)
        arm_all(stim, cycle + 1, lut=lut, poly=poly, ahead=8)
        dut._log.info("write ends in cycle %d, swap of %s follows", cycle, name)
        cycle += SWAP_WAIT
    await run_and_check(dut, bench, models, stim)

    for channel, model in enumerate(models):
        swapped = [(lut, poly) for _, lut, poly in model.last.swaps]
        assert swapped == [(int(lut), int(poly)) for _, lut, poly in rounds], f"ch{channel}: swaps {swapped}"


# PARTLY WRITTEN BANKS


def last_words(build, stage, count):
    """The last count (tap, node) of a bank, in write order."""
    nodes = build.lut_nodes if stage == STAGE_LUT else POLY_NODES
    taps = 1 if stage == STAGE_LUT else build.memory_depth + build.cross_terms
    every = [(tap, node) for tap in range(taps) for node in range(nodes)]
    return every[len(every) - count:]


def words_of(table, places):
    return [(tap, node, *table[tap][node]) for tap, node in places]


@cocotb.test()
async def partial_bank_stays_identity(dut):
    """A bank leaves identity only once every node of every tap has been written since reset or CLEAR.

    A shadow bank written all but its last word reads as identity when swapped in. Its last word
    written later, from the shadow again, puts the whole table in use. After CLEAR one word written
    into that bank, which still holds the table, leaves it identity."""
    bench, models = await prepared(dut)
    build = bench.build
    rng = np.random.default_rng(SEED + 2)
    tables = {channel: {stage: stage_table(rng, build, stage) for stage in (STAGE_LUT, STAGE_POLY)}
              for channel in range(bench.channels)}
    full = {stage: (build.lut_nodes if stage == STAGE_LUT else poly_words(build))
            for stage in (STAGE_LUT, STAGE_POLY)}

    write = bench.channels * sum(full.values())
    n = write + 3000 + TAIL
    stim = Stimulus(n, bench.channels)
    moderate_traffic(rng, stim)

    # All but the last word of bank 1, then swap it in
    cycle = 2
    for channel in range(bench.channels):
        for stage in (STAGE_LUT, STAGE_POLY):
            places = last_words(build, stage, full[stage])[:-1]
            cycle = stim.nodes(cycle, channel, stage, words_of(tables[channel][stage], places))
    arm_all(stim, cycle + 1, ahead=8)
    partial = cycle

    # Back to bank 0, the last words into bank 1, and bank 1 in again
    cycle += 400
    arm_all(stim, cycle, ahead=4)
    cycle += SWAP_WAIT
    for channel in range(bench.channels):
        for stage in (STAGE_LUT, STAGE_POLY):
            cycle = stim.nodes(cycle, channel, stage, words_of(tables[channel][stage], last_words(build, stage, 1)))
    arm_all(stim, cycle + 1, ahead=8)
    completed = cycle

    # CLEAR with no traffic near it, back to bank 0, one word into bank 1 and bank 1 in again
    clear = cycle + 500
    stim.valid[clear - 200:clear + 60, :] = 0
    for channel in range(bench.channels):
        stim.clear(clear, channel)
    arm_all(stim, clear + 100, ahead=4)
    cycle = clear + 300
    for channel in range(bench.channels):
        for stage in (STAGE_LUT, STAGE_POLY):
            cycle = stim.nodes(cycle, channel, stage, words_of(tables[channel][stage], last_words(build, stage, 1)))
    arm_all(stim, cycle + 1, ahead=8)
    dut._log.info("partial banks end in cycle %d, completed in %d, CLEAR in %d, one word after it ends in %d",
                  partial, completed, clear, cycle)
    await run_and_check(dut, bench, models, stim)


# ENVELOPE AT FULL SCALE WITH GAPS AND SWAPS

# Last nodes of the two banks. The gain-table nodes lie above one, so that a full-scale input still
# reaches full scale at the polynomial stage.
LAST_NODES = {
    1: ((34000, -7000), (11000, 6000)),
    0: ((33500, 5000), (20000, -9000)),
}


def gain_table_output(x_i, x_q, banks, tables, nodes):
    """Gain-table output of every sample, from the bank it read, with the model's arithmetic."""
    index, frac = envelope(x_i, x_q, nodes)
    v_i = np.array(x_i, dtype=np.int64)
    v_q = np.array(x_q, dtype=np.int64)
    for bank, table in tables.items():
        use = banks == bank
        g_i, g_q = interpolate(table, index[use], frac[use])
        p_i = x_i[use] * g_i - x_q[use] * g_q
        p_q = x_i[use] * g_q + x_q[use] * g_i
        v_i[use], v_q[use], _ = round_saturate(p_i, p_q)
    return v_i, v_q


@cocotb.test()
async def last_node_gaps_and_swaps(dut):
    """Envelopes at and above full scale mixed with ordinary samples and gaps, while both stages swap
    between two banks whose last nodes differ, each stage alone and both together."""
    bench, models = await prepared(dut)
    build = bench.build
    rng = np.random.default_rng(SEED + 3)
    write = bench.channels * (build.lut_nodes + poly_words(build))
    swaps = ((True, True), (True, False), (False, True), (True, True), (False, True), (True, False))
    period = 700
    n = 2 * write + SWAP_WAIT + 100 + period * len(swaps) + TAIL
    stim = Stimulus(n, bench.channels)
    points = full_scale_samples(rng, 400)
    for channel in range(bench.channels):
        stim.valid[: n - TAIL, channel] = gap_pattern(rng, n - TAIL, channel)
        stim.i[:, channel], stim.q[:, channel] = gaussian_iq(rng, n, 12000)
        loud = rng.random(n) < 0.3
        picks = rng.integers(0, len(points), n)
        stim.i[loud, channel] = points[picks[loud], 0]
        stim.q[loud, channel] = points[picks[loud], 1]

    # Bank 1 of both stages, swap, then bank 0 under the active bank 1
    lut_tables = [{} for _ in range(bench.channels)]
    cycle = 2
    for bank in (1, 0):
        for channel in range(bench.channels):
            lut = random_lut_table(rng, build.lut_nodes)
            poly = random_poly_table(rng, build.memory_depth)
            lut[0][-1], poly[0][-1] = LAST_NODES[bank]
            lut_tables[channel][bank] = lut[0]
            cycle = stim.table(cycle, channel, STAGE_LUT, lut)
            cycle = stim.table(cycle, channel, STAGE_POLY, poly)
        if bank == 1:
            arm_all(stim, cycle + 1, ahead=4)
            cycle += SWAP_WAIT
    written = cycle + 100
    for number, (lut, poly) in enumerate(swaps):
        arm_all(stim, cycle + 1 + number * period, lut=lut, poly=poly, ahead=100)
    await run_and_check(dut, bench, models, stim)

    # Both banks of both stages were read at node N-1 after the writes. CFR is off, so the gain
    # table sees the input.
    for channel, model in enumerate(models):
        entries = model.last
        x_i, x_q = stim.i[:, channel], stim.q[:, channel]
        lut_banks, poly_banks = entries.entry_lut_bank, entries.entry_poly_bank
        v_i, v_q = gain_table_output(x_i, x_q, lut_banks, lut_tables[channel], build.lut_nodes)
        late = np.arange(n) >= written
        for name, banks, (e_i, e_q), nodes in (("gain table", lut_banks, (x_i, x_q), build.lut_nodes),
                                               ("polynomial", poly_banks, (v_i, v_q), POLY_NODES)):
            _, frac = envelope(e_i, e_q, nodes)
            for bank in (0, 1):
                hits = int(np.count_nonzero(late & (banks == bank) & (frac == FRAC_ONE)))
                dut._log.info("ch%d %s bank %d: %d samples read node N-1", channel, name, bank, hits)
                assert hits > 0, f"ch{channel} {name} bank {bank}: no sample read node N-1"
