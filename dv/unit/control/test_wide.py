"""Wide mode in the registers and the sequencer: WIDE_MODE, the odd lane and commit tags."""

import os

import cocotb
import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from test_control import (BUILD, CAP_LEN_MAX, CAPTURE_ENGINE, CH_CFR_SKIPPED, CH_CFR_THRESHOLD,
                          CH_CFR_WINDOW, CH_EP, CH_LOOP_DELAY, CH_METER_IN, CH_PLIM_CONFIG,
                          CH_PLIM_THRESHOLD, CH_PULSE_ADDR, CH_PULSE_DATA, CH_SETTLE,
                          CH_SNAP_EP, CH_SNAP_STATUS, CH_STATUS, COMPLETION, COUNTER_BASE,
                          CROSS_TERMS, LEASE_TIMEOUT, OPCODES, PAIRING, QUEUE_STATUS, STATES,
                          WAIT_TIMEOUT,
                          WIDE_MODE, as_int, bench, chan, field)

WIDE_MODE_REG = 0x054
CH_METER_OUT, CH_SAT_COUNT = 0x34, 0x38
CHANNELS = int(os.environ.get("CONTROL_CHANNELS", "4"))
WIDE_BUILT = WIDE_MODE != 0 and CHANNELS > 1
PAIRS = CHANNELS // 2 if WIDE_BUILT else 0
PAIR_MASK = (1 << PAIRS) - 1

# writable channel registers with a value that reads back as written
SETTINGS = [(CH_LOOP_DELAY, 0x0123), (CH_SETTLE, 0x0456), (CH_CFR_THRESHOLD, 0x11112222),
            (CH_CFR_WINDOW, 0x0203), (CH_PULSE_ADDR, 0x105), (CH_PLIM_THRESHOLD, 0x7654321),
            (CH_PLIM_CONFIG, 0x3102)]
READS_ZERO = [CH_STATUS, CH_EP, CH_SNAP_STATUS, CH_SNAP_EP, CH_METER_IN, CH_METER_OUT, CH_SAT_COUNT,
              CH_CFR_SKIPPED]


def lanes(pairs):
    """Channel mask of a pair mask."""
    return sum(3 << (2 * k) for k in range(PAIRS) if (pairs >> k) & 1)


def need_wide():
    # A test picked by name runs even when marked skip, so the build is checked here as well.
    if not WIDE_BUILT:
        pytest.skip("the build has no pair")


class Trace:
    """Per-cycle record of the APB response, mode, flush, bank clears and pulse writes."""

    def __init__(self, dut):
        self.dut = dut
        self.rows = []

    async def run(self):
        d = self.dut
        while True:
            await ReadOnly()
            self.rows.append(dict(ready=as_int(d.pready), error=as_int(d.pslverr),
                                  wide=as_int(d.cfg_wide), flush=as_int(d.cfg_flush),
                                  clear=as_int(d.bank_clear), pulse=as_int(d.pulse_valid)))
            await RisingEdge(d.clk)


async def traced(dut):
    env = await bench(dut)
    env.trace = Trace(dut)
    cocotb.start_soon(env.trace.run())
    await ClockCycles(dut.clk, 1)
    return env


async def set_mode(env, pairs, expect_error=0):
    """Writes WIDE_MODE and returns the trace index of the cycle that ends its access phase."""
    error = await env.write(WIDE_MODE_REG, pairs)
    assert error == expect_error, f"WIDE_MODE {pairs:#x}: PSLVERR {error}, expected {expect_error}"
    await ClockCycles(env.dut.clk, 4)
    rows = env.trace.rows
    access = max(k for k in range(len(rows) - 4) if rows[k]["ready"])
    return access


def check_change(env, access, before, after):
    """The mode holds from A+1, with one flush pulse in A+1 on both lanes of a changed pair."""
    rows = env.trace.rows
    changed = lanes(before ^ after)
    assert rows[access]["wide"] == lanes(before), rows[access]
    assert rows[access]["flush"] == 0, rows[access]
    assert rows[access + 1]["wide"] == lanes(after), rows[access + 1]
    assert rows[access + 1]["flush"] == changed, rows[access + 1]
    assert rows[access + 2]["flush"] == 0, rows[access + 2]
    cleared = 0
    for row in rows[access - 2:access + 3]:
        cleared |= row["clear"]
    assert cleared == changed, f"bank clears {cleared:#x}, changed lanes {changed:#x}"


