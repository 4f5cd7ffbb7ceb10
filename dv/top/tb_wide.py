import os

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from model import control
from model.build import LAT_INGRESS
from model.channel import poly_read_offset
from model.wide import LANES, PairModel, lat_total_wide, lut_read_offset_wide, pair_lanes, poly_read_offset_wide
from tb_sample import LUT_READ_DELAY, SampleBench, cfg_forced, compare

REG_WIDE_MODE = 0x054
BUILD_WIDE_BIT = 24


def wide_parameter(dut):
    try:
        return int(dut.WIDE_MODE.value)
    except (AttributeError, TypeError, ValueError):
        return int(os.environ.get("HDP_WIDE_MODE", "1"))


def pairs_built(dut, channels):
    return channels // LANES if channels > 1 and wide_parameter(dut) else 0


# STIMULUS
def drive_pair(stim, pair, valid, i, q, tdd=None, start=0):
    """Combined sequence of a wide transmitter onto its two lanes from the given cycle.

    valid and tdd are per beat; i and q hold two entries per beat. Both lanes get the same valid and
    TDD flags, as the interface asks of the source.
    """
    even, odd = pair_lanes(pair)
    beats = len(valid)
    span = slice(start, start + beats)
    stim.valid[span, even] = valid
    stim.valid[span, odd] = valid
    stim.i[span, even] = i[0::2]
    stim.i[span, odd] = i[1::2]
    stim.q[span, even] = q[0::2]
    stim.q[span, odd] = q[1::2]
    if tdd is not None:
        stim.tdd[span, even] = tdd
        stim.tdd[span, odd] = tdd


def valid_beats_before(stim, pair, cycle, since=0):
    even, _ = pair_lanes(pair)
    return int(stim.valid[since:cycle, even].sum())


# MODELS AND CHECKS
def pair_models(bench, wide_pairs=()):
    pairs = bench.channels // LANES if bench.channels > 1 else 0
    models = [PairModel(bench.build, pair, wide=pair in wide_pairs, cfg_resets=not cfg_forced())
              for pair in range(pairs)]
    return models


