"""A wide pair of gain tables, polynomial stages and protection against the model on the combined sequence."""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import model.prot as prot_model
from model.build import COEF_ONE, POLY_NODES
from model.lut import GainTable
from model.mpoly import PolyStage
from model.pairing import Term, pack
from model.prot import PowerLimit, gate, power, scale

LANES = 2
LAT_LUT = 15
LAT_PROT = 5
FLUSH_BEATS = 48  # zero beats that refill every line after reset or a flush

# Wide limiter on the position axis, from the actuator note
WIDE_GAIN_LEAD = 8
WIDE_POWER_DELAY = 4
WIDE_TRIP_DELAY = 11


def build(dut):
    depth = int(dut.MEMORY_DEPTH.value)
    cross = int(dut.CROSS_TERMS.value)
    nodes = int(dut.LUT_NODES.value)
    return depth, cross, nodes


def latency(cross):
    return LAT_LUT + 17 + (1 if cross else 0) + LAT_PROT


def signed16(value):
    return value - (1 << 16) if value & 0x8000 else value


def pack_iq(i, q):
    return (int(q) & 0xFFFF) << 16 | (int(i) & 0xFFFF)


def pack_coef(i, q):
    return (int(q) & 0x3FFFF) << 18 | (int(i) & 0x3FFFF)


class Beat:
    """Inputs of one cycle for both lanes."""

    def __init__(self, data=((0, 0), (0, 0)), valid=False, tdd=True):
        self.data = [tuple(data[0]), tuple(data[1])]
        self.valid = valid
        self.tdd = tdd
        self.swap = [False, False]
        self.sat = [False, False]
        self.clear = False
        self.write = None  # dict of table write fields


class Pair:
    def __init__(self, dut):
        self.dut = dut
        self.depth, self.cross, self.nodes = build(dut)
        self.cycle = 0  # cycles since reset ended
        self.out = []  # (data per lane, valid per lane, trip per lane) seen after each cycle

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
        for name in ("wide", "flush", "clear", "in_data", "in_valid", "in_tdd", "in_swap_lut",
                     "in_swap_poly", "in_sat", "wr_valid", "wr_replica", "wr_channel", "wr_lut",
                     "wr_cross", "wr_tap", "wr_node", "wr_data", "pairing_wr", "pairing",
                     "plim_enable", "plim_block_log2", "plim_threshold", "meter_log2"):
            getattr(dut, name).value = 0
        dut.wide.value = 1
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.cycle = 0
        self.out = []

    def present(self, beat):
        dut = self.dut
        dut.in_data.value = pack_iq(*beat.data[1]) << 32 | pack_iq(*beat.data[0])
        dut.in_valid.value = 0b11 if beat.valid else 0
        dut.in_tdd.value = 0b11 if beat.tdd else 0
        swap = int(beat.swap[0]) | int(beat.swap[1]) << 1
        dut.in_swap_lut.value = swap
        dut.in_swap_poly.value = swap
        dut.in_sat.value = int(beat.sat[0]) | int(beat.sat[1]) << 1
        dut.clear.value = 0b11 if beat.clear else 0
        write = beat.write or {}
        dut.wr_valid.value = int(write.get("valid", 0))
        dut.wr_channel.value = write.get("channel", 0)
        dut.wr_lut.value = int(write.get("lut", 0))
        dut.wr_cross.value = int(write.get("cross", 0))
        dut.wr_tap.value = write.get("tap", 0)
        dut.wr_node.value = write.get("node", 0)
        dut.wr_data.value = write.get("data", 0)
        dut.pairing_wr.value = int(write.get("pairing_wr", 0))
        dut.pairing.value = write.get("pairing", 0)

    async def run(self, beats):
        """Presents one beat per cycle and records the outputs, returning the first beat's cycle."""
        first = self.cycle
        dut = self.dut
        for beat in beats:
            self.present(beat)
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            self.cycle += 1
            data = dut.tx_out_data.value.to_unsigned()
            lanes = [(signed16(data >> (32 * lane) & 0xFFFF), signed16(data >> (32 * lane + 16) & 0xFFFF))
                     for lane in range(LANES)]
            valid = dut.tx_out_valid.value.to_unsigned()
            trip = dut.plim_trip.value.to_unsigned()
            self.out.append((lanes, [valid >> lane & 1 for lane in range(LANES)],
                             [trip >> lane & 1 for lane in range(LANES)]))
        self.present(Beat())
        return first

    def output(self, cycle):
        """Outputs during the given cycle."""
        return self.out[cycle - 1]


