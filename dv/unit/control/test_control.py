"""Registers and sequencer against models of the engines, the ingress and the windows."""

import os
import struct

import cocotb
import pytest
import softfloatpy as sf
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

OPCODES = dict(CAPTURE=1, ALIGN=2, SOLVE=3, LMS=4, COMMIT=5, VERIFY=6, STATUS=7, CLEAR=8)
STATUS = dict(OK=0, ROLLED_BACK=1, BAD_COMMAND=2, BAD_CHANNEL=3, STATE=4, NOT_CONVERGED=5,
              NO_CAPTURE=6, STALE_CAPTURE=7, NOT_ALIGNED=8, ALIGN_RANGE=9, CAPTURE_ABORT=10,
              SINGULAR=11, NOTHING_STAGED=12, LATE=13, TIMEOUT=14, FAULT=15)
STATUS_NAME = {code: name for name, code in STATUS.items()}
JOBS = dict(CAPTURE=0, ALIGN=1, SOLVE=2, LMS=3, EP=4)
STATES = dict(IDLE=0, POLY=1, TABLE=2, TRACKING=3, FAULT=4)

CAPTURE_ENGINE, ALIGN_ENGINE, SOLVE_ENGINE = range(3)

# REGISTER MAP
ID, BUILD, VERSION, CMD_WORD0, CMD_WORD1 = 0x000, 0x004, 0x008, 0x010, 0x014
QUEUE_STATUS, COMPLETION, IRQ_STATUS, IRQ_ENABLE = 0x018, 0x01C, 0x020, 0x024
CONV_THRESHOLD, SINGULAR_THRESHOLD, VERIFY_MARGIN = 0x030, 0x034, 0x038
WAIT_TIMEOUT, LEASE_TIMEOUT, ALIGN_CORR_LEN, ALIGN_MIN_PEAK = 0x03C, 0x040, 0x044, 0x048
VERIFY_FLOOR, EP_PEAK = 0x04C, 0x050
CH_STATUS, CH_EP, CH_SNAP_STATUS, CH_SNAP_EP = 0x00, 0x04, 0x08, 0x0C
CH_LOOP_DELAY, CH_SETTLE, CH_CFR_THRESHOLD, CH_CFR_WINDOW = 0x10, 0x14, 0x18, 0x1C
CH_PULSE_ADDR, CH_PULSE_DATA, CH_PLIM_THRESHOLD, CH_PLIM_CONFIG = 0x20, 0x24, 0x28, 0x2C
CH_METER_IN, CH_CFR_SKIPPED = 0x30, 0x3C
CAP_WINDOW, OBS_WINDOW, COEF_WINDOW = 0x10000, 0x14000, 0x18000

PAIRING = 0x080
IRQ_COMPLETION, IRQ_OVERFLOW, IRQ_FAULT, IRQ_COMPL_FULL = 1, 2, 4, 8
COUNTER_BASE = 0x1000
LAMBDA = 20 << 8
LMS_ARG = 1 | 9 << 8

# Build of the bench (bench.mk), and the longest capture of the specification for it
CROSS_TERMS = int(os.environ.get("CONTROL_CROSS_TERMS", "2"))
MEMORY_DEPTH = 3
CAP_LEN_MAX = 3956 if CROSS_TERMS else 3960
WIDE_MODE = int(os.environ.get("CONTROL_WIDE_MODE", "1"))


def chan(channel, offset):
    return 0x100 + 0x40 * channel + offset


