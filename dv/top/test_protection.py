import copy

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from model import control
from model.build import LAT_TOTAL, STAGE_LUT, STAGE_POLY
from model.control import ControlModel, Op, Status
from model.ingress import AT_SAMPLE
from model.mpoly import PolyStage
from model.prot import GAIN_LEAD, POWER_DELAY, PowerLimit, gate, meter, power, scale
from tb_sample import (
    TAIL,
    Stimulus,
    cfg_forced,
    check_channels,
    compare,
    configure_cfr,
    counters,
    index_at,
    poly_words,
    prepared,
)
from tb_stimulus import gaussian_iq, quantize_gain, random_iq, sinc_pulse

SEED = 5150
LIMIT_POWER = 25_000_000  # every point below has exactly this power
LIMIT_POINTS = [(3000, 4000), (4000, -3000), (-3000, -4000), (-4000, 3000), (5000, 0), (0, -5000),
                (1400, 4800), (-4800, 1400), (1400, -4800), (4800, -1400)]
ONE_ABOVE = (1924, 4615)  # power LIMIT_POWER + 1


def plim_config(block_log2=0, enable=False, meter_log2=0):
    return (block_log2 & 0xF) | int(enable) << 8 | (meter_log2 & 0xF) << 12


# FIRMWARE OVER APB
class Firmware:
    """Register and command access from a coroutine that runs beside the stimulus."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.apb = bench.apb()
        self.cycle = 0
        self.next_tag = 1
        self.counter = None

    def start_counting(self):
        """Cycle index of the stimulus that starts in the same simulation step."""

        async def count():
            self.cycle = -1
            while True:
                await FallingEdge(self.dut.clk)
                self.cycle += 1

        self.counter = cocotb.start_soon(count())

    def stop_counting(self):
        if self.counter is not None:
            self.counter.cancel()
            self.counter = None

    async def until(self, cycle):
        while self.cycle < cycle:
            await FallingEdge(self.dut.clk)

    async def read(self, addr):
        return int.from_bytes(await self.apb.read(addr), "little")

    async def write(self, addr, data):
        await self.apb.write(addr, data & 0xFFFFFFFF)

    async def read_reg(self, name, channel=None):
        addr = control.GLOBAL[name].offset if channel is None else control.chan_addr(channel, name)
        return await self.read(addr)

    async def write_reg(self, name, data, channel=None):
        addr = control.GLOBAL[name].offset if channel is None else control.chan_addr(channel, name)
        await self.write(addr, data)

    async def push(self, cmd):
        cmd.tag = self.next_tag
        self.next_tag = self.next_tag % 255 + 1
        word0, word1 = cmd.words()
        await self.write_reg("CMD_WORD0", word0)
        await self.write_reg("CMD_WORD1", word1)
        return cmd

    async def collect(self, count, limit=20000):
        records = []
        start = self.cycle
        while len(records) < count:
            record = control.Record.from_word(await self.read_reg("COMPLETION"))
            if record is not None:
                records.append(record)
            elif self.cycle - start > limit:
                raise AssertionError(f"{len(records)} of {count} records within {limit} cycles")
        return records

    async def run(self, cmd):
        await self.push(cmd)
        record = (await self.collect(1))[0]
        assert record.tag == cmd.tag, f"record {record} for {cmd}"
        return record


async def real_units(bench):
    """Sequencer and solver from the design, not from the stand-ins."""
    bench.dut.tb_standin.value = 0
    for _ in range(3):
        await FallingEdge(bench.dut.clk)


def limited_output(base, level_of, n):
    """tx_out of a channel whose gated output base is scaled by the gain level of its cycle."""
    expected = copy.deepcopy(base)
    cycles = np.arange(n)
    level = level_of[np.clip(cycles - GAIN_LEAD, 0, n - 1)]
    expected.i = scale(base.i, level)
    expected.q = scale(base.q, level)
    return expected


def limiter_powers(base, n):
    """Power that reaches the limiter in every cycle, from tx_out at full gain."""
    out = power(base.i, base.q, base.valid)
    powers = np.zeros(n, dtype=np.int64)
    powers[POWER_DELAY:] = out[: n - POWER_DELAY]
    return powers


def fit_limiter(dut, base, rec, channel, limiter, clear_range, n, label):
    """Clear cycles (on the limiter axis) for which the model gives the record exactly.

    The cycle in which a CLEAR command reaches the limiter is not visible at the ports, so every
    candidate in the range is tried; without a range the run has no clear.
    """
    powers = limiter_powers(base, n)
    hits = []
    best = None
    for clear in clear_range or [None]:
        trip, level = limiter.run(powers, [] if clear is None else [clear])
        expected = limited_output(base, level, n)
        bad = compare(expected, rec, channel, _Quiet(), limit=0)
        if not bad:
            hits.append((clear, trip, level, expected))
        if best is None or len(bad) < best[0]:
            best = (len(bad), clear, expected)
    if not hits:
        dut._log.error("%s: no clear cycle fits, closest %s with %d mismatches", label, best[1], best[0])
        compare(best[2], rec, channel, dut._log, label=label + " ")
    return hits


def check_others(models, stim, rec, log, limited):
    """Model of every channel; the limited one is only predicted, for the limiter to scale."""
    failures = 0
    for channel, model in enumerate(models):
        expected = model.run(stim, channel)
        if channel == limited:
            model.limited = expected
        else:
            failures += len(compare(expected, rec, channel, log, stim=stim))
    return failures


def ramp_length(stim, rec, channel, first, last):
    """Samples from the first output that differs from its input to the first of a run of zeros."""
    cycles = np.arange(first, last)
    same = (rec.i[cycles, channel] == stim.i[cycles - LAT_TOTAL, channel]) & (
        rec.q[cycles, channel] == stim.q[cycles - LAT_TOTAL, channel])
    zero = (rec.i[cycles, channel] == 0) & (rec.q[cycles, channel] == 0)
    if same.all():
        return None
    reduced = int(np.argmin(same))
    for k in range(reduced, len(cycles) - 32):
        if zero[k:k + 32].all():
            return k - reduced + 1
    return None


class _Quiet:
    def error(self, *args):
        pass


def steady_points(rng, count):
    index = rng.integers(0, len(LIMIT_POINTS), count)
    points = np.array(LIMIT_POINTS, dtype=np.int64)[index]
    return points[:, 0], points[:, 1]


def quiet_background(rng, stim, skip, rms=300):
    for channel in range(stim.channels):
        if channel == skip:
            continue
        stim.valid[: stim.cycles - TAIL, channel] = (rng.random(stim.cycles - TAIL) > 0.1).astype(np.int64)
        stim.i[:, channel], stim.q[:, channel] = gaussian_iq(rng, stim.cycles, rms)


# POWER LIMIT
@cocotb.test(skip=cfg_forced())
async def power_limit_trip_and_clear(dut):
    """A signal exactly at the limit never trips; one LSB^2 more trips, ramps to zero, faults, and
    CLEAR brings the gain back."""
    bench, models = await prepared(dut)
    await real_units(bench)
    fw = Firmware(bench)
    rng = np.random.default_rng(SEED)
    ch = 1 % bench.channels
    model = ControlModel(bench.channels)
    await fw.write_reg("IRQ_ENABLE", 1 << control.IRQ_FAULT)
    await fw.write_reg("PLIM_THRESHOLD", LIMIT_POWER, ch)
    await fw.write_reg("PLIM_CONFIG", plim_config(0, True), ch)

    n = 5200
    burst = 1500
    stim = Stimulus(n, bench.channels)
    quiet_background(rng, stim, ch)
    stim.valid[: n - TAIL, ch] = 1
    stim.i[:, ch], stim.q[:, ch] = steady_points(rng, n)
    stim.i[burst, ch], stim.q[burst, ch] = ONE_ABOVE
    trip_out = burst + LAT_TOTAL  # the sample that trips, on tx_out

    seen = {}

    async def firmware():
        await fw.until(trip_out - 40)
        seen["before"] = await fw.read_reg("STATUS", ch)
        seen["irq_before"] = int(dut.irq.value)
        await fw.until(trip_out + 60)
        seen["after"] = await fw.read_reg("STATUS", ch)
        seen["irq_status"] = await fw.read_reg("IRQ_STATUS")
        seen["irq"] = int(dut.irq.value)
        seen["status_cmd"] = await fw.run(control.status(ch))
        seen["snap"] = await fw.read_reg("SNAP_STATUS", ch)
        jobs = [control.capture(ch, 256), control.align(ch, 8), control.solve(ch), control.lms(ch),
                control.commit(ch), control.verify(ch)]
        for cmd in jobs:
            await fw.push(cmd)
        seen["jobs"] = (jobs, await fw.collect(len(jobs)))
        # disabling the limiter alone keeps the gain at zero
        await fw.write_reg("PLIM_CONFIG", plim_config(0, False), ch)
        await fw.until(trip_out + 1400)
        seen["clear_pushed"] = fw.cycle
        seen["clear"] = await fw.run(control.clear(ch))
        seen["clear_popped"] = fw.cycle
        seen["cleared"] = await fw.read_reg("STATUS", ch)
        seen["irq_kept"] = await fw.read_reg("IRQ_STATUS")
        await fw.write_reg("IRQ_STATUS", 1 << control.IRQ_FAULT)
        seen["irq_cleared"] = (await fw.read_reg("IRQ_STATUS"), int(dut.irq.value))

    fw.start_counting()
    helper = cocotb.start_soon(firmware())
    rec = await bench.run(stim)
    await helper
    fw.stop_counting()

    errors = []
    if check_others(models, stim, rec, dut._log, ch):
        errors.append("unlimited channels differ from the model")

    # Output of the limited channel, with the clear fitted to the record
    base = models[ch].limited
    limiter = PowerLimit(LIMIT_POWER, 0)
    first = seen["clear_pushed"]
    last = seen["clear_popped"] + 20
    hits = fit_limiter(dut, base, rec, ch, limiter, range(first, last), n, f"ch{ch} limit")
    if not hits:
        errors.append("tx_out of the limited channel differs from the model for every clear cycle")
    else:
        clear, trip, level, expected = hits[0]
        rise = int(np.argmax(trip))
        dut._log.info("ch%d: trip from limiter cycle %d, clear acts in %s (%d fit)", ch, rise,
                      [h[0] for h in hits], len(hits))
        if rise != trip_out + POWER_DELAY + 5:
            errors.append(f"model trip in cycle {rise}")
        ramp = ramp_length(stim, rec, ch, trip_out + 1, clear)
        dut._log.info("ch%d: output zero %s samples after the first reduced one", ch, ramp)
        if ramp is None or ramp > 16:
            errors.append(f"output not zero within 16 samples of the trip ({ramp})")

    # Status, snapshot, interrupt and commands in FAULT
    before = control.decode_status(seen["before"])
    after = control.decode_status(seen["after"])
    if before["state"] != control.State.IDLE or before["fault"] or seen["irq_before"]:
        errors.append(f"tripped at the limit: STATUS {before}, irq {seen['irq_before']}")
    if after["state"] != control.State.FAULT or not after["fault"]:
        errors.append(f"STATUS after the trip {after}")
    if not seen["irq_status"] >> control.IRQ_FAULT & 1 or seen["irq"] != 1:
        errors.append(f"IRQ_STATUS {seen['irq_status']:#x} irq {seen['irq']} after the trip")
    model.trip(ch)
    if seen["status_cmd"].status != model.execute(control.status(ch)):
        errors.append(f"STATUS command {seen['status_cmd']}")
    snap = control.decode_status(seen["snap"])
    if snap["state"] != control.State.FAULT or not snap["fault"]:
        errors.append(f"SNAP_STATUS {snap}")
    jobs, records = seen["jobs"]
    for cmd, record in zip(jobs, records):
        want = model.execute(cmd)
        if (record.tag, record.status) != (cmd.tag, want):
            errors.append(f"{Op(cmd.op).name} in FAULT: {record}, expected {Status(want).name}")
    if seen["clear"].status != model.execute(control.clear(ch)):
        errors.append(f"CLEAR {seen['clear']}")
    cleared = control.decode_status(seen["cleared"])
    if cleared["state"] != control.State.IDLE or cleared["fault"]:
        errors.append(f"STATUS after CLEAR {cleared}")
    if not seen["irq_kept"] >> control.IRQ_FAULT & 1:
        errors.append("CLEAR cleared IRQ_STATUS")
    irq_status, irq = seen["irq_cleared"]
    if irq_status >> control.IRQ_FAULT & 1 or irq:
        errors.append(f"IRQ_STATUS {irq_status:#x} and irq {irq} after the W1C of the FAULT bit")
    assert not errors, "; ".join(errors)


@cocotb.test(skip=cfg_forced())
async def power_limit_block_size(dut):
    """Blocks of 8 samples on a noisy signal: the window mean above T trips at a block end."""
    bench, models = await prepared(dut)
    await real_units(bench)
    fw = Firmware(bench)
    rng = np.random.default_rng(SEED + 1)
    ch = 2 % bench.channels
    block_log2 = 3
    rms = 5000.0
    threshold = int(rms * rms * 1.3)
    await fw.write_reg("PLIM_THRESHOLD", threshold, ch)
    await fw.write_reg("PLIM_CONFIG", plim_config(block_log2, False), ch)
    assert (await fw.run(control.clear(ch))).status == Status.OK
    await fw.write_reg("PLIM_CONFIG", plim_config(block_log2, True), ch)

    n = 3000
    stim = Stimulus(n, bench.channels)
    quiet_background(rng, stim, ch)
    stim.valid[: n - TAIL, ch] = (rng.random(n - TAIL) > 0.05).astype(np.int64)
    stim.i[:, ch], stim.q[:, ch] = gaussian_iq(rng, n, rms)
    stim.tdd[600:640, ch] = 0
    stim.i[1500:1700, ch], stim.q[1500:1700, ch] = gaussian_iq(rng, 200, 2.0 * rms)
    rec = await bench.run(stim)

    errors = []
    if check_others(models, stim, rec, dut._log, ch):
        errors.append("unlimited channels differ from the model")
    base = models[ch].limited
    powers = limiter_powers(base, n)
    fits = []
    trips = set()
    for origin in range(1 << block_log2):
        limiter = PowerLimit(threshold, block_log2, origin=origin)
        trip, level = limiter.run(powers)
        trips.add(bool(trip.any()))
        if not compare(limited_output(base, level, n), rec, ch, _Quiet(), limit=0):
            fits.append((origin, int(np.argmax(trip))))
    dut._log.info("ch%d: block origins that fit %s", ch, fits)
    if trips != {True}:
        errors.append("the stimulus does not trip for every block phase")
    if len(fits) == 0:
        errors.append("tx_out differs from the model for every block phase")
        limiter = PowerLimit(threshold, block_log2)
        compare(limited_output(base, limiter.run(powers)[1], n), rec, ch, dut._log, label="origin 0 ")
    live = control.decode_status(await fw.read_reg("STATUS", ch))
    if live["state"] != control.State.FAULT:
        errors.append(f"STATUS after the trip {live}")
    assert not errors, "; ".join(errors)


# SATURATION COUNT
def clipping_tables(build):
    """A gain table and a polynomial well above unity, so loud samples clip in either or both."""
    r = np.linspace(0.0, 1.0, build.lut_nodes)
    lut = [quantize_gain(1.6 - 0.2 * r + 0.3j * r)]
    r = np.linspace(0.0, 1.0, 64)
    poly = [quantize_gain(1.3 + 0.1j - 0.1 * r)]
    for tap in range(1, build.memory_depth):
        poly.append(quantize_gain((0.15 - 0.1j) / tap * (1 - 0.5 * r)))
    return lut, poly


@cocotb.test()
async def saturation_count(dut):
    """SAT_COUNT counts valid clipped samples once, also with TDD off, and CLEAR zeroes it."""
    bench, models = await prepared(dut)
    fw = Firmware(bench)
    rng = np.random.default_rng(SEED + 2)
    build = bench.build
    lut, poly = clipping_tables(build)

    n = 4000
    stim = Stimulus(n, bench.channels)
    cycle = 2
    for channel in range(bench.channels):
        cycle = stim.table(cycle, channel, STAGE_LUT, lut)
        cycle = stim.table(cycle, channel, STAGE_POLY, poly)
    for channel in range(bench.channels):
        stim.valid[: n - TAIL, channel] = (rng.random(n - TAIL) > 0.15).astype(np.int64)
        stim.arm(cycle + 2, channel, AT_SAMPLE, lut=True, poly=True,
                 sample=index_at(stim, channel, cycle + 3) + 5 + 7 * channel)
        stim.i[:, channel], stim.q[:, channel] = gaussian_iq(rng, n, 9000 + 2000 * channel)
        loud = cycle + 200 + int(rng.integers(0, 400))
        stim.i[loud:loud + 60, channel], stim.q[loud:loud + 60, channel] = random_iq(rng, 60)
        stim.tdd[loud + 20:loud + 30, channel] = 0
    rec = await bench.run(stim)

    errors = []
    if check_channels(models, stim, rec, dut._log):
        errors.append("outputs differ from the model")
    registers = [await fw.read_reg("SAT_COUNT", c) for c in range(bench.channels)]
    ports, _ = counters(dut, bench.channels)
    for channel, model in enumerate(models):
        dut._log.info("ch%d: SAT_COUNT %d, model %d", channel, registers[channel], model.last.saturated)
        if model.last.saturated == 0:
            errors.append(f"ch{channel}: the stimulus clips nothing")
        if registers[channel] != model.last.saturated or ports[channel] != model.last.saturated:
            errors.append(f"ch{channel}: SAT_COUNT {registers[channel]}, model {model.last.saturated}")

    await real_units(bench)
    ch = 3 % bench.channels
    fw.start_counting()
    assert (await fw.run(control.clear(ch))).status == Status.OK
    fw.stop_counting()
    for channel in range(bench.channels):
        value = await fw.read_reg("SAT_COUNT", channel)
        want = 0 if channel == ch else models[channel].last.saturated
        if value != want:
            errors.append(f"ch{channel}: SAT_COUNT {value} after CLEAR of ch{ch}, expected {want}")
    assert not errors, "; ".join(errors)


# METERS
@cocotb.test(skip=cfg_forced())
async def meters(dut):
    """METER_IN and METER_OUT over 2^(p+8) samples, with gaps, TDD off and polynomial tails.

    Every stimulus repeats a pattern of exactly one window, so the value of a window does not
    depend on where the windows start.
    """
    bench, models = await prepared(dut)
    fw = Firmware(bench)
    rng = np.random.default_rng(SEED + 3)
    build = bench.build
    r = np.linspace(0.0, 1.0, 64)
    poly = [quantize_gain(0.9 + 0.1j * r)]
    for tap in range(1, build.memory_depth):
        poly.append(quantize_gain(np.full(64, (0.3 - 0.2j) / tap)))

    errors = []
    first = True
    for meter_log2 in (2, 0, 1):
        window = 1 << (meter_log2 + 8)
        for channel in range(bench.channels):
            await fw.write_reg("PLIM_CONFIG", plim_config(0, False, meter_log2), channel)
        repeats = 5
        lead = 2 + bench.channels * poly_words(build) + 16 if first else 0
        n = lead + repeats * window + TAIL
        stim = Stimulus(n, bench.channels)
        if first:
            cycle = 2
            for channel in range(bench.channels):
                cycle = stim.table(cycle, channel, STAGE_POLY, poly)
                stim.arm(cycle + 1, channel, AT_SAMPLE, lut=False, poly=True,
                         sample=index_at(stim, channel, cycle + 2) + 1)
        for channel in range(bench.channels):
            valid = (rng.random(window) > 0.1 + 0.1 * channel).astype(np.int64)
            tdd = np.ones(window, dtype=np.int64)
            off = int(rng.integers(0, window - 40))
            tdd[off:off + 30] = 0
            i, q = gaussian_iq(rng, window, 3000 + 1500 * channel)
            body = slice(lead, lead + repeats * window)
            stim.valid[body, channel] = np.tile(valid, repeats)
            stim.tdd[body, channel] = np.tile(tdd, repeats)
            stim.i[body, channel] = np.tile(i, repeats)
            stim.q[body, channel] = np.tile(q, repeats)
        # read in the last repeat, when the window latched last lies in the steady part
        read_at = lead + (repeats - 1) * window + LAT_TOTAL + 8
        readings = {}

        async def firmware():
            await fw.until(read_at)
            for channel in range(bench.channels):
                readings[channel] = (await fw.read_reg("METER_IN", channel),
                                     await fw.read_reg("METER_OUT", channel))

        fw.start_counting()
        helper = cocotb.start_soon(firmware())
        rec = await bench.run(stim)
        await helper
        fw.stop_counting()
        if check_channels(models, stim, rec, dut._log):
            errors.append(f"p={meter_log2}: outputs differ from the model")

        for channel, model in enumerate(models):
            e = model.last
            period = slice(lead + (repeats - 2) * window, lead + (repeats - 1) * window)
            # METER_IN reads the channel input: accepted samples, gaps and TDD-off samples as they enter
            power_in = power(stim.i[period, channel], stim.q[period, channel], stim.valid[period, channel])
            out_i, out_q = gate(e.prot_i[period], e.prot_q[period], e.prot_valid[period], e.prot_tdd[period])
            power_out = power(out_i, out_q)
            want = (meter(power_in, meter_log2), meter(power_out, meter_log2))
            dut._log.info("ch%d p=%d: METER_IN %d METER_OUT %d, model %d %d", channel, meter_log2,
                          *readings[channel], *want)
            if readings[channel] != want:
                tails = meter(power(*tail_output(stim, channel, period, poly, build.memory_depth)), meter_log2)
                ahead = meter(power(stim.i[period, channel], stim.q[period, channel], stim.valid[period, channel]),
                              meter_log2)
                dut._log.error("ch%d p=%d: METER_IN with the polynomial tails of gaps counted would be %d, "
                               "at the channel input %d", channel, meter_log2, tails, ahead)
                errors.append(f"ch{channel} p={meter_log2}: meters {readings[channel]}, model {want}")
            if first and want[0] == want[1]:
                errors.append(f"ch{channel}: the stimulus does not separate the meters")
        first = False
    assert not errors, "; ".join(errors)


def tail_output(stim, channel, period, poly, depth):
    """Polynomial output of every cycle of a period, gaps included, with the gain table at identity.

    Gaps leave the polynomial stage with the tail of the samples before them; this is what the
    meter would see if it counted gaps by their power.
    """
    cycles = np.arange(period.start - depth, period.stop)
    valid = stim.valid[cycles, channel].astype(bool)
    v_i = np.where(valid, stim.i[cycles, channel], 0)
    v_q = np.where(valid, stim.q[cycles, channel], 0)
    stage = PolyStage(depth)
    swap = np.zeros(len(cycles), dtype=np.int64)
    swap[0] = 1
    u_i, u_q, _, _ = stage.run(v_i, v_q, np.ones(len(cycles)), swap, [(0, "write", poly)])
    return u_i[depth:], u_q[depth:]


# SKIPPED PEAKS
@cocotb.test()
async def cfr_skipped_register(dut):
    """CFR_SKIPPED over APB equals the model for clusters of more peaks than generators."""
    bench, models = await prepared(dut)
    fw = Firmware(bench)
    rng = np.random.default_rng(SEED + 4)
    pulse = sinc_pulse(0.1)
    for channel in range(bench.channels):
        await configure_cfr(bench, models, channel, (14000 + 500 * channel, 15000), (3, 2), (pulse, pulse))

    n = 2600
    stim = Stimulus(n, bench.channels)
    for channel in range(bench.channels):
        stim.valid[: n - TAIL, channel] = 1
        stim.i[:, channel], stim.q[:, channel] = gaussian_iq(rng, n, 1500)
        clusters = [(150, 8, 6), (500, 5, 9), (900, 63, 5), (1300, 12, 7 + channel), (1800, 4, 8)]
        for start, spacing, count in clusters:
            for k in range(count):
                cycle = start + k * spacing
                amplitude = rng.uniform(20000, 30000)
                phase = rng.uniform(0, 2 * np.pi)
                stim.i[cycle, channel] = int(round(amplitude * np.cos(phase)))
                stim.q[cycle, channel] = int(round(amplitude * np.sin(phase)))
    rec = await bench.run(stim)

    errors = []
    if check_channels(models, stim, rec, dut._log):
        errors.append("outputs differ from the model")
    for channel, model in enumerate(models):
        value = await fw.read_reg("CFR_SKIPPED", channel)
        dut._log.info("ch%d: CFR_SKIPPED %d, model %d", channel, value, model.last.skipped)
        if model.last.skipped == 0:
            errors.append(f"ch{channel}: no peak skipped")
        if value != model.last.skipped:
            errors.append(f"ch{channel}: CFR_SKIPPED {value}, model {model.last.skipped}")
    assert not errors, "; ".join(errors)
