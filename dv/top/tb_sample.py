import heapq
import os
import pickle
from dataclasses import dataclass, field

import numpy as np
from cocotb.clock import Clock
from cocotb.simtime import convert, get_sim_time
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from model.build import LAT_CFR, LAT_INGRESS, LAT_MAG, LAT_TOTAL, STAGE_LUT, STAGE_POLY, Build, simulated_build
from model.channel import poly_read_offset
from model.fixed import pack_iq, unpack_iq
from model.ingress import Arm

import coverage_model

CLOCK_PERIOD_PS = 2713
CLOCK_HIGH_PS = 1357

# Sizes of the stream player in the testbench top
BLOCK = 32
CHANNEL_W = 3
SAMPLE_W = 16

REG_CHAN_BASE = 0x100
REG_CHAN_STRIDE = 0x40
CH_CFR_THRESHOLD = 0x18
CH_CFR_WINDOW = 0x1C
CH_PULSE_ADDR = 0x20
CH_PULSE_DATA = 0x24

TAIL = LAT_TOTAL + 8
STANDIN_KEY = 0x53544E44


# The clock that a bench started, so that a bench that did not start it can time its wakes
_clock_period_ps = None


def start_clock(dut, period_ps, high_ps=None):
    """Starts the clock in the simulator and keeps its period for clock_period_ps()."""
    global _clock_period_ps
    Clock(dut.clk, period_ps, unit="ps", period_high=high_ps, impl="gpi").start(start_high=False)
    _clock_period_ps = period_ps


def clock_period_ps():
    if _clock_period_ps is None:
        raise RuntimeError("no bench has started the clock")
    return _clock_period_ps


def stream_player(dut):
    """True when the testbench top has the stream player and HDP_TB_PLAYER=0 does not turn it off."""
    return hasattr(dut, "loop") and os.environ.get("HDP_TB_PLAYER", "1") != "0"


# RUN RECORDS
# With HDP_TB_RECORD set, the sample runs and the loops of a simulation are written to that file when
# cocotb shuts down, so that a run with the player can be compared with a cycle-by-cycle run.
RECORD_PATH = os.environ.get("HDP_TB_RECORD")
_kept = []
_sources = []


def keep(kind, **fields):
    """Adds one entry to the run record, stamped with the simulation time."""
    if RECORD_PATH is None:
        return
    if not _kept and not _sources:
        _register_writer()
    _kept.append(dict(kind=kind, time=get_sim_time(), **fields))


def keep_source(source):
    """Adds an object whose record() is written at shutdown, such as a loop still running."""
    if RECORD_PATH is None:
        return
    if not _kept and not _sources:
        _register_writer()
    _sources.append(source)


def _register_writer():
    import cocotb._shutdown

    cocotb._shutdown.register(_write_records)


def _write_records():
    entries = list(_kept) + [source.record() for source in _sources]
    with open(RECORD_PATH, "wb") as file:
        pickle.dump({"player": os.environ.get("HDP_TB_PLAYER", "1") != "0", "entries": entries}, file)


def build_of(dut):
    """Build parameters of the testbench top, from its handles or from the environment."""

    def parameter(name, default):
        try:
            return int(getattr(dut, name).value)
        except (AttributeError, TypeError, ValueError):
            return int(os.environ.get(f"HDP_{name}", default))

    default = simulated_build()
    return Build(
        num_channels=len(dut.tx_out_valid),
        poly_order=parameter("POLY_ORDER", default.poly_order),
        memory_depth=parameter("MEMORY_DEPTH", default.memory_depth),
        lut_nodes=parameter("LUT_NODES", default.lut_nodes),
        cross_terms=parameter("CROSS_TERMS", default.cross_terms),
    )


def cfg_forced():
    return os.environ.get("HDP_CFG_ROUTE", "apb") == "force"


def poly_words(build):
    """Words of one whole polynomial bank, memory taps and cross tables."""
    return 64 * (build.memory_depth + build.cross_terms)


def complete_poly_table(table, build=None):
    build = build or simulated_build()
    taps = list(table)
    if len(taps) == build.memory_depth:
        taps += [np.zeros((64, 2), dtype=np.int64) for _ in range(build.cross_terms)]
    return taps


