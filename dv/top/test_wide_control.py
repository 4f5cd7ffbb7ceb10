import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from model import control
from model.control import Status
from model.wide import LANES
from tb_sample import TAIL, SampleBench, Stimulus, cfg_forced
from tb_stimulus import gaussian_iq, sinc_pulse
from tb_wide import (BUILD_WIDE_BIT, REG_WIDE_MODE, Firmware, check_pairs, configure_cfr, drive_pair, pair_models,
                     pairs_built, read_wide, real_units, set_wide, tag_delays)

SEED = 9091
WAIT_TIMEOUT = 2500

# Writable registers of a channel, with a value that differs from reset and one to try while paired
HELD_WRITES = {
    "LOOP_DELAY": (0x0123, 0x0456),
    "SETTLE": (0x0077, 0x0099),
    "CFR_THRESHOLD": (0x70007000, 0x60006000),
    "CFR_WINDOW": (0x0302, 0x0505),
    "PULSE_ADDR": (0x0105, 0x0007),
    "PLIM_THRESHOLD": (0x00012345, 0x00054321),
    "PLIM_CONFIG": (0x0102, 0x0304),
}
ZERO_WHILE_PAIRED = ("STATUS", "EP", "SNAP_STATUS", "SNAP_EP", "METER_IN", "METER_OUT", "SAT_COUNT", "CFR_SKIPPED")


async def control_bench(dut):
    bench = SampleBench(dut)
    await bench.start()
    await bench.release_reset()
    pairs = pairs_built(dut, bench.channels)
    assert pairs, "the build has no pair of channels in wide mode"
    await real_units(bench)
    return bench, pairs


def pair_traffic(rng, stim, pair, rms, gaps=0.1, tdd=None):
    beats = stim.cycles - TAIL
    valid = (rng.random(beats) > gaps).astype(np.int64)
    i, q = gaussian_iq(rng, LANES * beats, rms)
    drive_pair(stim, pair, valid, i, q, tdd)


# REGISTER AND BUILD
@cocotb.test()
async def wide_mode_register(dut):
    """BUILD[24] shows the build's wide mode, WIDE_MODE keeps one bit per built pair and a reset clears it."""
    bench, pairs = await control_bench(dut)
    fw = Firmware(bench)
    build_word = await fw.read_reg("BUILD")
    expected = control.RegisterFile(bench.channels, bench.build.poly_order, bench.build.memory_depth,
                                    bench.build.lut_nodes, bench.build.cross_terms).build
    dut._log.info("BUILD %#x, release fields %#x", build_word, expected)
    assert build_word >> BUILD_WIDE_BIT & 1 == 1
    assert build_word & ~(1 << BUILD_WIDE_BIT) == expected & ~(1 << BUILD_WIDE_BIT)
    assert await read_wide(bench) == 0
    await fw.write(REG_WIDE_MODE, 0xFFFFFFFF)
    assert await read_wide(bench) == (1 << pairs) - 1
    await fw.write(REG_WIDE_MODE, 0)
    assert await read_wide(bench) == 0
    await fw.write(REG_WIDE_MODE, 1)
    await bench.release_reset(settle=8)
    assert await read_wide(bench) == 0, "WIDE_MODE kept across a reset"