def combined(beats):
    """Combined sequence of a beat list: I, Q, valid, tdd, swap, clip flag, two entries per beat."""
    n = 2 * len(beats)
    x_i = np.zeros(n, dtype=np.int64)
    x_q = np.zeros(n, dtype=np.int64)
    valid = np.zeros(n, dtype=bool)
    tdd = np.zeros(n, dtype=bool)
    swap = np.zeros(n, dtype=bool)
    sat = np.zeros(n, dtype=bool)
    for t, beat in enumerate(beats):
        for lane in range(LANES):
            k = 2 * t + lane
            x_i[k], x_q[k] = beat.data[lane]
            valid[k] = beat.valid
            tdd[k] = beat.tdd
            sat[k] = beat.sat[lane]
    return x_i, x_q, valid, tdd, swap, sat


def random_beats(rng, count, gap_rate=0.1, amplitude=20000):
    beats = []
    for _ in range(count):
        if rng.random() < gap_rate:
            beats.append(Beat())
            continue
        data = [(rng.randint(-amplitude, amplitude), rng.randint(-amplitude, amplitude)) for _ in range(LANES)]
        beats.append(Beat(data, valid=True))
    return beats


def random_table(rng, taps, nodes, spread):
    table = np.zeros((taps, nodes, 2), dtype=np.int64)
    for tap in range(taps):
        base = COEF_ONE if tap == 0 else 0
        for node in range(nodes):
            table[tap, node] = (base + rng.randint(-spread, spread), rng.randint(-spread, spread))
    return table


def table_writes(lut_table, poly_table, depth, pairing, channel=0):
    writes = []
    for node, (g_i, g_q) in enumerate(lut_table[0]):
        writes.append(dict(valid=1, channel=channel, lut=1, tap=0, node=node, data=pack_coef(g_i, g_q)))
    for tap in range(poly_table.shape[0]):
        cross = tap >= depth
        for node, (g_i, g_q) in enumerate(poly_table[tap]):
            writes.append(dict(valid=1, channel=channel, cross=int(cross), tap=tap - depth if cross else tap,
                               node=node, data=pack_coef(g_i, g_q)))
    writes.append(dict(pairing_wr=1, channel=channel, pairing=pairing))
    return writes


def actuator_model(pair, x_i, x_q, valid, tdd, swap, lut_ops, poly_ops):
    lut = GainTable(pair.nodes)
    lut.reset()
    v_i, v_q, _, lut_clip = lut.run(x_i, x_q, valid, swap, lut_ops)
    poly = PolyStage(pair.depth, pair.cross)
    poly.reset()
    u_i, u_q, _, poly_clip = poly.run(v_i, v_q, valid, swap, poly_ops)
    o_i, o_q = gate(u_i, u_q, valid, tdd)
    return o_i, o_q, lut_clip | poly_clip


def compare(pair, first, o_i, o_q, valid, level=None, limit=20):
    """Every output of the stream against the expected combined sequence, at the build's latency."""
    lat = latency(pair.cross)
    errors = []
    for k in range(len(o_i)):
        t, lane = divmod(k, 2)
        data, out_valid, _ = pair.output(first + t + lat)
        want_i, want_q = int(o_i[k]), int(o_q[k])
        if level is not None:
            want_i = int(scale(want_i, level[k]))
            want_q = int(scale(want_q, level[k]))
        if not valid[k]:
            want_i = want_q = 0
        if data[lane] != (want_i, want_q) or out_valid[lane] != int(valid[k]):
            errors.append(f"sample {k}: got {data[lane]} valid {out_valid[lane]}, "
                          f"want {(want_i, want_q)} valid {int(valid[k])}")
    for line in errors[:limit]:
        pair.dut._log.error(line)
    return len(errors)


