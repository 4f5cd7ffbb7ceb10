"""Cycle driver of the capture harness: taps, observation beats, jobs, read port and window."""

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from cap_model import Cycle, Switch

CLOCK_PS = 2713
CHANNELS = 4
WATCHDOG_CYCLES = 20000
WINDOW_OBS = 0x1000


def pack_channels(values, bits):
    return sum((value & ((1 << bits) - 1)) << (bits * ch) for ch, value in enumerate(values))


class Job:
    def __init__(self, channel, length, trig_tdd):
        self.channel = channel
        self.length = length
        self.trig_tdd = trig_tdd
        self.accept = None
        self.done = None
        self.status = None
        self.switched = None
        self.wide_switch = None


class CapBench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.log = []
        self.seen = []  # (orx_sel, orx_en, orx_wide) of every cycle
        self.switch = Switch()
        self.expected_position = []
        self.wide = 0
        self.flush_at = {}
        self.delay = [0] * CHANNELS
        self.settle = [0] * CHANNELS
        self.wait_timeout = 3000
        # stimulus of a cycle; the tests replace these
        self.tdd = lambda cycle: (1 << CHANNELS) - 1
        self.plim = lambda cycle: 0
        self.tdest = None  # follows orx_sel when None
        self.tvalid = None  # follows orx_en when None
        self.job = None
        self.jobs = []
        self.port_queue = collections.deque()
        self.port_flight = collections.deque()
        self.port_data = []
        self.window_queue = collections.deque()
        self.window_current = None
        self.window_data = []
        self.errors = []

    async def start(self, delay=0, settle=0, wait_timeout=3000):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("cap_req", "cap_channel", "cap_len", "cap_trig", "cap_abort", "buffer_in_use",
                     "tap_data", "tap_tdd", "plim_trip", "s_axis_obs_tdata", "s_axis_obs_tdest",
                     "s_axis_obs_tvalid", "mem_req", "mem_ref_addr", "mem_obs_addr", "win_req",
                     "win_addr", "chan_wide", "flush"):
            getattr(dut, name).value = 0
        self.configure(delay, settle, wait_timeout)
        # The clock starts once reset is low, so that the checkers never see a first edge out of reset.
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, period_high=1357, unit="ps").start())
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._loop())

    def configure(self, delay=None, settle=None, wait_timeout=None):
        if delay is not None:
            self.delay = list(delay) if isinstance(delay, (list, tuple)) else [delay] * CHANNELS
        if settle is not None:
            self.settle = list(settle) if isinstance(settle, (list, tuple)) else [settle] * CHANNELS
        if wait_timeout is not None:
            self.wait_timeout = wait_timeout
        self.dut.loop_delay.value = pack_channels(self.delay, 16)
        self.dut.settle.value = pack_channels(self.settle, 16)
        self.dut.wait_timeout.value = self.wait_timeout

    def set_wide(self, pairs, at=None):
        """Changes the mode of every pair in the mask, with the flush pulse one cycle later."""
        at = self.cycle + 1 if at is None else at
        mask = 0
        for pair in range(CHANNELS // 2):
            if pairs >> pair & 1:
                mask |= 3 << (2 * pair)
        self.flush_at[at] = mask

    # CYCLE LOOP

    async def _loop(self):
        dut = self.dut
        wide = 0
        while True:
            await FallingEdge(dut.clk)
            cycle = self.cycle
            position = (int(dut.orx_sel.value), int(dut.orx_en.value), int(dut.orx_wide.value))
            self.seen.append(position)
            self.expected_position.append(self.switch.position())
            if self.switch.pending:
                self.switch.enabled = 1
                self.switch.pending = False
            ready = int(dut.cap_ready.value)

            # completion of the running job
            if int(dut.cap_done.value) and self.jobs:
                job = self.jobs.pop(0)
                job.done = cycle
                job.status = int(dut.cap_status.value)

            # read port data of two cycles back
            if int(dut.mem_rvalid.value):
                if not self.port_flight:
                    self.errors.append(f"cycle {cycle}: read data without a read")
                else:
                    self.port_flight.popleft()
                    self.port_data.append((int(dut.mem_ref_data.value),
                                           int(dut.mem_obs_data.value)))

            # window: the request stays up in the cycle of the ack, as the register bridge keeps it
            if self.window_current is not None and int(dut.win_ack.value):
                self.window_data.append((int(dut.win_err.value), int(dut.win_rdata.value)))
                self.window_current = None
            elif self.window_current is None and self.window_queue:
                self.window_current = self.window_queue.popleft()
                dut.win_req.value = 1
                dut.win_addr.value = self.window_current
            elif self.window_current is None:
                dut.win_req.value = 0

            # mode change: the wide bits change in the flush cycle, as after an accepted write
            flush = self.flush_at.pop(cycle, 0)
            wide ^= flush
            self.wide = wide

            # inputs of this cycle
            taps = [self.rng.getrandbits(32) for _ in range(CHANNELS)]
            tdd = self.tdd(cycle)
            tdata = self.rng.getrandbits(56)
            tdest = position[0] if self.tdest is None else self.tdest(cycle, position[0])
            tvalid = position[1] if self.tvalid is None else self.tvalid(cycle)
            plim = self.plim(cycle)
            dut.tap_data.value = pack_channels(taps, 32)
            dut.tap_tdd.value = tdd
            dut.s_axis_obs_tdata.value = tdata
            dut.s_axis_obs_tdest.value = tdest
            dut.s_axis_obs_tvalid.value = tvalid
            dut.plim_trip.value = plim
            dut.chan_wide.value = wide
            dut.flush.value = flush
            self.log.append(Cycle(taps, tdd, tdata, tdest, tvalid, plim, wide, flush))

            # job request, and the switch model of the same edge
            switch = self.switch
            accepted = None
            if self.job is not None:
                job = self.job
                dut.cap_req.value = 1
                dut.cap_channel.value = job.channel
                dut.cap_len.value = job.length
                dut.cap_trig.value = int(job.trig_tdd)
                if ready:
                    accepted = job
                    job.accept = cycle
                    job.switched = switch.needs_switch(job.channel, wide >> job.channel & 1, flush)
                    job.wide_switch = switch.wide_switch(job.channel, wide >> job.channel & 1, flush)
                    self.jobs.append(job)
                    self.job = None
            else:
                dut.cap_req.value = 0
            if flush >> switch.sel & 1:
                switch.flushed = True
            if accepted is not None and accepted.switched:
                switch.sel = accepted.channel
                switch.enabled = 0 if accepted.wide_switch else 1
                switch.pending = accepted.wide_switch
                switch.wide = wide >> accepted.channel & 1
                switch.flushed = False

            # read port
            if self.port_queue:
                ref_addr, obs_addr = self.port_queue.popleft()
                dut.mem_req.value = 1
                dut.mem_ref_addr.value = ref_addr
                dut.mem_obs_addr.value = obs_addr
                self.port_flight.append(cycle)
            else:
                dut.mem_req.value = 0

            self.cycle += 1

    # REQUESTS

    async def capture(self, channel, length, trig_tdd=False):
        job = Job(channel, length, trig_tdd)
        self.job = job
        limit = self.cycle + WATCHDOG_CYCLES
        while job.done is None:
            await RisingEdge(self.dut.clk)
            assert self.cycle < limit, f"capture of channel {channel} never completed"
        await FallingEdge(self.dut.clk)
        return job

    async def read_port(self, addresses):
        """Reads (ref index, obs index) pairs through the alignment port, one per cycle."""
        self.port_data = []
        self.port_queue.extend(addresses)
        while len(self.port_data) < len(addresses):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        return list(self.port_data)

    async def read_window(self, addresses):
        self.window_data = []
        self.window_queue.extend(addresses)
        while len(self.window_data) < len(addresses):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        return list(self.window_data)

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