@dataclass
class Stimulus:
    """Cycle-indexed stimulus for every channel, with side events by cycle.

    Events are tuples (cycle, channel, kind, payload) that the bench drives and the model applies:
    table (stage, [tap][node] gains), arm (Arm), disarm, clear, cfr (thresholds, windows),
    pulse (stage, 63 complex taps) and pairing (PAIRING word of the polynomial shadow bank). A table
    or pulse occupies one cycle per word from its cycle, a pairing one cycle. Polynomial taps from
    MEMORY_DEPTH on are the cross tables.
    """

    cycles: int
    channels: int
    rst_n: np.ndarray = None
    valid: np.ndarray = None
    i: np.ndarray = None
    q: np.ndarray = None
    tdd: np.ndarray = None
    events: list = field(default_factory=list)

    def __post_init__(self):
        shape = (self.cycles, self.channels)
        if self.rst_n is None:
            self.rst_n = np.ones(self.cycles, dtype=np.int64)
        if self.valid is None:
            self.valid = np.zeros(shape, dtype=np.int64)
        if self.i is None:
            self.i = np.zeros(shape, dtype=np.int64)
        if self.q is None:
            self.q = np.zeros(shape, dtype=np.int64)
        if self.tdd is None:
            self.tdd = np.ones(shape, dtype=np.int64)

    def table(self, cycle, channel, stage, table):
        """Write a whole bank from the given cycle, one node per cycle; returns the next free cycle.

        A polynomial table of the memory taps alone gets zero cross tables, as a SOLVE writes the
        tables of disabled terms, so that the bank leaves identity in a build with cross terms."""
        if stage == STAGE_POLY:
            table = complete_poly_table(table)
        self.events.append((cycle, channel, "table", (stage, table)))
        return cycle + sum(len(nodes) for nodes in table)

    def nodes(self, cycle, channel, stage, words):
        """Write some nodes of a bank, as (tap, node, gain_i, gain_q), one per cycle; returns the next free cycle."""
        self.events.append((cycle, channel, "nodes", (stage, [tuple(int(v) for v in word) for word in words])))
        return cycle + len(words)

    def pairing(self, cycle, channel, word):
        """Pairing of the polynomial shadow bank, alone or on a table word of the channel in that cycle;
        returns the next cycle."""
        self.events.append((cycle, channel, "pairing", int(word)))
        return cycle + 1

    def arm(self, cycle, channel, at, lut=True, poly=True, sample=0):
        self.events.append((cycle, channel, "arm", Arm(at=at, lut=lut, poly=poly, sample=sample)))

    def disarm(self, cycle, channel):
        self.events.append((cycle, channel, "disarm", None))

    def clear(self, cycle, channel):
        self.events.append((cycle, channel, "clear", None))

    def cfr(self, cycle, channel, thresholds, windows):
        self.events.append((cycle, channel, "cfr", (tuple(thresholds), tuple(windows))))

    def pulse(self, cycle, channel, stage, taps):
        self.events.append((cycle, channel, "pulse", (stage, list(taps))))
        return cycle + len(taps)


@dataclass
class Record:
    """What the bench saw in every cycle, indexed like the stimulus."""

    tready: np.ndarray
    valid: np.ndarray
    i: np.ndarray
    q: np.ndarray
    known: np.ndarray
    lut_active: np.ndarray
    poly_active: np.ndarray
    tag_issued: np.ndarray
    lut_swapped: np.ndarray
    poly_swapped: np.ndarray


def counters(dut, channels):
    """Saturation and skipped-peak counters of every channel, read from the unit outputs."""
    sat, _ = _bits(dut.tb_sat_count)
    skipped, _ = _bits(dut.tb_cfr_skipped)
    mask = 0xFFFFFFFF
    return (
        [(sat >> (32 * c)) & mask for c in range(channels)],
        [(skipped >> (32 * c)) & mask for c in range(channels)],
    )


def valid_latency(stim, rec, channel, lo=LAT_TOTAL - 20, hi=LAT_TOTAL + 20):
    """Shifts at which the output valid pattern equals the accepted input pattern, in full."""
    accepted = (stim.valid[:, channel] & rec.tready[:, channel]).astype(bool)
    seen = rec.valid[:, channel].astype(bool)
    n = len(seen)
    hits = []
    for shift in range(lo, hi + 1):
        if np.array_equal(accepted[: n - shift], seen[shift:]):
            hits.append(shift)
    return hits


def _bits(handle):
    value = handle.value
    try:
        return value.to_unsigned(), True
    except ValueError:
        return 0, False