def attach_writes(beats, writes, start):
    for offset, write in enumerate(writes):
        beats[start + offset].write = write


def set_swap(beats, swap, position):
    """Tags the swap of combined sample T: the odd lane first at an odd T, the even lane next cycle."""
    t, lane = divmod(position, 2)
    swap[position] = True
    if lane == 0:
        beats[t].swap = [True, True]
    else:
        beats[t].swap[1] = True
        beats[t + 1].swap[0] = True


@cocotb.test()
async def tables_and_swaps(dut):
    """Random tables, lead and lag cross terms, gaps and swaps at an odd and an even sample."""
    pair = Pair(dut)
    rng = random.Random(7)
    await pair.start()
    await pair.run([Beat() for _ in range(FLUSH_BEATS)])

    taps = pair.depth + pair.cross
    load = pair.nodes + taps * POLY_NODES + 3  # table and pairing writes of one set
    first_swap = 10 + load + 40
    second_swap = first_swap + 50 + load + 40
    beats = random_beats(rng, second_swap + 300)
    x_i, x_q, valid, tdd, swap, _ = combined(beats)
    lut_ops = []
    poly_ops = []

    # Two table sets, the first swapped in at an odd sample and the second at an even one
    last = pair.depth - 1
    plans = [(10, 2 * first_swap + 1,
              [Term(True, 0, -1), Term(True, last, 3), Term(True, 1 % pair.depth, 1), Term(True, 0, 2)]),
             (first_swap + 50, 2 * second_swap,
              [Term(True, 1 % pair.depth, 2), Term(True, 0, 1), Term(False, 0, -1), Term(True, last, -1)])]
    for start, position, terms in plans:
        lut_table = random_table(rng, 1, pair.nodes, 4000)
        poly_table = random_table(rng, taps, POLY_NODES, 3000)
        word = pack(terms[:pair.cross])
        writes = table_writes(lut_table, poly_table, pair.depth, word)
        # writes for the odd channel are ignored while paired
        writes.insert(5, dict(valid=1, channel=1, lut=1, tap=0, node=3, data=pack_coef(0, 0)))
        writes.insert(40, dict(valid=1, channel=1, tap=0, node=7, data=pack_coef(0, 0)))
        attach_writes(beats, writes, start)
        lut_ops.append((position, "write", lut_table))
        poly_ops.append((position, "write", poly_table))
        if pair.cross:
            poly_ops.append((position, "pairing", word))
        set_swap(beats, swap, position)

    first = await pair.run(beats + [Beat() for _ in range(latency(pair.cross) + 4)])
    o_i, o_q, _ = actuator_model(pair, x_i, x_q, valid, tdd, swap, lut_ops, poly_ops)
    errors = compare(pair, first, o_i, o_q, valid)
    assert int(dut.lut_active.value) == 0 and int(dut.poly_active.value) == 0, "both lanes back on bank 0"
    assert errors == 0, f"{errors} of {len(o_i)} samples differ from the model"