@cocotb.test()
async def test_wide_mode_register(dut):
    env = await traced(dut)
    assert await env.read(WIDE_MODE_REG) == 0
    assert (await env.read(BUILD)) >> 24 & 1 == int(WIDE_BUILT)
    if not WIDE_BUILT:
        # the register reads zero and ignores writes
        await set_mode(env, 0xFFFFFFFF)
        assert await env.read(WIDE_MODE_REG) == 0
        assert all(row["wide"] == 0 and row["flush"] == 0 for row in env.trace.rows)
        return

    mode = 0
    steps = [1, 0xFFFFFFFF, 0, PAIR_MASK & 2, PAIR_MASK & 3, 1]
    for value in steps:
        access = await set_mode(env, value)
        check_change(env, access, mode, value & PAIR_MASK)
        mode = value & PAIR_MASK
        assert await env.read(WIDE_MODE_REG) == mode
        assert as_int(dut.cfg_wide) == lanes(mode)

    # a write that changes nothing completes normally and flushes nothing
    flushes = sum(1 for row in env.trace.rows if row["flush"])
    await set_mode(env, mode)
    await set_mode(env, mode | ~PAIR_MASK & 0xFFFFFFFF)
    assert sum(1 for row in env.trace.rows if row["flush"]) == flushes
    assert await env.read(WIDE_MODE_REG) == mode

    # a mode change writes no completion record
    assert (await env.read(QUEUE_STATUS)) >> 8 & 31 == 0
    assert await env.read(COMPLETION) == 0

    # reset returns every pair to narrow
    await env.reset()
    await ClockCycles(dut.clk, 2)
    assert await env.read(WIDE_MODE_REG) == 0
    assert as_int(dut.cfg_wide) == 0


@cocotb.test(skip=not WIDE_BUILT)
async def test_wide_mode_refused_while_busy(dut):
    need_wide()
    env = await traced(dut)
    engines, ingress = env.engines, env.ingress
    await env.write(WAIT_TIMEOUT, 100000)
    await env.write(LEASE_TIMEOUT, 50)

    async def refused(pairs, before=0):
        flushes = sum(1 for row in env.trace.rows if row["flush"])
        await set_mode(env, pairs, expect_error=1)
        assert await env.read(WIDE_MODE_REG) == before
        assert sum(1 for row in env.trace.rows if row["flush"]) == flushes

    # the odd lane out of IDLE
    await env.stage_polynomial(1)
    await env.run("COMMIT", 1, 4, 0, expect="OK")
    assert (await env.status(1))["state"] == STATES["POLY"]
    await refused(1)
    await env.run("CLEAR", 1, 5, expect="OK")
    access = await set_mode(env, 1)
    check_change(env, access, 0, 1)
    access = await set_mode(env, 0)
    check_change(env, access, 1, 0)

    # a command running on either lane, and one queued behind it
    for lane in (0, 1):
        engines.queue(CAPTURE_ENGINE, cycles=400)
        assert await env.push(OPCODES["CAPTURE"], lane, 6, 256, 0) == 0
        assert await env.push(OPCODES["STATUS"], lane, 7) == 0
        await refused(1)
        assert (await env.record())["tag"] == 6
        assert (await env.record())["tag"] == 7

    # an armed COMMIT counts as running, and the commit leaves the channel in POLY
    await env.stage_polynomial(0)
    ingress.tag_blocked[0] = ingress.tag_blocked[1] = True
    assert await env.push(OPCODES["COMMIT"], 0, 8, 1, ingress.sample_index[0] + 5000) == 0
    await ClockCycles(dut.clk, 10)
    assert (await env.status(0))["armed"] == 1
    await refused(1)
    ingress.tag_blocked[0] = ingress.tag_blocked[1] = False
    record = await env.record(20000)
    assert (record["tag"], record["status"]) == (8, "OK"), record
    await refused(1)
    await env.run("CLEAR", 0, 9, expect="OK")

    # a busy pair refuses the whole write, and another pair's business does not matter
    if PAIRS > 1:
        engines.queue(CAPTURE_ENGINE, cycles=600)
        assert await env.push(OPCODES["CAPTURE"], 2, 10, 256, 0) == 0
        await refused(3)
        access = await set_mode(env, 1)
        check_change(env, access, 0, 1)
        assert (await env.record())["tag"] == 10
        access = await set_mode(env, 0)
        check_change(env, access, 1, 0)
    else:
        access = await set_mode(env, 1)
        check_change(env, access, 0, 1)


