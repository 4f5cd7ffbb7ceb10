"""Cycle driver of the observation harness: taps, observation input, jobs, window, passes."""

import collections
import random
import struct
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, First, RisingEdge, Timer

CLOCK_PS = 2713
SETTLE_PS = 200
# Longest wait on one request; every job and pass here ends within a few thousand cycles
WATCHDOG_CYCLES = 20000
EP_PEAK_OFF = 1 << 15  # full scale, no sample left out of EP
INDEX_BITS = 6
LANE_BITS = 2 + 2 * INDEX_BITS


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def pack_iq(i, q, bits):
    mask = (1 << bits) - 1
    return ((q & mask) << bits) | (i & mask)


def unpack_iq(word, bits):
    return signed(word, bits), signed(word >> bits, bits)


def float_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


class Request:
    def __init__(self, fields):
        self.fields = fields
        self.accepted = None
        self.done = None
        self.result = None
        self.event = Event()


class ObsBench:
    def __init__(self, dut, channels=2, order=5, depth=3):
        self.dut = dut
        self.channels = channels
        self.order = order
        self.depth = depth
        self.cycle = 0
        self.tap = {ch: (lambda c: (0, 0)) for ch in range(channels)}
        self.tdd = {ch: (lambda c: 1) for ch in range(channels)}
        self.observation = {ch: (lambda c: (0, 0)) for ch in range(channels)}
        self.obs_valid = lambda c: 1
        self.obs_dest = None  # follows orx_sel when None
        self.plim = lambda c: 0
        self.cap_queue = collections.deque()
        self.align_queue = collections.deque()
        self.pass_queue = collections.deque()
        self.window_queue = collections.deque()
        self.cap_running = collections.deque()
        self.align_running = collections.deque()
        self.pass_running = collections.deque()
        self.window_running = None
        self.stream_log = []
        self.tap_log = {}
        self.obs_log = {}
        self.orx_log = []
        self.keep_log = False
        self.errors = []
        self.align_abort_cycle = None
        self.cap_abort_cycle = None
        self.reset_cycles = range(0)
        self.ready_log = []

    # SET-UP

    async def start(self, loop_delay=40, settle=30, corr_len=256, min_peak=0.5, wait_timeout=5000,
                    ep_peak=EP_PEAK_OFF):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, period_high=1357, unit="ps").start())
        dut.rst_n.value = 0
        self.configure(loop_delay, settle, corr_len, min_peak, wait_timeout, ep_peak)
        for name in ("cap_req", "cap_channel", "cap_len", "cap_trig", "cap_abort", "align_req",
                     "align_channel", "align_win", "align_abort", "solve_busy", "tap_data",
                     "tap_valid", "tap_tdd", "plim_trip", "s_axis_obs_tdata", "s_axis_obs_tdest",
                     "s_axis_obs_tvalid", "win_req", "win_addr", "tbl_valid", "tbl_tap",
                     "tbl_node", "tbl_data", "tbl_cross", "pass_req", "pass_basis_on_x", "pass_lms", "pass_first", "pass_count",
                     "pass_lane", "pass_pairing"):
            getattr(dut, name).value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.loop())

    def configure(self, loop_delay=40, settle=30, corr_len=256, min_peak=0.5, wait_timeout=5000,
                  ep_peak=EP_PEAK_OFF):
        dut = self.dut
        delays = loop_delay if isinstance(loop_delay, (list, tuple)) else [loop_delay] * self.channels
        settles = settle if isinstance(settle, (list, tuple)) else [settle] * self.channels
        dut.loop_delay.value = sum(d << (16 * ch) for ch, d in enumerate(delays))
        dut.settle.value = sum(s << (16 * ch) for ch, s in enumerate(settles))
        dut.align_corr_len.value = corr_len
        dut.align_min_peak.value = float_bits(min_peak)
        dut.wait_timeout.value = wait_timeout
        self.set_ep_peak(ep_peak)
        self.loop_delay = delays

    def set_ep_peak(self, ep_peak):
        self.dut.ep_peak.value = ep_peak
        self.ep_peak = ep_peak

    # REQUESTS

    def capture(self, channel, length, trig_tdd=False):
        request = Request(dict(channel=channel, length=length, trig=int(trig_tdd)))
        self.cap_queue.append(request)
        return request

    def align(self, channel, win):
        request = Request(dict(channel=channel, win=win))
        self.align_queue.append(request)
        return request

    def correlate(self, count, lanes, basis_on_x=False, pairing=0):
        request = Request(dict(count=count, lanes=lanes, basis_on_x=int(basis_on_x), pairing=pairing))
        self.pass_queue.append(request)
        return request

    def window_read(self, address):
        request = Request(dict(address=address))
        self.window_queue.append(request)
        return request

    async def wait(self, request, limit=WATCHDOG_CYCLES):
        await First(request.event.wait(), ClockCycles(self.dut.clk, limit))
        assert request.event.is_set(), \
            f"watchdog: request {request.fields} still open after {limit} cycles, in cycle {self.cycle}"
        return request.result

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def write_replica(self, tables, cross_terms=0):
        """Writes every node of every tap; tables[tap][node] = (i, q). A replica with cross terms
        reads as identity until its cross tables are written too, so they are written as zero."""
        dut = self.dut
        await FallingEdge(dut.clk)
        writes = [(0, tap, nodes) for tap, nodes in enumerate(tables)]
        writes += [(1, term, [(0, 0)] * len(tables[0])) for term in range(cross_terms)]
        for cross, tap, nodes in writes:
            for node, (gi, gq) in enumerate(nodes):
                dut.tbl_valid.value = 1
                dut.tbl_cross.value = cross
                dut.tbl_tap.value = tap
                dut.tbl_node.value = node
                dut.tbl_data.value = pack_iq(gi, gq, 18)
                await FallingEdge(dut.clk)
        dut.tbl_valid.value = 0
        dut.tbl_cross.value = 0

    async def read_memories(self, words):
        """Reference and observation words 0 .. words-1 through the window."""
        ref = []
        obs = []
        for base, store in ((0, ref), (4096, obs)):
            for address in range(words):
                request = self.window_read(base + address)
                data, err = await self.wait(request)
                assert err == 0, f"window read {base + address} refused"
                store.append(data)
        return ref, obs

    # CYCLE LOOP

    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            c = self.cycle
            self.drive_inputs(c)
            self.drive_requests()
            await Timer(SETTLE_PS, unit="ps")
            self.sample_outputs(c)

    def drive_inputs(self, c):
        dut = self.dut
        data = 0
        tdd = 0
        for ch in range(self.channels):
            i, q = self.tap[ch](c)
            data |= pack_iq(i, q, 16) << (32 * ch)
            tdd |= (self.tdd[ch](c) & 1) << ch
            if self.keep_log:
                self.tap_log.setdefault(ch, {})[c] = (i, q, self.tdd[ch](c) & 1)
        dut.tap_data.value = data
        dut.tap_valid.value = (1 << self.channels) - 1
        dut.tap_tdd.value = tdd
        dut.plim_trip.value = self.plim(c)
        in_reset = c in self.reset_cycles
        dut.rst_n.value = 0 if in_reset else 1
        if in_reset:
            for running in (self.cap_running, self.align_running, self.pass_running):
                running.clear()
        dut.align_abort.value = int(c == self.align_abort_cycle)
        dut.cap_abort.value = int(c == self.cap_abort_cycle)
        sel = int(dut.orx_sel.value)
        enabled = int(dut.orx_en.value)
        dest = sel if self.obs_dest is None else self.obs_dest(c)
        valid = self.obs_valid(c) & 1
        i, q = self.observation[sel](c) if enabled else (0, 0)
        dut.s_axis_obs_tdata.value = pack_iq(i, q, 14)
        dut.s_axis_obs_tdest.value = dest
        dut.s_axis_obs_tvalid.value = valid
        if self.keep_log:
            self.obs_log[c] = (i, q, dest, valid)
            self.orx_log.append((c, sel, enabled))

    def drive_requests(self):
        dut = self.dut
        if self.cap_queue:
            fields = self.cap_queue[0].fields
            dut.cap_req.value = 1
            dut.cap_channel.value = fields["channel"]
            dut.cap_len.value = fields["length"]
            dut.cap_trig.value = fields["trig"]
        else:
            dut.cap_req.value = 0
        if self.align_queue:
            fields = self.align_queue[0].fields
            dut.align_req.value = 1
            dut.align_channel.value = fields["channel"]
            dut.align_win.value = fields["win"]
        else:
            dut.align_req.value = 0
        if self.pass_queue:
            fields = self.pass_queue[0].fields
            dut.pass_req.value = 1
            dut.pass_count.value = fields["count"]
            dut.pass_basis_on_x.value = fields["basis_on_x"]
            dut.pass_pairing.value = fields.get("pairing", 0)
            word = 0
            for lane, (op, a, b) in enumerate(fields["lanes"]):
                word |= ((op << 2 * INDEX_BITS) | (a << INDEX_BITS) | b) << (LANE_BITS * lane)
            dut.pass_lane.value = word
        else:
            dut.pass_req.value = 0
        if self.window_running is None and self.window_queue:
            self.window_running = self.window_queue.popleft()
        if self.window_running is not None:
            dut.win_req.value = 1
            dut.win_addr.value = self.window_running.fields["address"]
        else:
            dut.win_req.value = 0

    def sample_outputs(self, c):
        dut = self.dut
        self.ready_log.append((c, c in self.reset_cycles, int(dut.s_axis_obs_tready.value)))
        if c in self.reset_cycles:
            return
        if self.cap_queue and int(dut.cap_ready.value):
            request = self.cap_queue.popleft()
            request.accepted = c
            self.cap_running.append(request)
        if self.align_queue and int(dut.align_ready.value):
            request = self.align_queue.popleft()
            request.accepted = c
            self.align_running.append(request)
        if self.pass_queue and int(dut.pass_ready.value):
            request = self.pass_queue.popleft()
            request.accepted = c
            self.pass_running.append(request)
        if int(dut.cap_done.value):
            self.finish(self.cap_running, c, int(dut.cap_status.value), "capture")
        if int(dut.align_done.value):
            self.finish(self.align_running, c, int(dut.align_status.value), "align")
        if int(dut.pass_done.value):
            word = int(dut.pass_result.value)
            results = [((word >> (64 * lane)) & 0xFFFFFFFF, (word >> (64 * lane + 32)) & 0xFFFFFFFF)
                       for lane in range(4)]
            self.finish(self.pass_running, c, results, "pass")
        if self.window_running is not None and int(dut.win_ack.value):
            request = self.window_running
            request.done = c
            request.result = (int(dut.win_rdata.value), int(dut.win_err.value))
            request.event.set()
            self.window_running = None
        if int(dut.stream_valid.value):
            self.stream_log.append((c, unpack_iq(int(dut.stream_x.value), 18),
                                    unpack_iq(int(dut.stream_r.value), 18),
                                    unpack_iq(int(dut.stream_y.value), 18),
                                    int(dut.stream_last.value)))

    def finish(self, running, c, result, what):
        if not running:
            self.errors.append(f"{what} done in cycle {c} with no job running")
            return
        request = running.popleft()
        request.done = c
        request.result = result
        request.event.set()


def rng_for(name):
    return random.Random(zlib.crc32(name.encode()))