def limiter_levels(pair, first, o_i, o_q, valid, threshold, block_log2, clears=()):
    """Trip flag per position of the absolute cycle axis and gain level per sample, from the wide rule.

    The limiter sees the scaled output, so the levels are found by iteration: the powers at a position
    depend only on levels 12 positions earlier, and each pass settles a longer prefix.
    """
    lat = latency(pair.cross)
    total = 2 * (first + len(o_i) // 2 + lat + 16)
    sample_level = np.full(len(o_i), 16, dtype=np.int64)
    for _ in range(200):
        out_power = power(scale(o_i, sample_level), scale(o_q, sample_level), valid)
        powers = np.zeros(total, dtype=np.int64)
        for k, value in enumerate(out_power):
            position = 2 * (first + lat) + k  # position on tx_out
            if position + WIDE_POWER_DELAY < total:
                powers[position + WIDE_POWER_DELAY] = value
        saved = prot_model.TRIP_DELAY
        prot_model.TRIP_DELAY = WIDE_TRIP_DELAY
        try:
            limiter = PowerLimit(threshold, max(block_log2, 1), origin=0)
            trip, level = limiter.run(powers, clears)
        finally:
            prot_model.TRIP_DELAY = saved
        settled = np.array([level[2 * (first + lat) + k - WIDE_GAIN_LEAD] for k in range(len(o_i))])
        if np.array_equal(settled, sample_level):
            return trip, settled
        sample_level = settled
    raise AssertionError("the limiter levels did not settle")


@cocotb.test()
async def power_limit_trip_and_ramp(dut):
    """The wide limiter trips, ramps both lanes per sample and ramps back after a clear."""
    pair = Pair(dut)
    rng = random.Random(11)
    failures = 0
    for block_log2, clear_beat in ((0, 700), (1, 640), (3, 760)):
        await pair.start()
        await pair.run([Beat() for _ in range(FLUSH_BEATS)])
        quiet = random_beats(rng, 300, amplitude=3000)
        loud = random_beats(rng, 600, amplitude=16000)
        beats = quiet + loud
        x_i, x_q, valid, tdd, swap, _ = combined(beats)
        o_i, o_q, _ = actuator_model(pair, x_i, x_q, valid, tdd, swap, [], [])
        threshold = 50_000_000
        dut.plim_threshold.value = threshold
        dut.plim_block_log2.value = block_log2
        dut.plim_enable.value = 1
        beats[clear_beat].clear = True
        first = await pair.run(beats + [Beat() for _ in range(latency(pair.cross) + 20)])
        # the clear acts on the limiter from the next cycle
        clear_position = 2 * (first + clear_beat + 1)
        trip, level = limiter_levels(pair, first, o_i, o_q, valid, threshold, block_log2, [clear_position])
        errors = compare(pair, first, o_i, o_q, valid, level=level)
        rises = [n for n in range(2, len(trip), 2) if trip[n] and not trip[n - 2]]
        assert rises, "the model expects no trip, so the stimulus is too quiet"
        for c in range(first, first + len(beats) + latency(pair.cross)):
            _, _, seen = pair.output(c)
            if seen[0] != int(trip[2 * c]):
                errors += 1
                if errors < 10:
                    dut._log.error("b=%d cycle %d: plim_trip %d, rule %d", block_log2, c, seen[0],
                                   int(trip[2 * c]))
            if seen[1]:
                errors += 1
                dut._log.error("b=%d cycle %d: the odd lane tripped", block_log2, c)
        dut._log.info("b=%d: trips at positions %s, %d mismatches", block_log2, rises, errors)
        failures += errors
        dut.plim_enable.value = 0
    assert failures == 0, f"{failures} mismatches against the wide limiter rule"


@cocotb.test()
async def meters_and_clip_count(dut):
    """Meters and the clip counter of channel 0 cover both lanes, channel 1 reads zero."""
    pair = Pair(dut)
    rng = random.Random(5)
    await pair.start()
    meter_log2 = 0
    dut.meter_log2.value = meter_log2
    window_beats = 1 << (meter_log2 + 7)
    beats = [Beat() for _ in range(FLUSH_BEATS)] + random_beats(rng, 4 * window_beats + 20, gap_rate=0.2)
    flagged = 0
    for beat in beats:
        if beat.valid:
            for lane in range(LANES):
                if rng.random() < 0.2:
                    beat.sat[lane] = True
                    flagged += 1
        elif rng.random() < 0.3:
            beat.sat = [True, True]  # a gap never counts
    first = await pair.run(beats + [Beat() for _ in range(latency(pair.cross) + 8)])
    x_i, x_q, valid, tdd, swap, sat = combined(beats)
    o_i, o_q, clip = actuator_model(pair, x_i, x_q, valid, tdd, swap, [], [])
    errors = compare(pair, first, o_i, o_q, valid)

    # the meters take powers two cycles after the lane input and after tx_out, windows from reset
    lat = latency(pair.cross)
    in_power = power(x_i, x_q, valid)
    out_power = power(o_i, o_q, valid)
    end = pair.cycle
    want_in = want_out = 0
    for window in range(end // window_beats):
        lo, hi = window * window_beats, (window + 1) * window_beats
        if hi + 1 > end:
            break

        def window_sum(values, shift):
            total = 0
            for c in range(lo, hi):
                t = c - 2 - shift - first
                if 0 <= t < len(values) // 2:
                    total += int(values[2 * t]) + int(values[2 * t + 1])
            return total >> (meter_log2 + 8)

        want_in, want_out = window_sum(in_power, 0), window_sum(out_power, lat)
    meter_in = dut.meter_in.value.to_unsigned()
    meter_out = dut.meter_out.value.to_unsigned()
    count = dut.sat_count.value.to_unsigned()
    got = (meter_in & 0xFFFFFFFF, meter_out & 0xFFFFFFFF, count & 0xFFFFFFFF)
    want = (want_in, want_out, flagged + int(np.count_nonzero(clip & ~sat)))
    dut._log.info("meter_in, meter_out, sat_count of channel 0: %s, model %s", got, want)
    assert got == want, f"channel 0 {got}, model {want}"
    assert meter_in >> 32 == 0 and meter_out >> 32 == 0 and count >> 32 == 0, "channel 1 is not zero"
    assert errors == 0, f"{errors} samples differ from the model"


@cocotb.test()
async def flush_restarts_pair(dut):
    """A flush drops the samples in flight and returns both lanes to identity on bank 0."""
    pair = Pair(dut)
    rng = random.Random(3)
    await pair.start()
    await pair.run([Beat() for _ in range(FLUSH_BEATS)])
    taps = pair.depth + pair.cross
    writes_end = 10 + pair.nodes + taps * POLY_NODES + 1
    flush_beat = writes_end + 80
    beats = random_beats(rng, flush_beat + 1)
    lut_table = random_table(rng, 1, pair.nodes, 4000)
    poly_table = random_table(rng, taps, POLY_NODES, 3000)
    word = pack([Term(True, 0, -1), Term(True, 1 % pair.depth, 2)][:pair.cross])
    attach_writes(beats, table_writes(lut_table, poly_table, pair.depth, word), 10)
    swap = np.zeros(2 * len(beats), dtype=bool)
    set_swap(beats, swap, 2 * (writes_end + 20) + 1)
    await pair.run(beats[:flush_beat])
    assert int(dut.poly_active.value) == 0b11 and int(dut.lut_active.value) == 0b11

    # flush with samples in flight, then a new stream after the lines have refilled
    dut.flush.value = 1
    flush_cycle = pair.cycle
    await pair.run(beats[flush_beat:])
    dut.flush.value = 0
    await pair.run([Beat() for _ in range(FLUSH_BEATS)])
    errors = 0
    for c in range(flush_cycle + 1, pair.cycle + 1):
        data, valid, trip = pair.output(c)
        if any(valid) or data != [(0, 0), (0, 0)] or any(trip):
            errors += 1
    assert errors == 0, f"{errors} cycles after the flush carried samples from before it"
    assert int(dut.poly_active.value) == 0 and int(dut.lut_active.value) == 0, "selects not back to 0"

    after = random_beats(rng, 300)
    first = await pair.run(after + [Beat() for _ in range(latency(pair.cross) + 4)])
    x_i, x_q, valid, tdd, swap, _ = combined(after)
    o_i, o_q, _ = actuator_model(pair, x_i, x_q, valid, tdd, swap, [], [])
    mismatches = compare(pair, first, o_i, o_q, valid)
    assert mismatches == 0, f"{mismatches} samples after the flush differ from an identity pair"