@cocotb.test(skip=not WIDE_BUILT)
async def test_wide_odd_lane_registers(dut):
    need_wide()
    env = await traced(dut)
    pairing_even, pairing_odd = 0x00000011, 0x00000012
    for offset, value in SETTINGS:
        assert await env.write(chan(0, offset), value) == 0
        assert await env.write(chan(1, offset), value ^ 0x101) == 0
    if CROSS_TERMS:
        assert await env.write(PAIRING, pairing_even) == 0
        assert await env.write(PAIRING + 4, pairing_odd) == 0
    odd_values = {offset: await env.read(chan(1, offset)) for offset, _ in SETTINGS}
    even_values = {offset: await env.read(chan(0, offset)) for offset, _ in SETTINGS}
    settle = [field(dut.chan_settle, 16 * c, 16) for c in range(2)]
    plim = [field(dut.chan_plim_threshold, 32 * c, 32) for c in range(2)]
    pairing = [field(dut.chan_pairing, 32 * c, 32) for c in range(2)]
    assert settle[0] != settle[1] and plim[0] != plim[1]

    await set_mode(env, 1)

    # the odd lane's units see the even lane's settings
    assert field(dut.chan_settle, 16, 16) == settle[0]
    assert field(dut.chan_plim_threshold, 32, 32) == plim[0]
    assert field(dut.chan_pairing, 32, 32) == pairing[0]
    assert field(dut.chan_settle, 0, 16) == settle[0]

    # writes to the odd lane are refused and change nothing
    for offset, value in SETTINGS + [(CH_PULSE_DATA, 0x12345678)]:
        pulses = sum(row["pulse"] for row in env.trace.rows)
        assert await env.write(chan(1, offset), value ^ 0xF0F0) == 1, hex(offset)
        await ClockCycles(dut.clk, 3)
        assert sum(row["pulse"] for row in env.trace.rows) == pulses, hex(offset)
    for offset, _ in SETTINGS:
        assert await env.read(chan(1, offset)) == odd_values[offset], hex(offset)
    if CROSS_TERMS:
        assert await env.write(PAIRING + 4, 0x00000083) == 1
        assert await env.read(PAIRING + 4) == pairing_odd
        assert field(dut.chan_pairing, 32, 32) == pairing[0]

    # its status and counters read zero, the even lane's do not
    for offset in READS_ZERO:
        assert await env.read(chan(1, offset)) == 0, hex(offset)
    assert await env.read(chan(0, CH_METER_IN)) == COUNTER_BASE
    assert await env.read(chan(0, CH_CFR_SKIPPED)) == COUNTER_BASE + 3

    # the even lane's settings follow to both lanes
    assert await env.write(chan(0, CH_SETTLE), 0x0777) == 0
    assert field(dut.chan_settle, 0, 16) == 0x777 and field(dut.chan_settle, 16, 16) == 0x777
    assert await env.write(chan(0, CH_PULSE_DATA), 0x00010002) == 0
    assert int(dut.pulse_channel.value) == 0
    for offset, _ in SETTINGS:
        if offset not in (CH_SETTLE, CH_PULSE_ADDR):
            assert await env.read(chan(0, offset)) == even_values[offset], hex(offset)

    # a narrow pair beside it is untouched
    if CHANNELS > 2:
        assert await env.write(chan(3, CH_SETTLE), 0x0333) == 0
        assert field(dut.chan_settle, 48, 16) == 0x333
        assert await env.read(chan(3, CH_METER_IN)) == COUNTER_BASE + 12

    # back in narrow mode the odd lane has its own settings again and takes writes
    await set_mode(env, 0)
    assert field(dut.chan_settle, 16, 16) == settle[1]
    assert field(dut.chan_plim_threshold, 32, 32) == plim[1]
    assert field(dut.chan_pairing, 32, 32) == pairing[1]
    assert await env.read(chan(1, CH_METER_IN)) == COUNTER_BASE + 4
    assert await env.write(chan(1, CH_SETTLE), 0x0999) == 0
    assert field(dut.chan_settle, 16, 16) == 0x999