class SampleBench:
    def __init__(self, dut):
        self.dut = dut
        self.build = build_of(dut)
        self.channels = self.build.num_channels
        self._apb = None
        expected = simulated_build()
        if (self.build.memory_depth, self.build.cross_terms) != (expected.memory_depth, expected.cross_terms):
            raise ValueError(f"bench build {self.build}, the tests were loaded for {expected}")
        if self.build.latency != LAT_TOTAL:
            raise ValueError(f"bench build {self.build} has latency {self.build.latency}, the tests were "
                             f"loaded for {LAT_TOTAL}")

    # BRING-UP
    async def start(self, seed_cycles=4):
        dut = self.dut
        dut.rst_n.value = 0
        dut.tb_standin.value = STANDIN_KEY
        dut.s_axis_tx_tdata.value = 0
        dut.s_axis_tx_tvalid.value = 0
        dut.tdd_tx_on.value = 0
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.pprot.value = 0
        dut.s_axis_obs_tdata.value = 0
        dut.s_axis_obs_tdest.value = 0
        dut.s_axis_obs_tvalid.value = 0
        self.idle_tables()
        self.idle_arms()
        if hasattr(dut, "loop"):
            dut.loop.run.value = 0
        dut.tb_cfr_threshold.value = int("8000" * 2 * self.channels, 16)
        dut.tb_cfr_window.value = int("44" * self.channels, 16)
        dut.tb_pulse_valid.value = 0
        dut.tb_pulse_channel.value = 0
        dut.tb_pulse_stage.value = 0
        dut.tb_pulse_tap.value = 0
        dut.tb_pulse_data.value = 0
        start_clock(dut, CLOCK_PERIOD_PS, CLOCK_HIGH_PS)
        coverage_model.attach(dut)
        for _ in range(seed_cycles):
            await RisingEdge(dut.clk)

    async def release_reset(self, settle=LAT_TOTAL + 8):
        """Leave reset and let the pipeline fill with gaps, so a stimulus can start from rest."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(2):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(settle):
            await FallingEdge(dut.clk)

    async def configure_cfr(self, channel, thresholds, windows, pulses=(None, None)):
        """Thresholds, windows and pulse taps of one channel, through the registers or by force."""
        dut = self.dut
        if cfg_forced():
            self._cfr(channel, thresholds, windows)()
            for stage, taps in enumerate(pulses):
                if taps is None:
                    continue
                for tap, (tap_i, tap_q) in enumerate(taps):
                    await FallingEdge(dut.clk)
                    self._pulse_word(channel, stage, tap, int(tap_i), int(tap_q))()
                await FallingEdge(dut.clk)
                dut.tb_pulse_valid.value = 0
            await FallingEdge(dut.clk)
            return
        base = REG_CHAN_BASE + REG_CHAN_STRIDE * channel
        apb = self.apb()
        await apb.write(base + CH_CFR_THRESHOLD, (thresholds[1] & 0xFFFF) << 16 | (thresholds[0] & 0xFFFF))
        await apb.write(base + CH_CFR_WINDOW, (windows[1] & 0xF) << 8 | (windows[0] & 0xF))
        for stage, taps in enumerate(pulses):
            if taps is None:
                continue
            await apb.write(base + CH_PULSE_ADDR, stage << 8)
            for tap_i, tap_q in taps:
                await apb.write(base + CH_PULSE_DATA, (int(tap_q) & 0xFFFF) << 16 | (int(tap_i) & 0xFFFF))

    def apb(self):
        if self._apb is None:
            from cocotbext.apb import ApbBus
            from tb_apb import QuietApbMaster

            self._apb = QuietApbMaster(ApbBus.from_entity(self.dut), self.dut.clk)
        return self._apb

    def idle_tables(self):
        dut = self.dut
        dut.tb_tbl_valid.value = 0
        dut.tb_tbl_channel.value = 0
        dut.tb_tbl_stage.value = 0
        dut.tb_tbl_tap.value = 0
        dut.tb_tbl_node.value = 0
        dut.tb_tbl_data.value = 0
        # the gate-level top has no cross-term stand-in
        for name in ("tb_tbl_cross", "tb_tbl_pairing_wr", "tb_tbl_pairing"):
            if hasattr(dut, name):
                getattr(dut, name).value = 0

    def idle_arms(self):
        dut = self.dut
        dut.tb_arm.value = 0
        dut.tb_arm_at.value = 0
        dut.tb_arm_sample.value = 0
        dut.tb_arm_lut.value = 0
        dut.tb_arm_poly.value = 0
        dut.tb_disarm.value = 0
        dut.tb_clear.value = 0

    # RUN
    def _ops(self, stim):
        """Per-cycle write actions for the events of the stimulus."""
        ops = {}
        arms = {}
        bits = {}
        tables = set()
        table_channel = {}
        pairings = {}

        def at(cycle, action):
            ops.setdefault(cycle, []).append(action)

        for cycle, channel, kind, payload in stim.events:
            if kind == "table":
                stage, table = payload
                for tap, nodes in enumerate(table):
                    for node, (gain_i, gain_q) in enumerate(nodes):
                        if cycle in tables:
                            raise ValueError(f"two table writes in cycle {cycle}")
                        tables.add(cycle)
                        table_channel[cycle] = channel
                        at(cycle, self._table_word(channel, stage, tap, node, int(gain_i), int(gain_q)))
                        cycle += 1
            elif kind == "pairing":
                if cycle in pairings:
                    raise ValueError(f"two pairing writes in cycle {cycle}")
                pairings[cycle] = (channel, payload)
            elif kind == "nodes":
                stage, words = payload
                for tap, node, gain_i, gain_q in words:
                    if cycle in tables:
                        raise ValueError(f"two table writes in cycle {cycle}")
                    tables.add(cycle)
                    table_channel[cycle] = channel
                    at(cycle, self._table_word(channel, stage, tap, node, gain_i, gain_q))
                    cycle += 1
            elif kind == "arm":
                arms.setdefault(cycle, {})[channel] = payload
            elif kind in ("disarm", "clear"):
                bits.setdefault((cycle, "tb_" + kind), 0)
                bits[(cycle, "tb_" + kind)] |= 1 << channel
            elif kind == "cfr":
                at(cycle, self._cfr(channel, *payload))
            elif kind == "pulse":
                stage, taps = payload
                for tap, (tap_i, tap_q) in enumerate(taps):
                    at(cycle, self._pulse_word(channel, stage, tap, int(tap_i), int(tap_q)))
                    cycle += 1
        # A pairing may ride on a table word of its own channel, or take a cycle of its own
        for cycle, (channel, word) in pairings.items():
            if cycle in tables and table_channel[cycle] != channel:
                raise ValueError(f"pairing of ch{channel} on a table word of another channel in cycle {cycle}")
            at(cycle, self._pairing_word(channel, word))
        for cycle, by_channel in arms.items():
            at(cycle, self._arm(by_channel))
        for (cycle, name), value in bits.items():
            at(cycle, self._pulse_bits(name, value))
        return ops

    async def run(self, stim: Stimulus) -> Record:
        """Drive the stimulus cycle by cycle and record the outputs of the same cycles."""
        dut = self.dut
        index = _bits(dut.tb_sample_index)[0] if hasattr(dut, "tb_sample_index") else None
        if stream_player(dut):
            rec = await self.play(stim)
        else:
            rec = await self.run_by_cycle(stim)
        keep("sample", cycles=stim.cycles, sample_index=index, record=dict(vars(rec)))
        return rec

    def _prepare(self, stim: Stimulus):
        """Side actions, packed port words and an empty record of a stimulus."""
        n = stim.cycles
        ch = self.channels
        words = [
            pack_iq(stim.i[k], stim.q[k]) if stim.valid[k].any() else 0 for k in range(n)
        ]
        valid_bits = (stim.valid << np.arange(ch)).sum(axis=1)
        tdd_bits = (stim.tdd << np.arange(ch)).sum(axis=1)
        columns = ("tready", "valid", "i", "q", "lut_active", "poly_active", "tag_issued", "lut_swapped",
                   "poly_swapped")
        rec = Record(known=np.zeros(n, dtype=bool),
                     **{name: np.zeros((n, ch), dtype=np.int64) for name in columns})
        return self._ops(stim), words, valid_bits, tdd_bits, rec

    async def play(self, stim: Stimulus) -> Record:
        """Drive the stimulus through the stream player.

        The testbench top plays the streams and the reset from blocks loaded ahead and records the
        outputs. Python wakes at the falling edges that carry a side action or its release, and once
        per block to load the next block and read the records of the last one."""
        dut = self.dut
        n = stim.cycles
        ch = self.channels
        ops, words, valid_bits, tdd_bits, rec = self._prepare(stim)
        player = dut.loop
        lanes_width = 2 * SAMPLE_W * ch
        control_width = 2 * ch + 3 + CHANNEL_W
        watch_width = ch * (2 + 2 * SAMPLE_W + 5)
        lanes = np.arange(ch)
        unknown_logged = set()

        # Cycle n holds the inputs of the last cycle with tvalid low, as the port would be left
        def load(block):
            data = control = 0
            for entry in range(BLOCK):
                k = block * BLOCK + entry
                last = min(k, n - 1)
                valid = int(valid_bits[k]) if k < n else 0
                word = valid | int(tdd_bits[last]) << ch | int(stim.rst_n[last]) << (control_width - 1)
                data |= words[last] << (entry * lanes_width)
                control |= word << (entry * control_width)
            if block % 2:
                player.data_odd.value = data
                player.control_odd.value = control
            else:
                player.data_even.value = data
                player.control_even.value = control

        def part(entry, low, width):
            bits = entry[len(entry) - low - width:len(entry) - low]
            if bits.strip("01"):
                return 0, False, bits
            return int(bits, 2), True, bits

        def read(block):
            text = str((player.watch_odd if block % 2 else player.watch_even).value)
            size = len(text)
            for entry in range(BLOCK):
                k = block * BLOCK + entry
                if k >= n:
                    break
                bits = text[size - (entry + 1) * watch_width:size - entry * watch_width]
                ready, ok_ready, ready_text = part(bits, 0, ch)
                out_valid, ok_valid, valid_text = part(bits, ch, ch)
                data, ok_data, data_text = part(bits, 2 * ch, lanes_width)
                rec.known[k] = ok_ready and ok_valid and ok_data
                if not rec.known[k] and len(unknown_logged) < 4:
                    unknown_logged.add(k)
                    dut._log.warning("cycle %d: tready %s valid %s data %s", k, ready_text, valid_text, data_text)
                rec.tready[k] = (ready >> lanes) & 1
                rec.valid[k] = (out_valid >> lanes) & 1
                rec.i[k], rec.q[k] = unpack_iq(data, ch)
                low = 2 * ch + lanes_width
                for name in ("lut_active", "poly_active", "tag_issued", "lut_swapped", "poly_swapped"):
                    value, _, _ = part(bits, low, ch)
                    getattr(rec, name)[k] = (value >> lanes) & 1
                    low += ch

        load(0)
        player.play_observe.value = 0
        player.play_reset.value = 1
        player.start_cycle.value = 0
        player.start_quiet.value = 0
        player.start_enabled.value = 0
        player.start_noise.value = 0
        player.generation.value = int(player.generation.value) + 1
        player.run.value = 1

        # Inputs change at the falling edge, half a period from the rising edges on either side, so
        # no write races the flops that sample it.
        period = convert(clock_period_ps(), "ps", to="step")
        await FallingEdge(dut.clk)
        first = get_sim_time()
        wakes = sorted(set(ops) | set(range(0, n, BLOCK)) | {n})
        heapq.heapify(wakes)
        pending = []
        previous = None
        while wakes:
            k = heapq.heappop(wakes)
            if k == previous:
                continue
            previous = k
            # Sleep to just before the edge, so that the edge itself wakes us, as it did the old
            # cycle loop, and code after the run sees the edge as past.
            delay = first + k * period - get_sim_time() - 1
            if delay > 0:
                await Timer(delay, "step")
            if get_sim_time() < first + k * period:
                await FallingEdge(dut.clk)
            for release in pending:
                release()
            pending = []
            if k == n:
                break
            for action in ops.get(k, ()):
                release = action()
                if release is not None:
                    pending.append(release)
            if pending:
                heapq.heappush(wakes, k + 1)
            if k % BLOCK == 0:
                load(k // BLOCK + 1)
                if k:
                    read(k // BLOCK - 1)

        player.run.value = 0
        dut.rst_n.value = int(stim.rst_n[n - 1])
        dut.s_axis_tx_tdata.value = words[n - 1]
        dut.tdd_tx_on.value = int(tdd_bits[n - 1])
        dut.s_axis_tx_tvalid.value = 0
        read((n - 1) // BLOCK)
        return rec

    async def run_by_cycle(self, stim: Stimulus) -> Record:
        """Drive the stimulus cycle by cycle from Python, on a top without the stream player (the
        gate-level top) or with HDP_TB_PLAYER=0."""
        dut = self.dut
        n = stim.cycles
        ch = self.channels
        ops, words, valid_bits, tdd_bits, rec = self._prepare(stim)
        monitors = [(name, getattr(dut, "tb_" + name)) for name in
                    ("lut_active", "poly_active", "tag_issued", "lut_swapped", "poly_swapped")]
        lanes = np.arange(ch)
        # Inputs change at the falling edge, half a period from the rising edges on either side, so
        # no write races the flops that sample it. Outputs are read once the writes have settled.
        pending = []
        unknown_logged = set()
        for k in range(n):
            await FallingEdge(dut.clk)
            for release in pending:
                release()
            pending = []
            dut.rst_n.value = int(stim.rst_n[k])
            dut.s_axis_tx_tdata.value = words[k]
            dut.s_axis_tx_tvalid.value = int(valid_bits[k])
            dut.tdd_tx_on.value = int(tdd_bits[k])
            for action in ops.get(k, ()):
                release = action()
                if release is not None:
                    pending.append(release)

            await ReadOnly()
            ready, ok_ready = _bits(dut.s_axis_tx_tready)
            out_valid, ok_valid = _bits(dut.tx_out_valid)
            data, ok_data = _bits(dut.tx_out_data)
            rec.known[k] = ok_ready and ok_valid and ok_data
            if not rec.known[k] and len(unknown_logged) < 4:
                unknown_logged.add(k)
                dut._log.warning("cycle %d: tready %s valid %s data %s", k, dut.s_axis_tx_tready.value,
                                 dut.tx_out_valid.value, dut.tx_out_data.value)
            rec.tready[k] = (ready >> lanes) & 1
            rec.valid[k] = (out_valid >> lanes) & 1
            rec.i[k], rec.q[k] = unpack_iq(data, ch)
            for name, handle in monitors:
                bits, _ = _bits(handle)
                getattr(rec, name)[k] = (bits >> lanes) & 1
        await FallingEdge(dut.clk)
        for release in pending:
            release()
        dut.s_axis_tx_tvalid.value = 0
        return rec

    # SIDE ACTIONS, EACH RETURNS ITS RELEASE OR NONE
    def _table_word(self, channel, stage, tap, node, gain_i, gain_q):
        dut = self.dut
        depth = self.build.memory_depth
        cross = stage == STAGE_POLY and tap >= depth

        def apply():
            dut.tb_tbl_valid.value = 1
            dut.tb_tbl_channel.value = channel
            dut.tb_tbl_stage.value = stage
            dut.tb_tbl_tap.value = tap - depth if cross else tap
            dut.tb_tbl_cross.value = int(cross)
            dut.tb_tbl_node.value = node
            dut.tb_tbl_data.value = ((gain_q & 0x3FFFF) << 18) | (gain_i & 0x3FFFF)
            return self.idle_tables

        return apply

    def _pairing_word(self, channel, word):
        dut = self.dut

        def apply():
            dut.tb_tbl_pairing_wr.value = 1
            dut.tb_tbl_channel.value = channel
            dut.tb_tbl_stage.value = STAGE_POLY
            dut.tb_tbl_pairing.value = word & 0xFFFFFFFF
            return self.idle_tables

        return apply

    def _arm(self, by_channel):
        dut = self.dut
        arm = at = sample = lut = poly = 0
        for channel, request in by_channel.items():
            arm |= 1 << channel
            at |= request.at << (2 * channel)
            sample |= (request.sample & 0xFFFFFFFF) << (32 * channel)
            lut |= int(request.lut) << channel
            poly |= int(request.poly) << channel

        def apply():
            dut.tb_arm.value = arm
            dut.tb_arm_at.value = at
            dut.tb_arm_sample.value = sample
            dut.tb_arm_lut.value = lut
            dut.tb_arm_poly.value = poly

            def release():
                dut.tb_arm.value = 0

            return release

        return apply

    def _pulse_bits(self, name, value):
        handle = getattr(self.dut, name)

        def apply():
            handle.value = value

            def release():
                handle.value = 0

            return release

        return apply

    def _cfr(self, channel, thresholds, windows):
        dut = self.dut

        def apply():
            word = dut.tb_cfr_threshold.value.to_unsigned()
            win = dut.tb_cfr_window.value.to_unsigned()
            for stage in range(2):
                shift = (channel * 2 + stage) * 16
                word = (word & ~(0xFFFF << shift)) | ((thresholds[stage] & 0xFFFF) << shift)
                shift = (channel * 2 + stage) * 4
                win = (win & ~(0xF << shift)) | ((windows[stage] & 0xF) << shift)
            dut.tb_cfr_threshold.value = word
            dut.tb_cfr_window.value = win

        return apply

    def _pulse_word(self, channel, stage, tap, tap_i, tap_q):
        dut = self.dut

        def apply():
            dut.tb_pulse_valid.value = 1
            dut.tb_pulse_channel.value = channel
            dut.tb_pulse_stage.value = stage
            dut.tb_pulse_tap.value = tap
            dut.tb_pulse_data.value = ((tap_q & 0xFFFF) << 16) | (tap_i & 0xFFFF)

            def release():
                dut.tb_pulse_valid.value = 0

            return release

        return apply


def latency_of(stim: Stimulus, rec: Record, channel: int):
    """Cycle distance from each accepted sample to its output, for samples with a unique value."""
    accepted = np.nonzero(stim.valid[:, channel] & rec.tready[:, channel])[0]
    outputs = np.nonzero(rec.valid[:, channel])[0]
    lookup = {}
    for k in outputs:
        lookup.setdefault((int(rec.i[k, channel]), int(rec.q[k, channel])), []).append(k)
    seen = []
    for k in accepted:
        key = (int(stim.i[k, channel]), int(stim.q[k, channel]))
        hits = lookup.get(key, [])
        if len(hits) == 1:
            seen.append(hits[0] - k)
    return np.array(seen, dtype=np.int64)


def compare(expected, rec: Record, channel, log, limit=8, label="", stim=None):
    """Cycle-by-cycle check of tready, valid and data on one channel; returns the mismatch cycles.

    Mismatches are counted by kind, so that one cause does not hide another in the log.
    """
    rows = np.nonzero(expected.checked)[0]
    bad = []
    kinds = {"unknown": 0, "tready": 0, "valid": 0, "sample data": 0, "gap data": 0}
    for k in rows:
        want = (expected.tready[k], expected.valid[k], expected.i[k], expected.q[k])
        seen = (rec.tready[k, channel], rec.valid[k, channel], rec.i[k, channel], rec.q[k, channel])
        if rec.known[k] and tuple(int(v) for v in want) == tuple(int(v) for v in seen):
            continue
        bad.append(k)
        if not rec.known[k]:
            kinds["unknown"] += 1
            continue
        if want[0] != seen[0]:
            kinds["tready"] += 1
        if want[1] != seen[1]:
            kinds["valid"] += 1
        elif want[2:] != seen[2:]:
            kinds["sample data" if want[1] else "gap data"] += 1
    for k in bad[:limit]:
        log.error(
            "%sch%d cycle %d: expected tready %d valid %d (%d, %d), seen %s tready %d valid %d (%d, %d)",
            label, channel, k, expected.tready[k], expected.valid[k], expected.i[k], expected.q[k],
            "" if rec.known[k] else "unknown", rec.tready[k, channel], rec.valid[k, channel],
            rec.i[k, channel], rec.q[k, channel],
        )
        if stim is not None and k >= LAT_TOTAL:
            e = k - LAT_TOTAL
            log.error(
                "%s  presented in cycle %d: rst_n %d tvalid %d tdd %d (%d, %d)", label, e,
                stim.rst_n[e], stim.valid[e, channel], stim.tdd[e, channel],
                stim.i[e, channel], stim.q[e, channel],
            )
    if bad:
        log.error("%sch%d: %d of %d checked cycles differ (%s)", label, channel, len(bad), len(rows),
                  ", ".join(f"{name} {count}" for name, count in kinds.items() if count))
    return bad


async def prepared(dut):
    """Bench out of reset and at rest, with one model per channel."""
    from model.channel import ChannelModel

    bench = SampleBench(dut)
    await bench.start()
    await bench.release_reset()
    models = [ChannelModel(bench.build, cfg_resets=not cfg_forced()) for _ in range(bench.channels)]
    return bench, models


async def configure_cfr(bench, models, channel, thresholds, windows, pulses=(None, None)):
    await bench.configure_cfr(channel, thresholds, windows, pulses)
    models[channel].configure(thresholds, windows, pulses)


def check_channels(models, stim, rec, log, label="", masks=None):
    """Model of every channel against the record; returns the number of differing cycles."""
    failures = 0
    for channel, model in enumerate(models):
        expected = model.run(stim, channel)
        if masks is not None and masks[channel] is not None:
            expected.checked &= ~masks[channel]
        failures += len(compare(expected, rec, channel, log, label=label, stim=stim))
        model.last = expected
    import tb_cover_sample

    tb_cover_sample.sample_run(models, stim)
    tb_cover_sample.save()
    return failures


def index_at(stim, channel, cycle):
    """Valid-sample index that the next sample accepted at or after the given cycle will get.

    The count restarts at the last reset edge before the cycle.
    """
    resets = np.nonzero(stim.rst_n[:cycle] == 0)[0]
    first = int(resets[-1]) + 1 if len(resets) else 0
    return int(stim.valid[first:cycle, channel].sum())


def write_all_tables(stim, rng, build, start, lut=True, poly=True):
    """Random shadow tables for every channel, one write per cycle on the shared port.

    The polynomial bank gets its cross tables too, so that it leaves identity, and keeps its pairing."""
    from tb_stimulus import random_cross_tables, random_lut_table, random_poly_table

    cycle = start
    tables = []
    for channel in range(build.num_channels):
        lut_table = random_lut_table(rng, build.lut_nodes) if lut else None
        poly_table = None
        if poly:
            poly_table = random_poly_table(rng, build.memory_depth)
            poly_table = list(poly_table) + random_cross_tables(rng, build.cross_terms)
        if lut:
            cycle = stim.table(cycle, channel, STAGE_LUT, lut_table)
        if poly:
            cycle = stim.table(cycle, channel, STAGE_POLY, poly_table)
        tables.append((lut_table, poly_table))
    return cycle, tables


def assert_latency(stim, rec, log):
    for channel in range(stim.channels):
        hits = valid_latency(stim, rec, channel)
        log.info("ch%d: valid pattern matches at shift %s", channel, hits)
        assert hits == [LAT_TOTAL], f"ch{channel}: valid pattern shifted by {hits}"


TAG_ISSUED_DELAY = 1
LUT_SWAPPED_DELAY = LAT_INGRESS + LAT_CFR + LAT_MAG + 1  # ingress, CFR, envelope, then the first cycle with the new select
POLY_SWAPPED_DELAY = poly_read_offset(simulated_build()) + 1


LUT_READ_DELAY = LAT_INGRESS + LAT_CFR + LAT_MAG
POLY_READ_DELAY = poly_read_offset(simulated_build())


def bank_read_check(models, rec, log, stim):
    """The bank each valid sample reads in each stage, from the select monitors, equals the model.

    A sample reads select XOR its own tag in the cycle it leaves the envelope unit.
    """
    failures = 0
    n = stim.cycles
    for channel, model in enumerate(models):
        tags = {cycle: (lut, poly) for cycle, lut, poly in model.last.swaps}
        for name, banks, active, delay, which in (
            ("gain table", model.last.entry_lut_bank, rec.lut_active, LUT_READ_DELAY, 0),
            ("polynomial", model.last.entry_poly_bank, rec.poly_active, POLY_READ_DELAY, 1),
        ):
            entries = np.nonzero(banks[: n - delay] >= 0)[0]
            seen = active[entries + delay, channel] ^ np.array(
                [tags.get(int(e), (0, 0))[which] for e in entries], dtype=np.int64)
            wrong = entries[seen != banks[entries]]
            if len(wrong):
                failures += 1
                log.error("ch%d %s: %d samples read another bank than the model, first presented in "
                          "cycle %d", channel, name, len(wrong), wrong[0])
    return failures


def swap_monitor_check(models, rec, log, stim):
    """tag_issued, lut_swapped and poly_swapped pulse where the tagged samples put them.

    A pulse is expected only when no reset edge fell between the tagged cycle and the pulse.
    """
    failures = 0
    for channel, model in enumerate(models):
        want = {"tag_issued": set(), "lut_swapped": set(), "poly_swapped": set()}

        def reaches(cycle, delay):
            return bool(stim.rst_n[cycle:cycle + delay].all())

        for cycle, lut, poly in model.last.swaps:
            if reaches(cycle, TAG_ISSUED_DELAY):
                want["tag_issued"].add(cycle + TAG_ISSUED_DELAY)
            if lut and reaches(cycle, LUT_SWAPPED_DELAY):
                want["lut_swapped"].add(cycle + LUT_SWAPPED_DELAY)
            if poly and reaches(cycle, POLY_SWAPPED_DELAY):
                want["poly_swapped"].add(cycle + POLY_SWAPPED_DELAY)
        n = len(rec.tag_issued)
        for name, cycles in want.items():
            seen = set(np.nonzero(getattr(rec, name)[:, channel])[0].tolist())
            cycles = {int(c) for c in cycles if c < n}
            if seen != cycles:
                failures += 1
                log.error("ch%d %s: expected in cycles %s, seen in %s", channel, name, sorted(cycles),
                          sorted(seen))
    return failures