async def configure_cfr(bench, models, channel, thresholds, windows, pulses=(None, None)):
    """CFR settings of one channel over the registers, or over the stand-in for both lanes of a wide
    pair, since the forced settings bypass the registers that copy channel 2k onto 2k+1."""
    await bench.configure_cfr(channel, thresholds, windows, pulses)
    model = models[channel // LANES]
    if cfg_forced() and model.wide and channel % LANES == 0:
        await bench.configure_cfr(channel + 1, thresholds, windows, (None, None))
    model.configure(channel, thresholds, windows, pulses)


def check_pairs(models, stim, rec, log, flushes=None, label=""):
    """Both lanes of every pair against its model; returns the number of differing cycles."""
    failures = 0
    flushes = flushes or {}
    for model in models:
        results = model.run(stim, flushes.get(model.pair, ()))
        model.last = results
        for lane, channel in enumerate(pair_lanes(model.pair)):
            failures += len(compare(results[lane], rec, channel, log, label=label, stim=None))
    return failures


def shift_hits(stim, rec, channel, lo, hi, since=0, until=None):
    """Shifts at which the output valid pattern equals the accepted input pattern."""
    until = stim.cycles if until is None else until
    accepted = (stim.valid[since:until, channel] & rec.tready[since:until, channel]).astype(bool)
    seen = rec.valid[:, channel].astype(bool)
    hits = []
    for shift in range(lo, hi + 1):
        count = min(len(accepted), len(seen) - since - shift)
        if np.array_equal(accepted[:count], seen[since + shift:since + shift + count]):
            hits.append(shift)
    return hits


def read_delays(build, wide):
    if wide:
        return lut_read_offset_wide(), poly_read_offset_wide()
    return LUT_READ_DELAY, poly_read_offset(build)


def segment_of(model, cycle):
    for segment in model.last_segments:
        if segment.start <= cycle < segment.end:
            return segment
    return None


def bank_read_check(models, rec, log, stim):
    """Bank read by every valid sample of every lane, from the lane's select monitors and its own tag."""
    failures = 0
    n = stim.cycles
    for model in models:
        for lane, channel in enumerate(pair_lanes(model.pair)):
            result = model.last[lane]
            tags = {cycle: (lut, poly) for cycle, lut, poly in result.swaps}
            for which, (name, banks, active) in enumerate((
                    ("gain table", result.entry_lut_bank, rec.lut_active),
                    ("polynomial", result.entry_poly_bank, rec.poly_active))):
                wrong = []
                for e in np.nonzero(banks >= 0)[0]:
                    segment = segment_of(model, int(e))
                    delay = read_delays(model.build, segment.wide)[which]
                    if e + delay >= n:
                        continue
                    seen = int(active[e + delay, channel]) ^ tags.get(int(e), (0, 0))[which]
                    if seen != banks[e]:
                        wrong.append(int(e))
                if wrong:
                    failures += 1
                    log.error("ch%d %s: %d samples read another bank than the model, first presented in "
                              "cycle %d", channel, name, len(wrong), wrong[0])
    return failures


def swap_monitor_check(models, rec, log, stim):
    """tag_issued and the swapped pulses of every lane follow the lane's own tags."""
    failures = 0
    for model in models:
        for lane, channel in enumerate(pair_lanes(model.pair)):
            want = {"tag_issued": set(), "lut_swapped": set(), "poly_swapped": set()}
            for cycle, lut, poly in model.last[lane].swaps:
                segment = segment_of(model, cycle)
                lut_read, poly_read = read_delays(model.build, segment.wide)
                for name, flag, delay in (("tag_issued", 1, 1), ("lut_swapped", lut, lut_read + 1),
                                          ("poly_swapped", poly, poly_read + 1)):
                    if flag and (segment.end >= stim.cycles or cycle + delay < segment.end):
                        want[name].add(cycle + delay)
            n = len(rec.tag_issued)
            for name, cycles in want.items():
                seen = set(np.nonzero(getattr(rec, name)[:, channel])[0].tolist())
                cycles = {int(c) for c in cycles if c < n}
                if seen != cycles:
                    failures += 1
                    log.error("ch%d %s: expected in cycles %s, seen in %s", channel, name, sorted(cycles),
                              sorted(seen))
    return failures


def latency_check(models, stim, rec, log, since=0, until=None):
    """Every lane keeps the latency of its mode; returns the lanes that do not."""
    wrong = []
    for model in models:
        latency = model.latency_wide if model.wide else model.build.latency
        for channel in pair_lanes(model.pair):
            if not stim.valid[since:until, channel].any():
                continue
            hits = shift_hits(stim, rec, channel, latency - 40, latency + 40, since, until)
            log.info("ch%d: valid pattern matches at shift %s (%s, %d expected)", channel, hits,
                     "wide" if model.wide else "narrow", latency)
            if hits != [latency]:
                wrong.append(channel)
    return wrong


# FIRMWARE BESIDE THE STIMULUS
class Firmware:
    """APB access from a task that runs beside a stimulus, with the stimulus cycle counted."""

    def __init__(self, bench: SampleBench):
        self.bench = bench
        self.dut = bench.dut
        self.apb = bench.apb()
        self.cycle = 0
        self.next_tag = 1
        self._counter = None

    def start_counting(self):
        """Call in the same step as the run that starts, so that cycle counts its cycles."""

        async def count():
            self.cycle = -1
            while True:
                await FallingEdge(self.dut.clk)
                self.cycle += 1

        self._counter = cocotb.start_soon(count())

    def stop_counting(self):
        if self._counter is not None:
            self._counter.cancel()
            self._counter = None

    async def until(self, cycle):
        while self.cycle < cycle:
            await FallingEdge(self.dut.clk)

    async def read(self, addr, error=False):
        return int.from_bytes(await self.apb.read(addr, error_expected=error), "little")

    async def write(self, addr, data, error=False):
        await self.apb.write(addr, data & 0xFFFFFFFF, error_expected=error)

    async def read_reg(self, name, channel=None):
        return await self.read(reg_addr(name, channel))

    async def write_reg(self, name, data, channel=None, error=False):
        await self.write(reg_addr(name, channel), data, error)

    async def write_traced(self, addr, data, error=False):
        """A write, and the cycle A that ends its access phase."""
        watch = cocotb.start_soon(self._access(addr))
        await self.write(addr, data, error)
        return await watch

    async def _access(self, addr):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if (int(dut.psel.value) and int(dut.penable.value) and int(dut.pready.value)
                    and int(dut.pwrite.value) and int(dut.paddr.value) == addr):
                return self.cycle

    async def push(self, cmd, error=False):
        if cmd.tag == 0:
            cmd.tag = self.next_tag
            self.next_tag = self.next_tag % 255 + 1
        word0, word1 = cmd.words()
        await self.write_reg("CMD_WORD0", word0)
        await self.write_reg("CMD_WORD1", word1, error=error)
        return cmd

    async def collect(self, count, limit=20000, poll=16):
        records = []
        waited = 0
        while len(records) < count:
            record = control.Record.from_word(await self.read_reg("COMPLETION"))
            if record is not None:
                records.append(record)
                continue
            if waited > limit:
                raise AssertionError(f"{len(records)} of {count} records within {limit} cycles")
            await self.idle(poll)
            waited += poll + 4
        return records

    async def run(self, cmd, limit=20000):
        await self.push(cmd)
        record = (await self.collect(1, limit))[0]
        assert record.tag == cmd.tag, f"record {record} for {cmd}"
        return record

    async def idle(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)


def reg_addr(name, channel=None):
    if name == "WIDE_MODE":
        return REG_WIDE_MODE
    return control.GLOBAL[name].offset if channel is None else control.chan_addr(channel, name)


async def real_units(bench):
    """Commands, arms and table writes from the design's own sequencer and solver."""
    bench.dut.tb_standin.value = 0
    for _ in range(3):
        await FallingEdge(bench.dut.clk)


async def set_wide(bench, mask, error=False):
    await bench.apb().write(REG_WIDE_MODE, mask, error_expected=error)
    for _ in range(4):
        await FallingEdge(bench.dut.clk)


async def read_wide(bench):
    return int.from_bytes(await bench.apb().read(REG_WIDE_MODE), "little")


def wide_latency(build):
    return lat_total_wide(build.cross_terms)


def tag_delays(build, wide):
    """tag_issued, lut_swapped and poly_swapped after the cycle of a lane's tag."""
    lut_read, poly_read = read_delays(build, wide)
    return LAT_INGRESS, lut_read + 1, poly_read + 1