@cocotb.test(skip=not WIDE_BUILT)
async def test_wide_odd_lane_bad_channel(dut):
    need_wide()
    env = await traced(dut)
    engines = env.engines
    await set_mode(env, 1)
    jobs = len(engines.jobs)
    clears = list(env.ingress.clears)
    for name, arg, param in [("STATUS", 0, 0), ("CAPTURE", 256, 0), ("CLEAR", 0, 0),
                             ("COMMIT", 0, 0), ("SOLVE", 20 << 8, 0)]:
        await env.run(name, 1, 0x31, arg, param, expect="BAD_CHANNEL")
    assert len(engines.jobs) == jobs
    assert env.ingress.clears == clears

    # it needs no slot: it completes while the even lane runs a long capture
    engines.queue(CAPTURE_ENGINE, cycles=1500)
    assert await env.push(OPCODES["CAPTURE"], 0, 0x40, 256, 0) == 0
    assert await env.push(OPCODES["STATUS"], 1, 0x41) == 0
    record = await env.record(1000)
    assert (record["tag"], record["channel"], record["status"]) == (0x41, 1, "BAD_CHANNEL"), record
    record = await env.record(5000)
    assert (record["tag"], record["status"]) == (0x40, "OK"), record

    # commands of the even lane and of a narrow pair run as before
    await env.run("STATUS", 0, 0x50, expect="OK")
    if CHANNELS > 2:
        await env.run("STATUS", 3, 0x51, expect="OK")

    await set_mode(env, 0)
    await env.run("STATUS", 1, 0x60, expect="OK")


@cocotb.test(skip=not WIDE_BUILT)
async def test_wide_capture_odd_len(dut):
    need_wide()
    env = await traced(dut)
    await env.write(LEASE_TIMEOUT, 50)
    await env.run("CAPTURE", 0, 1, 257, 0, expect="OK")
    await set_mode(env, 1)
    for length in (65, 257, CAP_LEN_MAX - 1):
        await env.run("CAPTURE", 0, 2, length, 0, expect="BAD_COMMAND")
    for length in (64, 256, CAP_LEN_MAX):
        await env.run("CAPTURE", 0, 3, length, 0, expect="OK")
    if CHANNELS > 2:
        await env.run("CAPTURE", 2, 4, 257, 0, expect="OK")
    await set_mode(env, 0)
    await env.run("CAPTURE", 0, 5, 257, 0, expect="OK")


@cocotb.test(skip=not WIDE_BUILT)
async def test_wide_mode_change_clears(dut):
    need_wide()
    env = await traced(dut)
    ingress = env.ingress
    await env.write(LEASE_TIMEOUT, 50)

    # channel 1 with a staged candidate, then channel 0 with a staged candidate, a new capture and
    # the lease, both still IDLE
    await env.stage_polynomial(1, ep=0.5)
    await env.stage_polynomial(0, ep=0.25)
    await env.run("CAPTURE", 0, 7, 256, 0, expect="OK")
    s = await env.status(0)
    assert (s["state"], s["capture"], s["lease"], s["poly"]) == (0, 1, 1, 1), s
    s = await env.status(1)
    assert (s["state"], s["capture"], s["poly"]) == (0, 0, 1), s
    assert await env.read(chan(0, CH_EP)) != 0

    clears = list(ingress.clears)
    access = await set_mode(env, 1)
    check_change(env, access, 0, 1)
    assert sorted(ingress.clears[len(clears):]) == [0, 1]

    # the next transfer already sees channel 0 cleared, and no record is written
    s = await env.status(0)
    assert all(value == 0 for value in s.values()), s
    assert await env.read(chan(0, CH_EP)) == 0
    assert (await env.read(QUEUE_STATUS)) >> 8 & 31 == 0
    # the odd lane's status reads zero while wide, so its slot is read directly
    for lane in (0, 1):
        slot = dut.u_seq.g_slot[lane].u_slot
        assert int(slot.shadow_poly_q.value) == 0 and int(slot.shadow_lut_q.value) == 0, lane
        assert int(slot.versions_q.value) == 0 and int(slot.unverified_q.value) == 0, lane
        assert int(slot.live_ep_q.value) == 0 and int(slot.state_q.value) == 0, lane

    await env.run("COMMIT", 0, 3, 0, expect="NOTHING_STAGED")
    await env.run("ALIGN", 0, 4, 4, expect="NO_CAPTURE")

    # a change back to narrow clears a wide capture in the same way
    await env.run("CAPTURE", 0, 5, 256, 0, expect="OK")
    assert (await env.status(0))["capture"] == 1
    clears = list(ingress.clears)
    access = await set_mode(env, 0)
    check_change(env, access, 1, 0)
    assert sorted(ingress.clears[len(clears):]) == [0, 1]
    s = await env.status(0)
    assert (s["capture"], s["lease"]) == (0, 0), s
    assert (await env.status(1))["capture"] == 0
    await env.run("CAPTURE", 1, 6, 256, 0, expect="OK")