def f32(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def f32_value(bits):
    return struct.unpack("<f", struct.pack("<I", bits))[0]


def soft(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def hard(value):
    return int.from_bytes(value.to_bytes(), "big")


def rise_limit(base, margin, floor):
    """The solver's rise limit, fma(base, margin, base) + floor in binary32."""
    return hard(sf.f32_add(sf.f32_mul_add(soft(base), soft(margin), soft(base)), soft(floor)))


def ep_rose(ep, base, margin, floor):
    return f32_value(ep) > f32_value(rise_limit(base, margin, floor))


def ep_close(ep, previous, threshold):
    return abs(f32_value(hard(sf.f32_sub(soft(ep), soft(previous))))) < f32_value(threshold)


def as_int(signal):
    """Signal value with unknown bits read as zero, for fields that are don't-care."""
    text = str(signal.value)
    return int("".join(bit if bit in "01" else "0" for bit in text), 2)


def field(signal, low, width):
    return (as_int(signal) >> low) & ((1 << width) - 1)


class Engines:
    """Capture, alignment and solver with scripted results: (status, ep, rose, close, cycles).

    The solver decides rose and close from the EP it is given, the job's baseline and history and
    the registers, as the solver does, unless the test forces them.
    """

    def __init__(self, dut):
        self.dut = dut
        self.script = {CAPTURE_ENGINE: [], ALIGN_ENGINE: [], SOLVE_ENGINE: []}
        self.jobs = []
        self.cycle = 0
        self.abort_cycles = 0  # cycles a solver job runs on after its abort

    def queue(self, engine, status="OK", ep=0.0, rose=None, close=None, cycles=10):
        self.script[engine].append((status, ep, rose, close, cycles))

    def accept(self, engine):
        d = self.dut
        job = dict(engine=engine, kind=field(d.eng_kind, 3 * engine, 3),
                   channel=field(d.eng_channel, 3 * engine, 3),
                   len=field(d.eng_len, 13 * engine, 13),
                   trig=field(d.eng_trig, engine, 1), win=field(d.eng_win, 7 * engine, 7),
                   mode=field(d.eng_mode, engine, 1),
                   exponent=field(d.eng_exponent, 6 * engine, 6),
                   sweeps=field(d.eng_sweeps, 8 * engine, 8),
                   pairing=field(d.eng_pairing, 32 * engine, 32),
                   verify=field(d.eng_verify, engine, 1),
                   ep_base=field(d.eng_ep_base, 32 * engine, 32),
                   ep_prev=field(d.eng_ep_prev, 32 * engine, 32),
                   ep_prev_valid=field(d.eng_ep_prev_valid, engine, 1),
                   accepted=self.cycle, done=None)
        self.jobs.append(job)
        status, ep, rose, close, cycles = (self.script[engine].pop(0) if self.script[engine]
                                           else ("OK", 0.0, None, None, 10))
        if engine == SOLVE_ENGINE:
            if rose is None:
                rose = job["verify"] and ep_rose(f32(ep), job["ep_base"],
                                                 as_int(d.glob_verify_margin),
                                                 as_int(d.glob_verify_floor))
            if close is None:
                close = job["ep_prev_valid"] and ep_close(f32(ep), job["ep_prev"],
                                                          as_int(d.glob_conv_threshold))
        return [job, (status, ep, int(bool(rose)), int(bool(close)), cycles), cycles]

    async def run(self):
        d = self.dut
        running = [None, None, None]
        while True:
            await ReadOnly()
            self.cycle += 1
            if not as_int(d.rst_n):
                running = [None, None, None]
            request = as_int(d.eng_req)
            abort = as_int(d.eng_abort)
            trip = as_int(d.plim_trip)
            accepted = 0
            finished = []
            for engine in range(3):
                if running[engine] is None:
                    if (request >> engine) & 1:
                        running[engine] = self.accept(engine)
                        accepted |= 1 << engine
                    continue
                running[engine][2] -= 1
                if (abort >> engine) & 1 and running[engine][1][0] != "FAULT":
                    running[engine][1] = ("FAULT", 0.0, 0, 0, 0)
                    running[engine][2] = self.abort_cycles if engine == SOLVE_ENGINE else 0
                elif engine == CAPTURE_ENGINE and (trip >> running[engine][0]["channel"]) & 1:
                    # the capture sees the trip itself, before the abort
                    running[engine][1] = ("CAPTURE_ABORT", 0.0, 0, 0, 0)
                    running[engine][2] = 0
                if running[engine][2] <= 0:
                    running[engine][0]["done"] = self.cycle
                    finished.append((engine, running[engine][1]))
                    running[engine] = None
            await RisingEdge(d.clk)
            done = status = 0
            for engine, result in finished:
                done |= 1 << engine
                status |= STATUS[result[0]] << (4 * engine)
                if engine == SOLVE_ENGINE:
                    d.solve_ep.value = f32(result[1])
                    d.solve_ep_rose.value = result[2]
                    d.solve_ep_close.value = result[3]
            d.eng_ready.value = accepted
            d.eng_done.value = done
            d.eng_status.value = status
            d.eng_busy.value = sum(1 << e for e in range(3) if running[e] is not None)


class Ingress:
    """Sample counters, commit tags and bank flips of every channel, one valid sample a cycle.

    The TDD flag of sample i is low for the first TDD_LOW samples of every TDD_PERIOD. While a pair
    is wide every beat is valid, each lane counts the transmitter's samples (2t and 2t + 1) and
    takes the arm and disarm of channel 2k, and the TDD flag of beat t is that of sample t. A tag
    for sample T goes on beat T // 2, the even lane a cycle later when T is odd. A lane's flip
    follows its tag after swap_delay plus its own flip_skew cycles.
    """

    TDD_PERIOD = 256
    TDD_LOW = 64

    def __init__(self, dut, channels):
        self.dut = dut
        self.channels = channels
        self.sample_index = [0] * channels
        self.tag_blocked = [False] * channels
        self.swap_delay = 20
        self.flip_skew = [0] * channels
        self.arms = []
        self.clears = []
        self.flips = []
        self.tags = []

    @classmethod
    def tdd_rise(cls, index):
        return index % cls.TDD_PERIOD == cls.TDD_LOW

    def due(self, c, entry, wide):
        if entry["at"] == 0:
            return True
        if not wide:
            if entry["at"] == 1:
                return self.sample_index[c] == entry["sample"]
            return entry["at"] == 2 and self.tdd_rise(self.sample_index[c])
        beat = self.sample_index[c] // 2
        if entry["at"] == 1:
            if entry.get("deferred"):
                return True
            if beat == entry["sample"] // 2:
                if c % 2 == 0 and entry["sample"] % 2:
                    entry["deferred"] = True
                    return False
                return True
            return False
        return entry["at"] == 2 and self.tdd_rise(beat)

    async def run(self):
        d = self.dut
        armed = [None] * self.channels
        pending = []
        cycle = 0
        while True:
            await ReadOnly()
            cycle += 1
            if not as_int(d.rst_n):
                armed = [None] * self.channels
                pending = []
                self.sample_index = [-1] * self.channels
            wide = as_int(d.cfg_wide)
            flush = as_int(d.cfg_flush)
            arm = as_int(d.bank_arm)
            disarm = as_int(d.bank_disarm)
            clear = as_int(d.bank_clear)
            tags = 0
            for c in range(self.channels):
                lane_wide = (wide >> c) & 1
                source = c - 1 if lane_wide and c % 2 else c
                if (clear >> c) & 1:
                    self.clears.append(c)
                if (flush >> c) & 1:
                    armed[c] = None
                    pending = [entry for entry in pending if entry[1] != c]
                elif (arm >> source) & 1:
                    assert armed[c] is None, f"channel {c} armed twice"
                    armed[c] = dict(at=field(d.bank_arm_at, 2 * source, 2),
                                    sample=field(d.bank_arm_sample, 32 * source, 32),
                                    lut=field(d.bank_arm_lut, source, 1),
                                    poly=field(d.bank_arm_poly, source, 1))
                    self.arms.append((c, dict(armed[c])))
                elif armed[c] is not None:
                    due = self.due(c, armed[c], lane_wide)
                    if (disarm >> source) & 1:
                        armed[c] = None
                    elif due and not self.tag_blocked[c]:
                        tags |= 1 << c
                        self.tags.append((c, self.sample_index[c], armed[c]["at"]))
                        pending.append((cycle + self.swap_delay + self.flip_skew[c], c,
                                        armed[c]["lut"], armed[c]["poly"]))
                        armed[c] = None
            lut = poly = 0
            for entry in list(pending):
                if entry[0] == cycle:
                    lut |= entry[2] << entry[1]
                    poly |= entry[3] << entry[1]
                    self.flips.append((cycle, entry[1]))
                    pending.remove(entry)
            await RisingEdge(d.clk)
            for c in range(self.channels):
                lane_wide = (wide >> c) & 1
                if (flush >> c) & 1:
                    self.sample_index[c] = c % 2 if lane_wide else 0
                else:
                    self.sample_index[c] = (self.sample_index[c] + 1 + lane_wide) & 0xFFFFFFFF
            d.bank_sample_index.value = sum(v << (32 * c) for c, v in enumerate(self.sample_index))
            d.bank_tag_issued.value = tags
            d.bank_armed.value = sum(1 << c for c in range(self.channels) if armed[c] is not None)
            d.bank_lut_swapped.value = lut
            d.bank_poly_swapped.value = poly


class Windows:
    """Capture and coefficient windows that answer after three cycles with an address echo."""

    def __init__(self, dut):
        self.dut = dut
        self.error = 0

    async def run(self):
        d = self.dut
        count = [0, 0]
        while True:
            await ReadOnly()
            requests = [as_int(d.cap_win_req), as_int(d.coef_win_req)]
            addresses = [as_int(d.cap_win_addr), as_int(d.coef_win_addr)]
            acks = [0, 0]
            for w in range(2):
                count[w] = count[w] + 1 if requests[w] else 0
                if count[w] == 3:
                    acks[w] = 1
                    count[w] = 0
            await RisingEdge(d.clk)
            d.cap_win_ack.value = acks[0]
            d.coef_win_ack.value = acks[1]
            d.cap_win_rdata.value = 0xCA000000 | addresses[0]
            d.coef_win_rdata.value = 0xC0000000 | addresses[1]
            d.cap_win_err.value = self.error
            d.coef_win_err.value = self.error


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.channels = len(dut.plim_trip)
        self.engines = Engines(dut)
        self.ingress = Ingress(dut, self.channels)
        self.windows = Windows(dut)
        self.last_waits = 0

    async def start(self):
        d = self.dut
        cocotb.start_soon(Clock(d.clk, 2713, period_high=1357, unit="ps").start())
        for signal in [d.psel, d.penable, d.pwrite, d.paddr, d.pwdata, d.pstrb, d.pprot,
                       d.plim_trip, d.bank_armed, d.bank_tag_issued, d.bank_lut_swapped,
                       d.bank_poly_swapped, d.bank_sample_index, d.eng_ready, d.eng_done,
                       d.eng_status, d.eng_busy, d.solve_ep, d.solve_ep_rose, d.solve_ep_close,
                       d.cap_win_ack, d.cap_win_rdata, d.cap_win_err, d.coef_win_ack,
                       d.coef_win_rdata, d.coef_win_err, d.ing_tvalid, d.ing_tdd, d.ing_tdata,
                       d.ing_wide, d.ing_flush, d.ing_arm, d.ing_arm_at, d.ing_arm_sample,
                       d.ing_disarm, d.ing_arm_odd, d.ing_preset, d.ing_preset_index]:
            signal.value = 0
        d.counter_base.value = COUNTER_BASE
        await self.reset(3)
        cocotb.start_soon(self.engines.run())
        cocotb.start_soon(self.ingress.run())
        cocotb.start_soon(self.windows.run())
        await ClockCycles(d.clk, 2)

    async def reset(self, cycles=2):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1

    def other(self, channel):
        """A channel other than the given one where the build has two or more."""
        return (channel + 1) % self.channels

    # APB

    async def transfer(self, addr, data=None):
        d = self.dut
        await RisingEdge(d.clk)
        d.paddr.value = addr
        d.pwrite.value = int(data is not None)
        d.pwdata.value = data or 0
        d.psel.value = 1
        d.penable.value = 0
        await RisingEdge(d.clk)
        d.penable.value = 1
        waits = 0
        while True:
            await ReadOnly()
            if as_int(d.pready):
                rdata, error = as_int(d.prdata), as_int(d.pslverr)
                break
            await RisingEdge(d.clk)
            waits += 1
        await RisingEdge(d.clk)
        d.psel.value = 0
        d.penable.value = 0
        self.last_waits = waits
        return rdata, error

    async def read(self, addr):
        rdata, error = await self.transfer(addr)
        assert error == 0, f"read of {addr:#x} ended with PSLVERR"
        assert self.last_waits == 0 or addr >= CAP_WINDOW, f"read of {addr:#x} had wait states"
        return rdata

    async def write(self, addr, data):
        _, error = await self.transfer(addr, data)
        return error

    # COMMANDS

    async def push(self, opcode, channel, tag=0, arg=0, param=0):
        await self.write(CMD_WORD0, opcode | channel << 4 | tag << 8 | arg << 16)
        return await self.write(CMD_WORD1, param)

    async def pop(self):
        word = await self.read(COMPLETION)
        if not word >> 31:
            assert word == 0, f"empty COMPLETION read {word:#x}"
            return None
        assert (word >> 11) & 0x1F == 0 and (word >> 24) & 0x7F == 0, f"reserved bits {word:#x}"
        return dict(status=STATUS_NAME[word & 15], opcode=(word >> 4) & 15,
                    channel=(word >> 8) & 7, tag=(word >> 16) & 255)

    async def record(self, cycles=5000):
        for _ in range(cycles // 8):
            record = await self.pop()
            if record:
                return record
            await ClockCycles(self.dut.clk, 4)
        raise AssertionError("no completion record")

    async def run(self, name, channel, tag=0, arg=0, param=0, expect=None):
        assert await self.push(OPCODES[name], channel, tag, arg, param) == 0, f"{name} refused"
        record = await self.record()
        assert (record["opcode"], record["channel"], record["tag"]) == (
            OPCODES[name], channel & 7, tag), record
        if expect is not None:
            assert record["status"] == expect, f"{name} ch{channel}: {record['status']} != {expect}"
        return record["status"]

    async def status(self, channel):
        word = await self.read(chan(channel, CH_STATUS))
        return dict(state=word & 7, round=(word >> 8) & 255, converged=(word >> 16) & 1,
                    fault=(word >> 17) & 1, poly=(word >> 18) & 1, lut=(word >> 19) & 1,
                    armed=(word >> 20) & 1, lease=(word >> 21) & 1, capture=(word >> 22) & 1,
                    aligned=(word >> 23) & 1)

    async def stage_polynomial(self, channel, ep=0.5):
        """CAPTURE, ALIGN and SOLVE to a staged polynomial candidate."""
        await self.run("CAPTURE", channel, 1, 256, 0, expect="OK")
        await self.run("ALIGN", channel, 2, 4, expect="OK")
        self.engines.queue(SOLVE_ENGINE, ep=ep)
        await self.run("SOLVE", channel, 3, LAMBDA, expect="OK")


async def bench(dut):
    env = Bench(dut)
    await env.start()
    return env


@cocotb.test()
async def test_registers(dut):
    env = await bench(dut)
    n = env.channels
    assert await env.read(ID) == 0x48445031
    wide = int(WIDE_MODE != 0 and n > 1)
    assert await env.read(BUILD) == (n | 5 << 4 | 3 << 8 | 32 << 12 | CROSS_TERMS << 20
                                     | wide << 24)
    assert await env.read(VERSION) == 0x00010001
    for addr, value in [(CONV_THRESHOLD, 0x3A800000), (SINGULAR_THRESHOLD, 0x37800000),
                        (VERIFY_MARGIN, 0x3F600000), (WAIT_TIMEOUT, 0x00100000),
                        (LEASE_TIMEOUT, 0x00010000), (ALIGN_CORR_LEN, 256),
                        (ALIGN_MIN_PEAK, 0x3F000000), (VERIFY_FLOOR, 0x33D6BF95),
                        (EP_PEAK, 0x2E00), (QUEUE_STATUS, 0),
                        (COMPLETION, 0),
                        (IRQ_STATUS, 0), (IRQ_ENABLE, 0), (CMD_WORD0, 0)]:
        assert await env.read(addr) == value, hex(addr)
    for c in range(n):
        for offset, value in [(CH_STATUS, 0), (CH_EP, 0), (CH_SNAP_STATUS, 0), (CH_SNAP_EP, 0),
                              (CH_LOOP_DELAY, 0), (CH_SETTLE, 256),
                              (CH_CFR_THRESHOLD, 0x80008000), (CH_CFR_WINDOW, 0x404),
                              (CH_PULSE_ADDR, 0), (CH_PLIM_THRESHOLD, 0xFFFFFFFF),
                              (CH_PLIM_CONFIG, 0), (CH_METER_IN, COUNTER_BASE + 4 * c),
                              (CH_CFR_SKIPPED, COUNTER_BASE + 4 * c + 3)]:
            assert await env.read(chan(c, offset)) == value, (c, hex(offset))

    # unmapped addresses and channels that are not built read zero
    for addr in [0x00C, 0x0FC, 0x300, 0xFFFC] + [chan(c, CH_SETTLE) for c in range(n, 8)]:
        assert await env.read(addr) == 0, hex(addr)

    # read-only registers ignore writes, and neither raises PSLVERR
    assert await env.write(ID, 5) == 0
    assert await env.write(0x0FC, 5) == 0
    assert await env.read(ID) == 0x48445031
    assert await env.write(chan(0, CH_METER_IN), 7) == 0
    assert await env.read(chan(0, CH_METER_IN)) == COUNTER_BASE

    # global and channel fields
    await env.write(WAIT_TIMEOUT, 0x1234)
    assert int(dut.glob_wait_timeout.value) == 0x1234
    await env.write(LEASE_TIMEOUT, 77)
    assert int(dut.glob_lease_timeout.value) == 77
    await env.write(ALIGN_CORR_LEN, 1000)
    assert await env.read(ALIGN_CORR_LEN) == 1000
    await env.write(VERIFY_FLOOR, 0xBF812345)
    assert await env.read(VERIFY_FLOOR) == 0xBF812345
    assert int(dut.glob_verify_floor.value) == 0xBF812345
    assert await env.read(VERIFY_MARGIN) == 0x3F600000
    assert await env.read(ALIGN_MIN_PEAK) == 0x3F000000
    await env.write(chan(n - 1, CH_SETTLE), 0xFFFF1234)
    assert await env.read(chan(n - 1, CH_SETTLE)) == 0x1234
    assert field(dut.chan_settle, 16 * (n - 1), 16) == 0x1234
    await env.write(chan(0, CH_PLIM_CONFIG), 0xFFFFFFFF)
    assert await env.read(chan(0, CH_PLIM_CONFIG)) == 0xF10F

    # clamped fields (choices of the unit note)
    await env.write(ALIGN_CORR_LEN, 10)
    assert await env.read(ALIGN_CORR_LEN) == 64
    await env.write(ALIGN_CORR_LEN, 5000)
    assert await env.read(ALIGN_CORR_LEN) == CAP_LEN_MAX
    await env.write(ALIGN_CORR_LEN, 3960)
    assert await env.read(ALIGN_CORR_LEN) == CAP_LEN_MAX
    await env.write(chan(0, CH_CFR_WINDOW), 0x0F00)
    assert await env.read(chan(0, CH_CFR_WINDOW)) == 0x0801

    # pulse port: the tap advances after each write and wraps from 62 to 0
    c = n - 1
    await env.write(chan(c, CH_PULSE_ADDR), 0x13D)
    pulses = []
    for word in [0x00020001, 0x00040003, 0x00060005]:
        await env.write(chan(c, CH_PULSE_DATA), word)
        pulses.append((int(dut.pulse_channel.value), int(dut.pulse_stage.value),
                       int(dut.pulse_tap.value), int(dut.pulse_data.value)))
    assert pulses == [(c, 1, 61, 0x00020001), (c, 1, 62, 0x00040003), (c, 1, 0, 0x00060005)], pulses
    assert await env.read(chan(c, CH_PULSE_ADDR)) == 0x101


@cocotb.test()
async def test_windows(dut):
    env = await bench(dut)
    n = env.channels
    rdata, error = await env.transfer(CAP_WINDOW + 4 * 5)
    assert (rdata, error) == (0xCA000005, 0) and env.last_waits >= 2, (hex(rdata), env.last_waits)
    rdata, error = await env.transfer(OBS_WINDOW + 4 * 4095)
    assert (rdata, error) == (0xCA001FFF, 0), hex(rdata)
    c = n - 1
    rdata, error = await env.transfer(COEF_WINDOW + 0x1000 * c + 0x208)
    assert (rdata, error) == (0xC0000000 | c << 10 | 0x82, 0), hex(rdata)
    if n < 8:
        rdata, error = await env.transfer(COEF_WINDOW + 0x1000 * n)
        assert (rdata, error) == (0, 0)

    # writes end with PSLVERR, and so does an access the owning unit refuses
    for addr in [CAP_WINDOW, OBS_WINDOW + 8, COEF_WINDOW]:
        assert await env.write(addr, 1) == 1, hex(addr)
    env.windows.error = 1
    for addr in [CAP_WINDOW, COEF_WINDOW + 0x100]:
        rdata, error = await env.transfer(addr)
        assert (rdata, error) == (0, 1), hex(addr)
    env.windows.error = 0
    rdata, error = await env.transfer(CAP_WINDOW + 8)
    assert (rdata, error) == (0xCA000002, 0)


@cocotb.test()
async def test_bringup_and_rollback(dut):
    env = await bench(dut)
    engines, ingress = env.engines, env.ingress
    ch = min(2, env.channels - 1)
    await env.run("CAPTURE", ch, 1, 1024, 1, expect="OK")
    job = engines.jobs[-1]
    assert (job["kind"], job["channel"], job["len"], job["trig"]) == (JOBS["CAPTURE"], ch, 1024, 1)
    s = await env.status(ch)
    assert (s["lease"], s["capture"], s["aligned"]) == (1, 1, 0), s

    # SOLVE needs an aligned capture, and a refused SOLVE keeps the lease
    await env.run("SOLVE", ch, 2, LAMBDA, expect="NOT_ALIGNED")
    await env.run("ALIGN", ch, 3, 64, expect="OK")
    assert engines.jobs[-1]["win"] == 64
    assert (await env.status(ch))["aligned"] == 1
    engines.queue(SOLVE_ENGINE, ep=0.5, cycles=30)
    await env.run("SOLVE", ch, 4, 1 << 4 | 33 << 8, expect="OK")
    job = engines.jobs[-1]
    assert (job["kind"], job["mode"], job["exponent"], job["verify"]) == (JOBS["SOLVE"], 1, 33, 0)
    s = await env.status(ch)
    assert (s["poly"], s["lease"], s["state"], s["round"]) == (1, 0, STATES["IDLE"], 0), s

    await env.run("COMMIT", ch, 5, 1, ingress.sample_index[ch] + 500, expect="OK")
    assert ingress.arms[-1][1]["poly"] == 1 and ingress.arms[-1][1]["lut"] == 0
    assert ingress.arms[-1][1]["at"] == 1
    s = await env.status(ch)
    assert (s["state"], s["round"], s["poly"], s["armed"]) == (STATES["POLY"], 1, 0, 0), s

    # VERIFY recaptures, aligns and measures with the baseline of the commit
    engines.queue(SOLVE_ENGINE, ep=0.25)
    await env.run("VERIFY", ch, 6, expect="OK")
    kinds = [job["kind"] for job in engines.jobs[-3:]]
    assert kinds == [JOBS["CAPTURE"], JOBS["ALIGN"], JOBS["EP"]], kinds
    assert engines.jobs[-3]["len"] == 1024 and engines.jobs[-3]["trig"] == 1
    assert engines.jobs[-2]["win"] == 64
    job = engines.jobs[-1]
    assert (job["verify"], job["ep_base"], job["ep_prev_valid"]) == (1, f32(0.5), 0), job
    assert await env.read(chan(ch, CH_EP)) == f32(0.25)

    # round two on the VERIFY capture, rolled back by the next VERIFY
    engines.queue(SOLVE_ENGINE, ep=0.2)
    await env.run("SOLVE", ch, 7, LAMBDA, expect="OK")
    assert engines.jobs[-1]["verify"] == 0
    await env.run("COMMIT", ch, 8, 0, expect="OK")
    assert (await env.status(ch))["round"] == 2
    engines.queue(SOLVE_ENGINE, ep=0.9, rose=1)
    await env.run("VERIFY", ch, 9, expect="ROLLED_BACK")
    job = engines.jobs[-1]
    assert (job["ep_base"], job["ep_prev_valid"], job["ep_prev"]) == (f32(0.2), 1, f32(0.25)), job
    assert ingress.arms[-1][1] == dict(at=0, sample=ingress.arms[-1][1]["sample"], lut=0, poly=1)
    s = await env.status(ch)
    assert (s["round"], s["state"], s["lease"], s["poly"]) == (1, STATES["POLY"], 0, 0), s
    assert await env.read(chan(ch, CH_EP)) == f32(0.9)

    # the VERIFY capture was taken with the rejected bank
    await env.run("SOLVE", ch, 10, LAMBDA, expect="STALE_CAPTURE")

    # a second VERIFY after the rollback never swaps
    arms = len(ingress.arms)
    engines.queue(SOLVE_ENGINE, ep=0.9, rose=1)
    await env.run("VERIFY", ch, 11, expect="OK")
    assert engines.jobs[-1]["verify"] == 0 and len(ingress.arms) == arms
    assert (await env.status(ch))["lease"] == 1
    await env.run("LMS", ch, 12, LMS_ARG, 4, expect="NOT_CONVERGED")
    await env.run("COMMIT", ch, 13, 0, expect="NOTHING_STAGED")
    await env.run("STATUS", ch, 14, expect="OK")
    assert (await env.read(chan(ch, CH_SNAP_STATUS))) == 0x00E00101
    assert await env.read(chan(ch, CH_SNAP_EP)) == f32(0.9)
    await env.run("CLEAR", ch, 15, expect="OK")
    assert ingress.clears[-1] == ch
    s = await env.status(ch)
    assert s == dict(state=0, round=0, converged=0, fault=0, poly=0, lut=0, armed=0, lease=0,
                     capture=0, aligned=0), s
    assert await env.read(chan(ch, CH_SNAP_STATUS)) == 0x00E00101


@cocotb.test()
async def test_convergence(dut):
    env = await bench(dut)
    engines = env.engines
    ch = min(1, env.channels - 1)
    await env.run("CAPTURE", ch, 1, 512, 0, expect="OK")
    await env.run("ALIGN", ch, 2, 8, expect="OK")

    # round one has no earlier kept version with an EP, round two is far, round three is close
    rounds = [(0.5, 0.1, 0, 0), (0.1, 0.05, 0, 0), (0.05, 0.0501, 1, 1)]
    for number, (ep_fit, ep_verify, close, converged) in enumerate(rounds, start=1):
        engines.queue(SOLVE_ENGINE, ep=ep_fit)
        await env.run("SOLVE", ch, 3, LAMBDA, expect="OK")
        assert engines.jobs[-1]["verify"] == 0
        await env.run("COMMIT", ch, 4, 0, expect="OK")
        engines.queue(SOLVE_ENGINE, ep=ep_verify, close=close)
        await env.run("VERIFY", ch, 5, expect="OK")
        job = engines.jobs[-1]
        assert job["ep_prev_valid"] == (number > 1)
        if number > 1:
            assert job["ep_prev"] == f32(rounds[number - 2][1])
        s = await env.status(ch)
        assert (s["converged"], s["round"]) == (converged, number), (number, s)

    # the converged channel adapts its table on the last VERIFY capture
    engines.queue(SOLVE_ENGINE, ep=0.0502)
    await env.run("LMS", ch, 6, LMS_ARG, 4, expect="OK")
    job = engines.jobs[-1]
    assert (job["kind"], job["len"], job["exponent"], job["sweeps"]) == (JOBS["LMS"], 512, 9, 4), job
    assert (job["verify"], job["ep_prev_valid"]) == (0, 0), job
    s = await env.status(ch)
    assert (s["state"], s["round"], s["converged"], s["lut"], s["lease"]) == (
        STATES["POLY"], 3, 1, 1, 0), s
    await env.run("CLEAR", ch, 7, expect="OK")
    assert (await env.status(ch))["lut"] == 0
    await env.run("LMS", ch, 8, LMS_ARG, 4, expect="NOT_CONVERGED")


@cocotb.test()
async def test_solve_outcomes(dut):
    env = await bench(dut)
    engines, ingress = env.engines, env.ingress
    ch = env.channels - 1

    # a SINGULAR fit stages nothing and ends the lease; ALIGN takes the lease again
    await env.run("CAPTURE", ch, 1, 256, 0, expect="OK")
    await env.run("ALIGN", ch, 2, 4, expect="OK")
    engines.queue(SOLVE_ENGINE, status="SINGULAR", ep=0.3)
    await env.run("SOLVE", ch, 3, LAMBDA, expect="SINGULAR")
    s = await env.status(ch)
    assert (s["poly"], s["lease"], s["capture"], s["aligned"]) == (0, 0, 1, 1), s
    assert await env.read(chan(ch, CH_EP)) == f32(0.3)

    # a SINGULAR fit after a staged one clears the staged flag
    engines.queue(SOLVE_ENGINE, ep=0.3)
    await env.run("SOLVE", ch, 4, LAMBDA, expect="OK")
    assert (await env.status(ch))["poly"] == 1
    await env.run("ALIGN", ch, 5, 4, expect="OK")
    engines.queue(SOLVE_ENGINE, status="SINGULAR", ep=0.3)
    await env.run("SOLVE", ch, 6, LAMBDA, expect="SINGULAR")
    assert (await env.status(ch))["poly"] == 0
    await env.run("COMMIT", ch, 7, 0, expect="NOTHING_STAGED")

    # the first commit, rolled back by the next SOLVE, returns the channel to IDLE
    await env.stage_polynomial(ch, ep=0.4)
    await env.run("COMMIT", ch, 8, 0, expect="OK")
    s = await env.status(ch)
    assert (s["state"], s["round"]) == (STATES["POLY"], 1), s
    await env.run("CAPTURE", ch, 9, 256, 0, expect="OK")
    await env.run("ALIGN", ch, 10, 4, expect="OK")
    engines.queue(SOLVE_ENGINE, ep=0.8, rose=1)
    await env.run("SOLVE", ch, 11, LAMBDA, expect="ROLLED_BACK")
    job = engines.jobs[-1]
    assert (job["kind"], job["verify"], job["ep_base"]) == (JOBS["SOLVE"], 1, f32(0.4)), job
    assert ingress.arms[-1][1]["at"] == 0 and ingress.arms[-1][1]["poly"] == 1
    s = await env.status(ch)
    assert (s["state"], s["round"], s["poly"], s["lease"]) == (STATES["IDLE"], 0, 0, 0), s
    await env.run("VERIFY", ch, 12, expect="STATE")

    # a capture that aborts leaves no capture and ends the lease
    engines.queue(CAPTURE_ENGINE, status="CAPTURE_ABORT")
    await env.run("CAPTURE", ch, 13, 256, 0, expect="CAPTURE_ABORT")
    s = await env.status(ch)
    assert (s["capture"], s["lease"]) == (0, 0), s
    await env.run("ALIGN", ch, 14, 4, expect="NO_CAPTURE")

    # ALIGN_RANGE keeps the capture and the lease but not the alignment
    await env.run("CAPTURE", ch, 15, 256, 0, expect="OK")
    await env.run("ALIGN", ch, 16, 4, expect="OK")
    engines.queue(ALIGN_ENGINE, status="ALIGN_RANGE")
    await env.run("ALIGN", ch, 17, 4, expect="ALIGN_RANGE")
    s = await env.status(ch)
    assert (s["capture"], s["lease"], s["aligned"]) == (1, 1, 0), s
    await env.run("SOLVE", ch, 18, LAMBDA, expect="NOT_ALIGNED")


@cocotb.test()
async def test_errors_and_queue(dut):
    env = await bench(dut)
    n = env.channels
    ingress, engines = env.ingress, env.engines
    for field_value in sorted({n, 8, 12, 15} - set(range(n))):
        await env.run("STATUS", field_value, 1, expect="BAD_CHANNEL")
    bad = [(0, 0, 0), (9, 0, 0), (15, 0, 0), (1, 63, 0), (1, CAP_LEN_MAX + 1, 0), (2, 0, 0),
           (2, 65, 0), (3, 1 | 20 << 8, 0), (3, 0, 0), (3, 0x3F00 | 2, 0), (4, 0 | 9 << 8, 1),
           (4, 1 | 32 << 8, 1), (4, 1 | 0 << 8, 1), (4, 1 | 3 << 8, 1), (4, 1 | 9 << 8, 0),
           (5, 3, 0)]
    for opcode, arg, param in bad:
        assert await env.push(opcode, 0, 7, arg, param) == 0
        record = await env.record()
        assert record["status"] == "BAD_COMMAND", (opcode, arg, param, record)
        assert record["opcode"] == opcode
    # the edges of every range pass
    await env.run("CAPTURE", 0, 1, CAP_LEN_MAX, 0, expect="OK")
    await env.run("CAPTURE", 0, 1, 64, 1, expect="OK")
    await env.run("ALIGN", 0, 1, 1, expect="OK")
    await env.run("ALIGN", 0, 1, 64, expect="OK")
    engines.queue(SOLVE_ENGINE, status="SINGULAR")
    await env.run("SOLVE", 0, 1, 63 << 8, expect="SINGULAR")
    await env.run("CLEAR", 0, 1, expect="OK")

    await env.run("ALIGN", 0, 1, 4, expect="NO_CAPTURE")
    await env.run("VERIFY", 0, 1, expect="STATE")
    await env.run("LMS", 0, 1, LMS_ARG, 4, expect="NOT_CONVERGED")
    await env.run("COMMIT", 0, 1, 1, 0, expect="NOTHING_STAGED")

    # LATE unless the sample is 1 to 2^24 samples ahead
    await env.stage_polynomial(0)
    await env.run("COMMIT", 0, 1, 1, ingress.sample_index[0] - 5, expect="LATE")
    await env.run("COMMIT", 0, 1, 1, ingress.sample_index[0] + (1 << 24) + 100, expect="LATE")
    assert (await env.status(0))["poly"] == 1

    # a tag that never enters times out and the candidate stays staged
    await env.write(WAIT_TIMEOUT, 200)
    ingress.tag_blocked[0] = True
    arms = len(ingress.arms)
    await env.run("COMMIT", 0, 1, 2, expect="TIMEOUT")
    assert len(ingress.arms) == arms + 1 and ingress.arms[-1][1]["at"] == 2
    ingress.tag_blocked[0] = False
    s = await env.status(0)
    assert (s["poly"], s["armed"], s["state"]) == (1, 0, STATES["IDLE"]), s
    await env.run("COMMIT", 0, 1, 1, ingress.sample_index[0] + 100, expect="OK")

    # a long capture holds the slot while its queue fills, and other channels pass it
    c = n - 1
    await env.write(IRQ_ENABLE, 0xF)
    engines.queue(CAPTURE_ENGINE, cycles=3000)
    await env.push(OPCODES["CAPTURE"], c, 0, 100, 0)
    for tag in range(15):
        assert await env.push(OPCODES["STATUS"], c, tag) == 0
    if n > 1:
        await env.run("STATUS", 0, 200, expect="OK")
    assert await env.push(OPCODES["STATUS"], c, 15) == 0
    assert (await env.read(QUEUE_STATUS)) & 31 == 16

    # queue overflow
    assert await env.push(OPCODES["STATUS"], c, 99) == 1
    assert (await env.read(QUEUE_STATUS)) >> 16 & 1 == 1
    assert int(dut.irq.value) == 1
    assert (await env.read(IRQ_STATUS)) & IRQ_OVERFLOW
    await env.write(QUEUE_STATUS, 1 << 16)
    assert (await env.read(QUEUE_STATUS)) >> 16 & 1 == 0

    await env.write(IRQ_STATUS, 0xF)
    tags = [(await env.record(20000))["tag"] for _ in range(17)]
    assert tags == [0] + list(range(16)), tags
    assert await env.pop() is None

    # completion FIFO full: the seventeenth record waits in its slot
    for i in range(17):
        await env.push(OPCODES["STATUS"], i % n, 100 + i)
    await ClockCycles(dut.clk, 100)
    queue_status = await env.read(QUEUE_STATUS)
    assert (queue_status >> 8) & 31 == 16 and queue_status & 31 == 0, hex(queue_status)
    assert (await env.read(IRQ_STATUS)) & 0x9 == 0x9
    tags = [(await env.record())["tag"] for _ in range(17)]
    assert tags == list(range(100, 117)), tags
    assert (await env.read(QUEUE_STATUS)) == 0


@cocotb.test()
async def test_fault(dut):
    env = await bench(dut)
    engines, ingress = env.engines, env.ingress
    a = min(1, env.channels - 1)
    b = env.other(a)
    await env.write(LEASE_TIMEOUT, 100)
    await env.write(IRQ_ENABLE, IRQ_FAULT)

    # a trip aborts the running capture; the waiting channel gets the lease afterwards
    engines.queue(CAPTURE_ENGINE, cycles=500)
    await env.push(OPCODES["CAPTURE"], a, 1, 100, 0)
    if b != a:
        await env.push(OPCODES["CAPTURE"], b, 2, 100, 0)
    await ClockCycles(dut.clk, 50)
    dut.plim_trip.value = 1 << a
    record = await env.record()
    assert (record["channel"], record["status"]) == (a, "FAULT"), record
    assert int(dut.irq.value) == 1
    if b != a:
        record = await env.record()
        assert (record["channel"], record["status"]) == (b, "OK"), record
    s = await env.status(a)
    assert (s["state"], s["fault"], s["lease"]) == (STATES["FAULT"], 1, 0), s
    for name, arg in [("CAPTURE", 100), ("ALIGN", 4), ("SOLVE", LAMBDA), ("LMS", LMS_ARG),
                      ("COMMIT", 0), ("VERIFY", 0)]:
        await env.run(name, a, 3, arg, 4, expect="FAULT")
    await env.run("CAPTURE", a, 3, 10, 0, expect="BAD_COMMAND")
    await env.run("STATUS", a, 4, expect="OK")
    assert (await env.read(chan(a, CH_SNAP_STATUS))) & 0x20007 == 0x20004
    dut.plim_trip.value = 0
    await env.run("CLEAR", a, 5, expect="OK")
    s = await env.status(a)
    assert (s["state"], s["fault"]) == (STATES["IDLE"], 0), s

    # a trip while the commit tag is in flight lets the commit complete
    await env.stage_polynomial(a)
    ingress.swap_delay = 100
    await env.push(OPCODES["COMMIT"], a, 9, 0)
    await ClockCycles(dut.clk, 40)
    dut.plim_trip.value = 1 << a
    record = await env.record()
    assert record["status"] == "OK", record
    s = await env.status(a)
    assert (s["state"], s["round"], s["fault"]) == (STATES["FAULT"], 1, 1), s
    ingress.swap_delay = 20
    dut.plim_trip.value = 0
    await env.run("CLEAR", a, 10, expect="OK")

    # a trip before the tag enters drops the arm
    await env.stage_polynomial(a)
    ingress.tag_blocked[a] = True
    await env.push(OPCODES["COMMIT"], a, 11, 2)
    await ClockCycles(dut.clk, 40)
    dut.plim_trip.value = 1 << a
    record = await env.record()
    assert record["status"] == "FAULT", record
    ingress.tag_blocked[a] = False
    s = await env.status(a)
    assert (s["state"], s["armed"], s["round"]) == (STATES["FAULT"], 0, 0), s
    dut.plim_trip.value = 0


@cocotb.test()
async def test_lease_interleave(dut):
    env = await bench(dut)
    engines = env.engines
    n = env.channels
    await env.write(LEASE_TIMEOUT, 300)
    for c in range(n):
        engines.queue(CAPTURE_ENGINE, cycles=100)
    for c in range(n):
        await env.push(OPCODES["CAPTURE"], c, 10 + c, 256, 0)
    for c in range(n):
        await env.push(OPCODES["ALIGN"], c, 20 + c, 8)
    for c in range(n):
        await env.push(OPCODES["SOLVE"], c, 30 + c, LAMBDA)
    records = [await env.record(30000) for _ in range(3 * n)]
    assert all(record["status"] == "OK" for record in records), records
    for c in range(n):
        mine = [record["opcode"] for record in records if record["channel"] == c]
        assert mine == [1, 2, 3], (c, mine)
    owners = [job["channel"] for job in engines.jobs]
    assert sorted(set(owners)) == list(range(n))
    if n == 1:
        return

    # the idle owner loses the lease after LEASE_TIMEOUT and its capture with it
    await env.run("CAPTURE", 0, 1, 256, 0, expect="OK")
    await env.run("CAPTURE", 1, 2, 256, 0, expect="OK")
    await env.run("ALIGN", 0, 3, 4, expect="NO_CAPTURE")
    s = await env.status(1)
    assert (s["lease"], s["capture"]) == (1, 1), s
    s = await env.status(0)
    assert (s["lease"], s["capture"]) == (0, 0), s

    # a queued buffer command keeps the lease while another channel waits
    engines.queue(SOLVE_ENGINE, cycles=600)
    await env.run("ALIGN", 1, 4, 4, expect="OK")
    await env.push(OPCODES["SOLVE"], 1, 5, LAMBDA)
    await env.push(OPCODES["CAPTURE"], 0, 6, 256, 0)
    records = [await env.record(5000) for _ in range(2)]
    assert [(r["channel"], r["status"]) for r in records] == [(1, "OK"), (0, "OK")], records


@cocotb.test(skip=int(os.environ.get("CONTROL_CHANNELS", "4")) < 2)
async def test_same_cycle_records(dut):
    # A test picked by name runs even when marked skip, so the build is checked here as well.
    if len(dut.plim_trip) < 2:
        pytest.skip("two channel slots are needed")
    env = await bench(dut)
    ingress = env.ingress
    await env.stage_polynomial(1)
    await env.stage_polynomial(0)
    target = ingress.sample_index[0] + 400
    await env.push(OPCODES["COMMIT"], 1, 41, 1, target)
    await env.push(OPCODES["COMMIT"], 0, 40, 1, target)
    records = [await env.record() for _ in range(2)]
    assert [(r["channel"], r["tag"], r["status"]) for r in records] == [
        (0, 40, "OK"), (1, 41, "OK")], records
    flips = [flip for flip in ingress.flips if flip[1] in (0, 1)][-2:]
    assert flips[0][0] == flips[1][0], flips


@cocotb.test()
async def test_reset_midway(dut):
    env = await bench(dut)
    engines = env.engines
    await env.write(WAIT_TIMEOUT, 5)
    await env.write(IRQ_ENABLE, 1)
    await env.run("STATUS", 0, 9, expect="OK")
    await env.push(OPCODES["STATUS"], 0, 10)
    engines.queue(CAPTURE_ENGINE, cycles=300)
    await env.push(OPCODES["CAPTURE"], 0, 1, 256, 0)
    await env.push(OPCODES["STATUS"], 0, 2)
    await ClockCycles(dut.clk, 30)
    await env.reset()
    await ReadOnly()
    assert int(dut.pready.value) == 0
    await RisingEdge(dut.clk)
    assert await env.read(QUEUE_STATUS) == 0
    assert await env.read(COMPLETION) == 0
    assert await env.read(IRQ_STATUS) == 0
    assert int(dut.irq.value) == 0
    assert await env.read(WAIT_TIMEOUT) == 0x00100000
    s = await env.status(0)
    assert s == dict(state=0, round=0, converged=0, fault=0, poly=0, lut=0, armed=0, lease=0,
                     capture=0, aligned=0), s
    assert await env.read(chan(0, CH_SNAP_STATUS)) == 0

    # nothing of the old commands comes back
    await env.run("CAPTURE", 0, 3, 256, 0, expect="OK")


@cocotb.test()
async def test_reset_in_access(dut):
    env = await bench(dut)
    d = dut
    await env.write(WAIT_TIMEOUT, 9)

    # reset falls in the access phase, where the read would complete
    await RisingEdge(d.clk)
    d.paddr.value = WAIT_TIMEOUT
    d.pwrite.value = 0
    d.psel.value = 1
    d.penable.value = 0
    await RisingEdge(d.clk)
    d.penable.value = 1
    d.rst_n.value = 0
    for _ in range(3):
        await ReadOnly()
        assert as_int(d.pready) == 0 and as_int(d.pslverr) == 0
        await RisingEdge(d.clk)
    d.rst_n.value = 1

    # the transfer still held by the master completes after reset
    waits = 0
    while True:
        await ReadOnly()
        if as_int(d.pready):
            break
        await RisingEdge(d.clk)
        waits += 1
        assert waits < 4, "no completion after reset"
    assert as_int(d.prdata) == 0x00100000 and as_int(d.pslverr) == 0
    await RisingEdge(d.clk)
    d.psel.value = 0
    d.penable.value = 0
    assert await env.read(ID) == 0x48445031
