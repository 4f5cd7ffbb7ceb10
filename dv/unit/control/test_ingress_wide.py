"""A pair of ingress lanes in narrow and wide mode: sample index, sideband and commit tags."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from test_control import as_int, bench

AT_NOW, AT_SAMPLE, AT_NEXT_TDD = 0, 1, 2
MASK = (1 << 32) - 1


class Pair:
    """Drives the two lanes cycle by cycle and keeps what each cycle drove and read."""

    def __init__(self, dut):
        self.dut = dut
        self.rows = []

    async def cycle(self, valid=(0, 0), tdd=(0, 0), wide=1, flush=0, arm=None, arm_odd=0,
                    disarm=0):
        d = self.dut
        await RisingEdge(d.clk)
        data = (random.getrandbits(32), random.getrandbits(32))
        d.ing_tvalid.value = valid[0] | valid[1] << 1
        d.ing_tdd.value = tdd[0] | tdd[1] << 1
        d.ing_tdata.value = data[0] | data[1] << 32
        d.ing_wide.value = wide
        d.ing_flush.value = flush
        d.ing_arm.value = int(arm is not None)
        d.ing_arm_at.value = arm[0] if arm else 0
        d.ing_arm_sample.value = arm[1] if arm else 0
        d.ing_arm_odd.value = arm_odd
        d.ing_disarm.value = disarm
        await ReadOnly()
        index = as_int(d.ing_sample_index)
        self.rows.append(dict(
            valid=valid, tdd=tdd, data=data, wide=wide, flush=flush, arm=arm,
            ready=as_int(d.ing_tready), out_valid=as_int(d.ing_valid),
            out_tdd=as_int(d.ing_tdd_out),
            swap=as_int(d.ing_swap), tag=as_int(d.ing_tag_issued), armed=as_int(d.ing_armed),
            index=(index & MASK, index >> 32), out_data=as_int(d.ing_data)))

    async def beats(self, count, gap_rate=0.0, tdd=None, **kwargs):
        for _ in range(count):
            even = int(random.random() >= gap_rate)
            flag = tdd if tdd is not None else 0
            # the odd lane's own qualifiers are noise, which wide mode must ignore
            await self.cycle(valid=(even, random.getrandbits(1)),
                             tdd=(flag, random.getrandbits(1)), **kwargs)

    def swaps(self, lane, start=0):
        return [k for k in range(start, len(self.rows)) if (self.rows[k]["swap"] >> lane) & 1]


async def pair_bench(dut):
    env = await bench(dut)
    pair = Pair(dut)
    await pair.cycle(flush=1)
    return pair


def check_wide_stream(pair, start):
    """Index, valid, TDD flag and data of both lanes from row start on, wide and without a flush."""
    rows = pair.rows
    beats = rows[start]["index"][0] // 2
    for k in range(start, len(rows) - 1):
        row, after = rows[k], rows[k + 1]
        expected = ((2 * beats) & MASK, (2 * beats + 1) & MASK)
        assert row["index"] == expected, (k, row["index"], beats)
        taken = row["valid"][0] and row["ready"] & 1
        assert after["out_valid"] == (3 if taken else 0), (k, after["out_valid"])
        assert after["out_tdd"] == (3 if row["tdd"][0] else 0), (k, after["out_tdd"])
        expected = (row["data"][0] | row["data"][1] << 32) if taken else 0
        assert after["out_data"] == expected, k
        beats += int(bool(taken))


def check_split(pair, start, target):
    """Every output sample of either lane before target uses the old bank and from target on the
    new, with one swap per lane, the odd lane first for an odd target."""
    rows = pair.rows
    first = [None, None]
    for lane in (0, 1):
        swaps = pair.swaps(lane, start)
        assert len(swaps) == 1, (lane, swaps)
        first[lane] = swaps[0]
        # output row k holds the beat of input row k - 1, whose sample of this lane has index
        # rows[k - 1]["index"][lane]
        for k in range(start + 1, len(rows)):
            if not rows[k]["out_valid"] >> lane & 1:
                continue
            index = rows[k - 1]["index"][lane]
            before = (index - target) & MASK >= 1 << 31
            assert before == (k < swaps[0]), (lane, k, index, target, swaps[0])
    if target % 2:
        assert first[0] == first[1] + 1, first
    else:
        assert first[0] == first[1], first
    return first


@cocotb.test()
async def test_ingress_wide_stream(dut):
    pair = await pair_bench(dut)
    await pair.beats(300, gap_rate=0.3)
    check_wide_stream(pair, 1)
    assert pair.rows[-1]["index"][0] > 0


@cocotb.test()
async def test_ingress_narrow_lanes(dut):
    pair = await pair_bench(dut)
    await pair.cycle(wide=0, flush=1)
    counts = [0, 0]
    start = len(pair.rows)
    for _ in range(200):
        await pair.cycle(valid=(random.getrandbits(1), random.getrandbits(1)), wide=0)
    for k in range(start, len(pair.rows) - 1):
        row, after = pair.rows[k], pair.rows[k + 1]
        assert row["index"] == tuple(counts), (k, row["index"], counts)
        for lane in (0, 1):
            assert (after["out_valid"] >> lane & 1) == row["valid"][lane]
            counts[lane] += row["valid"][lane]
    # a commit of channel 1 is its own in narrow mode
    await pair.cycle(wide=0, arm_odd=1)
    await pair.cycle(wide=0)
    assert pair.rows[-1]["armed"] == 2
    await pair.cycle(wide=0)
    assert pair.rows[-1]["armed"] == 0 and pair.rows[-1]["tag"] == 2


@cocotb.test()
async def test_ingress_wide_commit_at_sample(dut):
    pair = await pair_bench(dut)
    await pair.beats(20, gap_rate=0.2)
    for offset, gap in [(101, 0), (100, 0), (57, 200), (58, 200), (1, 0), (2, 0)]:
        start = len(pair.rows)
        target = (pair.rows[-1]["index"][0] + 2 + offset) & MASK
        await pair.cycle(valid=(0, 1), arm=(AT_SAMPLE, target))
        # beats up to and including the tagged one, then a long upstream gap
        while pair.rows[-1]["index"][1] <= target:
            await pair.cycle(valid=(int(random.random() > 0.2), 0))
        await pair.beats(gap, gap_rate=1.0)
        await pair.beats(10, gap_rate=0.2)
        first = check_split(pair, start, target)
        # with a gap after the tagged beat both lanes still swap within one cycle
        assert all(pair.rows[k]["armed"] == 0 for k in range(first[0] + 1, len(pair.rows)))
        check_wide_stream(pair, start)


@cocotb.test()
async def test_ingress_wide_last_index(dut):
    pair = await pair_bench(dut)
    await pair.beats(4)
    await pair.cycle()
    # Preset the counters near the wrap instead of running 2^31 beats. This is done in the first
    # cycle after a reset, where the counter checker does not look back.
    base = (1 << 32) - 40
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    dut.rst_n.value = 1
    dut.ing_preset.value = 1
    dut.ing_preset_index.value = base
    await RisingEdge(dut.clk)
    dut.ing_preset.value = 0
    await pair.cycle()
    assert pair.rows[-1]["index"] == (base, base + 1), pair.rows[-1]["index"]
    start = len(pair.rows)
    target = MASK
    await pair.cycle(arm=(AT_SAMPLE, target))
    await pair.beats(40, gap_rate=0.3)
    await pair.beats(30, gap_rate=1.0)
    await pair.beats(5)
    first = check_split(pair, start, target)
    assert first[0] == first[1] + 1


@cocotb.test()
async def test_ingress_wide_now_and_tdd(dut):
    pair = await pair_bench(dut)
    await pair.beats(10, gap_rate=0.5)
    start = len(pair.rows)
    await pair.cycle(arm=(AT_NOW, 0))
    await pair.beats(5, gap_rate=0.5)
    swaps = [pair.swaps(lane, start) for lane in (0, 1)]
    assert swaps[0] == swaps[1] == [start + 2], swaps

    # next_tdd: the first beat with the even lane's flag high after one with it low
    start = len(pair.rows)
    await pair.beats(3, tdd=1)
    await pair.cycle(arm=(AT_NEXT_TDD, 0), tdd=(1, 0))
    await pair.beats(4, tdd=1, gap_rate=0.5)
    await pair.beats(3, tdd=0, gap_rate=0.5)
    rise = len(pair.rows)
    await pair.beats(4, tdd=1, gap_rate=0.5)
    swaps = [pair.swaps(lane, start) for lane in (0, 1)]
    assert swaps[0] == swaps[1] == [rise + 1], (swaps, rise)
    assert pair.rows[rise + 1]["out_tdd"] == 3


@cocotb.test()
async def test_ingress_wide_disarm_and_flush(dut):
    pair = await pair_bench(dut)
    await pair.beats(10)

    # the odd lane ignores its own arm while wide, and both take channel 0's disarm
    await pair.cycle(arm_odd=1)
    await pair.cycle()
    assert pair.rows[-1]["armed"] == 0
    target = (pair.rows[-1]["index"][0] + 1000) & MASK
    await pair.cycle(arm=(AT_SAMPLE, target))
    await pair.beats(3)
    assert pair.rows[-1]["armed"] == 3
    await pair.cycle(valid=(1, 1), disarm=1)
    await pair.cycle()
    assert pair.rows[-1]["armed"] == 0

    # a flush restarts the transmitter's index, drops the arm and the sample of its cycle
    await pair.cycle(arm=(AT_SAMPLE, target))
    await pair.beats(5)
    await pair.cycle(valid=(1, 1), tdd=(1, 1), flush=1)
    await pair.cycle(valid=(1, 1), tdd=(1, 1))
    row = pair.rows[-1]
    assert row["index"] == (0, 1) and row["armed"] == 0, row
    assert row["out_valid"] == 0 and row["out_tdd"] == 0 and row["out_data"] == 0, row
    start = len(pair.rows) - 1
    await pair.beats(50, gap_rate=0.3)
    check_wide_stream(pair, start)
    assert not pair.swaps(0, start) and not pair.swaps(1, start)

    # the change back to narrow restarts both lanes at zero
    await pair.cycle(wide=0, flush=1)
    await pair.cycle(valid=(1, 1), wide=0)
    assert pair.rows[-1]["index"] == (0, 0)
    await ClockCycles(dut.clk, 2)