@cocotb.test(skip=not WIDE_BUILT)
async def test_wide_commit_tags(dut):
    need_wide()
    env = await traced(dut)
    ingress = env.ingress
    await env.write(WAIT_TIMEOUT, 100000)
    await set_mode(env, 1)
    await ClockCycles(dut.clk, 3)
    even, odd = ingress.sample_index[0], ingress.sample_index[1]
    assert even % 2 == 0 and odd == even + 1, (even, odd)

    # LATE counts from the next sample index of the transmitter, twice the beats so far
    await env.stage_polynomial(0)
    await env.run("COMMIT", 0, 1, 1, ingress.sample_index[0] - 1, expect="LATE")
    await env.run("COMMIT", 0, 1, 1, ingress.sample_index[0] + (1 << 24) + 1000, expect="LATE")

    async def commit(target, skew_even=0, skew_odd=0):
        """COMMIT at sample target; returns the tags of both lanes."""
        ingress.flip_skew[0], ingress.flip_skew[1] = skew_even, skew_odd
        tags = len(ingress.tags)
        flips = len(ingress.flips)
        assert await env.push(OPCODES["COMMIT"], 0, 2, 1, target) == 0
        # the COMMIT stays armed until the later lane has flipped
        while len([f for f in ingress.flips[flips:] if f[1] in (0, 1)]) < 1:
            await ClockCycles(dut.clk, 4)
        if skew_even != skew_odd:
            assert (await env.status(0))["armed"] == 1
            assert await env.read(COMPLETION) == 0
        record = await env.record(20000)
        assert record["status"] == "OK", record
        ingress.flip_skew[0] = ingress.flip_skew[1] = 0
        return sorted(tag[:2] for tag in ingress.tags[tags:])

    # odd T: the odd lane tags the beat holding T, the even lane the next cycle
    target = ingress.sample_index[0] + 1001
    tags = await commit(target, skew_even=300)
    assert tags == [(0, target + 1), (1, target)], tags

    # even T: both lanes tag the beat holding T
    await env.run("CLEAR", 0, 3, expect="OK")
    await env.stage_polynomial(0)
    target = ingress.sample_index[0] + 2000
    tags = await commit(target, skew_odd=300)
    assert tags == [(0, target), (1, target + 1)], tags

    # T = 2^32 - 1 across the wrap of the index
    await env.run("CLEAR", 0, 4, expect="OK")
    await env.stage_polynomial(0)
    ingress.sample_index[0], ingress.sample_index[1] = (1 << 32) - 600, (1 << 32) - 599
    await ClockCycles(dut.clk, 2)
    tags = await commit((1 << 32) - 1)
    assert tags == [(0, 0), (1, (1 << 32) - 1)], tags

    # a tag that never enters times out on both lanes and the candidate stays staged
    await env.run("CLEAR", 0, 5, expect="OK")
    await env.stage_polynomial(0)
    await env.write(WAIT_TIMEOUT, 200)
    ingress.tag_blocked[0] = ingress.tag_blocked[1] = True
    await env.run("COMMIT", 0, 6, 0, expect="TIMEOUT")
    ingress.tag_blocked[0] = ingress.tag_blocked[1] = False
    assert (await env.status(0))["poly"] == 1
    tags = len(ingress.tags)
    await env.run("COMMIT", 0, 7, 0, expect="OK")
    assert sorted(tag[0] for tag in ingress.tags[tags:]) == [0, 1]