# REFUSED WHILE BUSY
@cocotb.test(skip=cfg_forced())
async def wide_mode_refused_while_busy(dut):
    """A change of pair 0 while channel 1 runs a CAPTURE completes with PSLVERR and changes no bit, no
    state and no output; a write that changes nothing, or only an idle pair, is taken; the change is
    accepted once the CAPTURE has timed out."""
    bench, pairs = await control_bench(dut)
    fw = Firmware(bench)
    rng = np.random.default_rng(SEED)
    await fw.write_reg("WAIT_TIMEOUT", WAIT_TIMEOUT)
    models = pair_models(bench)

    n = 6500
    stim = Stimulus(n, bench.channels)
    tdd = np.ones(n - TAIL, dtype=np.int64)
    for pair in range(bench.channels // LANES):
        pair_traffic(rng, stim, pair, 7000 + 500 * pair, tdd=tdd)
    stim.tdd[:, 1] = 0  # channel 1 never sees its trigger
    seen = {}
    other = (1 << 1) if pairs > 1 else 0

    async def firmware():
        await fw.until(50)
        capture = await fw.push(control.capture(1, 64, trig_tdd=True))
        await fw.until(600)
        seen["before"] = [await fw.read_reg("STATUS", c) for c in range(LANES)]
        seen["refused"] = await fw.write_traced(REG_WIDE_MODE, 1 | other, error=True)
        seen["after_refused"] = await read_wide(bench)
        await fw.write(REG_WIDE_MODE, 0)
        seen["unchanged"] = await read_wide(bench)
        if other:
            seen["other"] = await fw.write_traced(REG_WIDE_MODE, other)
            seen["after_other"] = await read_wide(bench)
            await fw.write(REG_WIDE_MODE, 1 | other, error=True)
            seen["after_both"] = await read_wide(bench)
        seen["after"] = [await fw.read_reg("STATUS", c) for c in range(LANES)]
        seen["record"] = (capture, (await fw.collect(1, limit=WAIT_TIMEOUT + 2000))[0])
        await fw.idle(20)
        seen["accepted"] = await fw.write_traced(REG_WIDE_MODE, 1 | other)
        seen["final"] = await read_wide(bench)

    fw.start_counting()
    task = cocotb.start_soon(firmware())
    rec = await bench.run(stim)
    await task
    fw.stop_counting()

    dut._log.info("refused in cycle %d, pair 1 changed in cycle %s, pair 0 changed in cycle %d",
                  seen["refused"], seen.get("other"), seen["accepted"])
    flushes = {0: [(seen["accepted"] + 1, True)]}
    if other:
        flushes[1] = [(seen["other"] + 1, True)]
    mismatches = check_pairs(models, stim, rec, dut._log, flushes)
    capture, record = seen["record"]
    errors = []
    if seen["after_refused"] != 0 or seen["unchanged"] != 0:
        errors.append(f"WIDE_MODE {seen['after_refused']:#x} after the refused write, {seen['unchanged']:#x} "
                      "after writing zero")
    if other and (seen["after_other"] != other or seen["after_both"] != other):
        errors.append(f"WIDE_MODE {seen['after_other']:#x} after the change of pair 1 alone, "
                      f"{seen['after_both']:#x} after the refused change of both")
    if seen["before"] != seen["after"]:
        errors.append(f"STATUS of channels 0 and 1 changed from {seen['before']} to {seen['after']}")
    if (record.tag, record.status) != (capture.tag, Status.TIMEOUT):
        errors.append(f"CAPTURE record {record}, expected TIMEOUT")
    if seen["final"] != 1 | other:
        errors.append(f"WIDE_MODE {seen['final']:#x} after the accepted write")
    assert mismatches == 0
    assert not errors, "; ".join(errors)


# FLUSH UNDER TRAFFIC
@cocotb.test(skip=cfg_forced())
async def wide_mode_flush(dut):
    """Pair 0 goes wide and back to narrow under traffic with peaks and pulses in flight: samples up to
    cycle A+1 are dropped, the new stream is exact from its first sample with zero history, channel 0's
    settings govern the wide transmitter, and the other pairs are undisturbed."""
    bench, pairs = await control_bench(dut)
    fw = Firmware(bench)
    rng = np.random.default_rng(SEED + 1)
    models = pair_models(bench)
    await configure_cfr(bench, models, 0, (17000, 18500), (3, 2), (sinc_pulse(0.12), sinc_pulse(0.2)))
    await configure_cfr(bench, models, 1, (20000, 15000), (5, 1), (sinc_pulse(0.15), None))
    for channel in range(LANES, bench.channels):
        await configure_cfr(bench, models, channel, (18000, 19000), (4, 2), (sinc_pulse(0.1), None))

    n = 4200
    stim = Stimulus(n, bench.channels)
    for pair in range(bench.channels // LANES):
        pair_traffic(rng, stim, pair, 9000)
    seen = {}

    async def firmware():
        await fw.until(900)
        seen["wide"] = await fw.write_traced(REG_WIDE_MODE, 1)
        await fw.until(2400)
        seen["narrow"] = await fw.write_traced(REG_WIDE_MODE, 0)

    fw.start_counting()
    task = cocotb.start_soon(firmware())
    rec = await bench.run(stim)
    await task
    fw.stop_counting()

    wide, narrow = seen["wide"], seen["narrow"]
    dut._log.info("WIDE_MODE set in cycle %d and cleared in cycle %d", wide, narrow)
    mismatches = check_pairs(models, stim, rec, dut._log, {0: [(wide + 1, True), (narrow + 1, False)]})
    skipped = [segment for segment in models[0].last_segments]
    dut._log.info("pair 0 segments %s, skipped peaks %d", skipped, models[0].last[0].skipped)
    errors = []
    for access, latency in ((wide, models[0].latency_wide), (narrow, bench.build.latency)):
        first = access + 2
        dark = slice(access + 2, first + latency)
        if rec.valid[dark, :LANES].any() or rec.i[dark, :LANES].any() or rec.q[dark, :LANES].any():
            errors.append(f"outputs in cycles {dark.start} to {dark.stop - 1} are not invalid zero samples")
        if not rec.valid[first + latency:first + latency + 40, :LANES].any():
            errors.append(f"no output of the new stream from cycle {first + latency}")
    assert mismatches == 0
    assert not errors, "; ".join(errors)


@cocotb.test(skip=cfg_forced())
async def wide_mode_change_zero_history(dut):
    """The review case of a mode change under traffic: channel 1's last narrow sample is 0.9 and the first
    wide samples are 0.8, 0.1, 0.2, 0.1, 0.1 with threshold 0.5 and W = 4, while every generator of
    both lanes is busy. The wide stream starts from zero history and free generators, so 0.8 is a
    peak and leaves at the threshold."""
    bench, pairs = await control_bench(dut)
    fw = Firmware(bench)
    rng = np.random.default_rng(SEED + 4)
    models = pair_models(bench)
    threshold = 16384
    for channel in range(LANES):
        await configure_cfr(bench, models, channel, (threshold, 0x8000), (4, 4), (sinc_pulse(0.1), None))

    n = 1400
    start = 600
    access = start + 2  # the master starts its setup phase at the edge after the call
    stim = Stimulus(n, bench.channels)
    beats = n - TAIL
    i, q = gaussian_iq(rng, LANES * beats, 1500)
    scale = 32768

    def put(cycle, lane, amplitude):
        i[LANES * cycle + lane] = int(amplitude * scale)
        q[LANES * cycle + lane] = 0

    for cycle in range(access - 40, access - 4, 9):  # four peaks per lane in the last pulse span
        put(cycle, 0, 0.7)
        put(cycle, 1, 0.7)
    for cycle in range(access - 3, access + 1):
        put(cycle, 0, 0.05)
        put(cycle, 1, 0.05)
    put(access, 1, 0.9)
    put(access + 1, 0, 0.85)  # dropped with the flush
    put(access + 1, 1, 0.85)
    for k, amplitude in enumerate((0.8, 0.1, 0.2, 0.1, 0.1, 0.05)):
        put(access + 2 + k // 2, k % 2, amplitude)
    drive_pair(stim, 0, np.ones(beats, dtype=np.int64), i, q)
    seen = {}

    async def firmware():
        await fw.until(start)
        seen["access"] = await fw.write_traced(REG_WIDE_MODE, 1)

    fw.start_counting()
    task = cocotb.start_soon(firmware())
    rec = await bench.run(stim)
    await task
    fw.stop_counting()

    assert seen["access"] == access, f"access phase in cycle {seen['access']}, the stimulus was placed for {access}"
    mismatches = check_pairs(models, stim, rec, dut._log, {0: [(access + 1, True)]})
    out = access + 2 + models[0].latency_wide
    first = abs(complex(int(rec.i[out, 0]), int(rec.q[out, 0])))
    dut._log.info("first wide sample 0.8 leaves as %.1f (threshold %d), skipped %d in the model",
                  first, threshold, models[0].last[0].skipped)
    assert rec.valid[out, 0] == 1 and abs(first - threshold) <= 2, f"first wide sample leaves as {first:.1f}"
    assert mismatches == 0


# CHANNEL 2K+1 WHILE PAIRED
@cocotb.test(skip=cfg_forced())
async def wide_odd_channel_refusals(dut):
    """While pair 0 is wide, commands to channel 1 complete with BAD_CHANNEL, its register and PAIRING
    writes with PSLVERR and no change, and its status, meters and counters read zero under traffic."""
    bench, pairs = await control_bench(dut)
    fw = Firmware(bench)
    rng = np.random.default_rng(SEED + 2)
    build = bench.build
    held = {}
    for name, (value, _) in HELD_WRITES.items():
        await fw.write_reg(name, value, 1)
        held[name] = await fw.read_reg(name, 1)
    if build.cross_terms:
        await fw.write(control.pairing_addr(1), 0x13)
        held["PAIRING"] = await fw.read(control.pairing_addr(1))
    await set_wide(bench, 1)

    errors = []
    for name, (_, attempt) in HELD_WRITES.items():
        await fw.write_reg(name, attempt, 1, error=True)
        value = await fw.read_reg(name, 1)
        if value != held[name]:
            errors.append(f"{name} of channel 1 reads {value:#x} after a refused write, held {held[name]:#x}")
    await fw.write_reg("PULSE_DATA", 0x12345678, 1, error=True)
    if build.cross_terms:
        await fw.write(control.pairing_addr(1), 0x25, error=True)
        value = await fw.read(control.pairing_addr(1))
        if value != held["PAIRING"]:
            errors.append(f"PAIRING of channel 1 reads {value:#x}, held {held['PAIRING']:#x}")

    fw.start_counting()
    for cmd in (control.status(1), control.clear(1), control.capture(1, 64), control.commit(1),
                control.align(1, 8), control.solve(1)):
        record = await fw.run(cmd)
        if (record.status, record.channel) != (Status.BAD_CHANNEL, 1):
            errors.append(f"{control.Op(cmd.op).name} ch1: {record}, expected BAD_CHANNEL")
    record = await fw.run(control.status(0))
    if record.status != Status.OK:
        errors.append(f"STATUS ch0: {record}")
    fw.stop_counting()

    # traffic that skips peaks and fills the meters of the transmitter
    await fw.write_reg("PLIM_CONFIG", 0, 0)
    models = pair_models(bench, {0})
    await configure_cfr(bench, models, 0, (15000, 16000), (1, 2), (sinc_pulse(0.2), None))
    n = 2000
    stim = Stimulus(n, bench.channels)
    pair_traffic(rng, stim, 0, 10000)
    rec = await bench.run(stim)
    if check_pairs(models, stim, rec, dut._log):
        errors.append("the wide pair differs from the model")
    fw.start_counting()
    record = await fw.run(control.status(0))
    fw.stop_counting()
    even = {name: await fw.read_reg(name, 0) for name in ZERO_WHILE_PAIRED}
    odd = {name: await fw.read_reg(name, 1) for name in ZERO_WHILE_PAIRED}
    dut._log.info("channel 0 %s, channel 1 %s", even, odd)
    if not even["METER_IN"] or not even["CFR_SKIPPED"]:
        errors.append(f"the traffic left channel 0 with {even}")
    nonzero = {name: value for name, value in odd.items() if value}
    if nonzero:
        errors.append(f"channel 1 of the wide pair reads {nonzero}")

    # back to narrow, channel 1 takes writes and commands again
    await set_wide(bench, 0)
    await fw.write_reg("LOOP_DELAY", 0x0456, 1)
    if await fw.read_reg("LOOP_DELAY", 1) != 0x0456:
        errors.append("LOOP_DELAY of channel 1 refused after the pair went narrow")
    fw.start_counting()
    record = await fw.run(control.status(1))
    fw.stop_counting()
    if record.status != Status.OK:
        errors.append(f"STATUS ch1 after the pair went narrow: {record}")
    assert not errors, "; ".join(errors)


# COMMIT AT AN ODD T THROUGH THE SEQUENCER
LOOP_DELAY_WIDE = 76  # reference tap to tx_out in samples of the transmitter (38 beats)
OBS_SHIFT = 2  # 16-bit output to 14-bit ADC words


class Loopback:
    """Observation receiver that returns the wide pair's own tx_out, two samples per beat, while
    orx_en is high, so that a capture of channel 0 aligns and solves without a PA model."""

    def __init__(self, dut):
        self.dut = dut
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None
        self.dut.s_axis_obs_tvalid.value = 0

    async def _run(self):
        dut = self.dut
        mask = (1 << 14) - 1
        while True:
            await FallingEdge(dut.clk)
            word = 0
            data = int(dut.tx_out_data.value.to_unsigned())
            for lane in range(LANES):
                i = (data >> (32 * lane)) & 0xFFFF
                q = (data >> (32 * lane + 16)) & 0xFFFF
                i = (i - (1 << 16) if i >> 15 else i) >> OBS_SHIFT
                q = (q - (1 << 16) if q >> 15 else q) >> OBS_SHIFT
                word |= ((q & mask) << 14 | (i & mask)) << (28 * lane)
            dut.s_axis_obs_tdata.value = word
            dut.s_axis_obs_tdest.value = 0
            dut.s_axis_obs_tvalid.value = int(dut.orx_en.value)


@cocotb.test(skip=cfg_forced(), timeout_time=900, timeout_unit="ms")
async def wide_commit_odd_t_long_gap(dut):
    """COMMIT at an odd T on the last valid beat before a gap longer than WAIT_TIMEOUT completes with OK,
    both lanes swap the polynomial stage one cycle apart, and the channel is in POLY. T = 2^32 - 1
    completes with LATE and keeps the candidate staged."""
    bench, pairs = await control_bench(dut)
    fw = Firmware(bench)
    rng = np.random.default_rng(SEED + 3)
    wait_timeout = 600
    await fw.write_reg("WAIT_TIMEOUT", wait_timeout)
    await fw.write_reg("LOOP_DELAY", LOOP_DELAY_WIDE, 0)
    await fw.write_reg("SETTLE", 64, 0)

    n = 90000
    gap_at = n - 3000
    gap_beats = wait_timeout + 900
    stim = Stimulus(n, bench.channels)
    i, q = gaussian_iq(rng, LANES * (n - TAIL), 7000)
    valid = np.ones(n - TAIL, dtype=np.int64)
    valid[gap_at:gap_at + gap_beats] = 0
    drive_pair(stim, 0, valid, i, q)
    loopback = Loopback(dut)
    seen = {}

    async def firmware():
        await fw.until(40)
        seen["wide"] = await fw.write_traced(REG_WIDE_MODE, 1)
        await fw.until(200)
        loopback.start()
        for cmd in (control.capture(0, 256), control.align(0, 8), control.solve(0)):
            record = await fw.run(cmd, limit=80000)
            seen.setdefault("steps", []).append((control.Op(cmd.op).name, Status(record.status).name, fw.cycle))
            if record.status != Status.OK:
                return
            if cmd.op == control.Op.CAPTURE:
                loopback.stop()
        seen["staged"] = control.decode_status(await fw.read_reg("STATUS", 0))
        seen["late"] = await fw.run(control.commit(0, control.At.SAMPLE, 0xFFFFFFFF))
        seen["after_late"] = control.decode_status(await fw.read_reg("STATUS", 0))
        start = seen["wide"] + 2
        target = 2 * int(valid[start:gap_at - 1].sum()) + 1
        seen["target"] = target
        if fw.cycle > gap_at - 300:
            seen["too_late"] = fw.cycle
            return
        await fw.until(gap_at - 300)
        commit = await fw.push(control.commit(0, control.At.SAMPLE, target))
        seen["commit_pushed"] = fw.cycle
        seen["commit"] = (commit, (await fw.collect(1, limit=4 * wait_timeout))[0], fw.cycle)
        seen["after"] = control.decode_status(await fw.read_reg("STATUS", 0))

    fw.start_counting()
    task = cocotb.start_soon(firmware())
    rec = await bench.run(stim)
    await task
    fw.stop_counting()
    loopback.stop()

    dut._log.info("steps %s, T %s, commit %s", seen.get("steps"), seen.get("target"), seen.get("commit"))
    steps = seen.get("steps", [])
    assert [s[1] for s in steps] == ["OK", "OK", "OK"], f"round did not stage a candidate: {steps}"
    assert "too_late" not in seen, f"SOLVE ended in cycle {seen['too_late']}, after the planned gap"
    assert seen["staged"]["poly_staged"] == 1, seen["staged"]
    late = seen["late"]
    assert late.status == Status.LATE, f"COMMIT at 2^32 - 1: {late}"
    assert seen["after_late"]["poly_staged"] == 1, seen["after_late"]

    commit, record, popped = seen["commit"]
    errors = []
    if (record.tag, record.status) != (commit.tag, Status.OK):
        errors.append(f"COMMIT at odd T before a long gap: {record}")
    after = seen["after"]
    if after["state"] != control.State.POLY or after["round"] != 1 or after["poly_staged"] or after["armed"]:
        errors.append(f"STATUS after the commit {after}")

    # the odd lane flips on the tagged beat, the even lane on the next cycle, a gap
    _, _, poly_swapped = tag_delays(bench.build, True)
    tagged = gap_at - 1
    want = {1: [tagged + poly_swapped], 0: [tagged + 1 + poly_swapped]}
    for lane in range(LANES):
        seen_pulses = np.nonzero(rec.poly_swapped[:, lane])[0].tolist()
        if seen_pulses != want[lane]:
            errors.append(f"ch{lane} poly_swapped in cycles {seen_pulses}, expected {want[lane]}")
        if rec.poly_active[-1, lane] != 1 or rec.lut_active[:, lane].any():
            errors.append(f"ch{lane} ends with selects lut {rec.lut_active[-1, lane]} poly {rec.poly_active[-1, lane]}")
    if record.status == Status.OK and popped > tagged + 2 * wait_timeout:
        errors.append(f"COMMIT record popped in cycle {popped}, the tag entered in cycle {tagged}")
    assert not errors, "; ".join(errors)
