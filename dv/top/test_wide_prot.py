import copy

import cocotb
import numpy as np

from model import control
from model.build import STAGE_LUT, STAGE_POLY
from model.control import Status
from model.ingress import AT_SAMPLE
from model.prot import meter, power
from model.wide import (LANES, WIDE_POWER_DELAY, WIDE_TRIP_DELAY, WidePowerLimit, limited_lanes, limiter_powers,
                        pair_lanes)
from tb_sample import TAIL, Stimulus, cfg_forced, compare
from tb_stimulus import gaussian_iq, random_iq, sinc_pulse
from tb_wide import Firmware, check_pairs, configure_cfr, drive_pair, real_units, valid_beats_before
from test_protection import LIMIT_POINTS, LIMIT_POWER, ONE_ABOVE, _Quiet, clipping_tables, plim_config
from test_wide_sample import narrow_traffic, wide_bench

SEED = 6021


def steady_pair(rng, beats):
    index = rng.integers(0, len(LIMIT_POINTS), LANES * beats)
    points = np.array(LIMIT_POINTS, dtype=np.int64)[index]
    return points[:, 0], points[:, 1]


def limited_expected(base_even, base_odd, level):
    """Expected records of both lanes with the gain level applied on the position axis."""
    even_i, odd_i = limited_lanes(base_even.i, base_odd.i, level)
    even_q, odd_q = limited_lanes(base_even.q, base_odd.q, level)
    out = []
    for base, i, q in ((base_even, even_i, even_q), (base_odd, odd_i, odd_q)):
        expected = copy.deepcopy(base)
        expected.i = np.where(base.valid == 1, i, 0)
        expected.q = np.where(base.valid == 1, q, 0)
        out.append(expected)
    return out


def fit(base, rec, limiter, clear_positions, channels):
    """Clear positions (None for no clear) for which the limiter gives both lanes exactly."""
    powers = limiter_powers(base[0].i, base[0].q, base[0].valid, base[1].i, base[1].q, base[1].valid)
    hits = []
    best = None
    for clear in clear_positions:
        trip, level = limiter.run(powers, [] if clear is None else [clear])
        expected = limited_expected(base[0], base[1], level)
        bad = sum(len(compare(expected[lane], rec, channels[lane], _Quiet(), limit=0)) for lane in range(LANES))
        if not bad:
            hits.append((clear, trip, level))
        if best is None or bad < best[0]:
            best = (bad, clear, expected)
    return hits, best


# POWER LIMIT
@cocotb.test(skip=cfg_forced())
async def wide_power_limit_trip_and_ramp(dut):
    """A wide transmitter exactly at the limit over both lanes never trips; one odd sample of one LSB^2
    more trips, both lanes ramp to zero within 8 beats, channel 0 enters FAULT, and CLEAR ramps back."""
    bench, models = await wide_bench(dut)
    await real_units(bench)
    fw = Firmware(bench)
    rng = np.random.default_rng(SEED)
    await fw.write_reg("PLIM_THRESHOLD", LIMIT_POWER, 0)
    await fw.write_reg("PLIM_CONFIG", plim_config(0, True), 0)

    n = 3600
    beats = n - TAIL
    burst = 1300
    stim = Stimulus(n, bench.channels)
    i, q = steady_pair(rng, beats)
    i[2 * burst + 1], q[2 * burst + 1] = ONE_ABOVE
    drive_pair(stim, 0, np.ones(beats, dtype=np.int64), i, q)
    narrow_traffic(rng, stim, range(LANES, bench.channels), 300)
    seen = {}

    async def firmware():
        await fw.until(burst + 200)
        seen["status"] = [await fw.read_reg("STATUS", c) for c in range(LANES)]
        await fw.write_reg("PLIM_CONFIG", plim_config(0, False), 0)
        await fw.until(burst + 700)
        seen["clear_pushed"] = fw.cycle
        seen["clear"] = await fw.run(control.clear(0))
        seen["clear_popped"] = fw.cycle
        seen["cleared"] = await fw.read_reg("STATUS", 0)

    fw.start_counting()
    task = cocotb.start_soon(firmware())
    rec = await bench.run(stim)
    await task
    fw.stop_counting()

    errors = []
    base = models[0].run(stim)
    others = check_pairs(models[1:], stim, rec, dut._log)
    if others:
        errors.append("narrow pairs differ from the model")
    clears = [None] + [2 * c for c in range(seen["clear_pushed"], seen["clear_popped"] + 20)]
    hits, best = fit(base, rec, WidePowerLimit(LIMIT_POWER, 0), clears, pair_lanes(0))
    if not hits:
        dut._log.error("closest clear position %s", best[1])
        for lane in range(LANES):
            compare(best[2][lane], rec, lane, dut._log, label="closest ")
        errors.append("tx_out of the wide pair differs from the limiter model for every clear position")
    else:
        clear, trip, level = hits[0]
        rise = int(np.argmax(trip))
        last_power = 2 * (burst + models[0].latency_wide) + 1 + WIDE_POWER_DELAY
        dut._log.info("trip from position %d, clear at %s (%d fit)", rise, clear, len(hits))
        if rise != last_power + WIDE_TRIP_DELAY:
            errors.append(f"model trip at position {rise}, expected {last_power + WIDE_TRIP_DELAY}")
        zero = np.nonzero(level == 0)[0]
        if not len(zero) or zero[0] - rise > 16:
            errors.append("level not zero 16 positions after the trip")
    even, odd = (control.decode_status(word) for word in seen["status"])
    if even["state"] != control.State.FAULT or not even["fault"]:
        errors.append(f"channel 0 STATUS after the trip {even}")
    if seen["status"][1] != 0:
        errors.append(f"channel 1 STATUS {seen['status'][1]:#x}")
    if seen["clear"].status != Status.OK:
        errors.append(f"CLEAR {seen['clear']}")
    cleared = control.decode_status(seen["cleared"])
    if cleared["state"] != control.State.IDLE or cleared["fault"]:
        errors.append(f"STATUS after CLEAR {cleared}")
    assert not errors, "; ".join(errors)


@cocotb.test(skip=cfg_forced())
async def wide_power_limit_block_size(dut):
    """Blocks of 8 positions (4 beats) on noise with gap beats and a TDD-off stretch: the window of
    both lanes trips at a block end, for the one block phase that fits."""
    bench, models = await wide_bench(dut)
    await real_units(bench)
    fw = Firmware(bench)
    rng = np.random.default_rng(SEED + 1)
    block_log2 = 3
    rms = 5000.0
    threshold = int(rms * rms * 1.3)
    await fw.write_reg("PLIM_THRESHOLD", threshold, 0)
    await fw.write_reg("PLIM_CONFIG", plim_config(block_log2, True), 0)

    n = 2600
    beats = n - TAIL
    stim = Stimulus(n, bench.channels)
    valid = (rng.random(beats) > 0.05).astype(np.int64)
    i, q = gaussian_iq(rng, LANES * beats, rms)
    loud = slice(2 * 1200, 2 * 1300)
    i[loud], q[loud] = gaussian_iq(rng, 200, 2.0 * rms)
    tdd = np.ones(beats, dtype=np.int64)
    tdd[500:520] = 0
    drive_pair(stim, 0, valid, i, q, tdd)
    rec = await bench.run(stim)

    errors = []
    base = models[0].run(stim)
    powers = limiter_powers(base[0].i, base[0].q, base[0].valid, base[1].i, base[1].q, base[1].valid)
    fits = []
    trips = set()
    for origin in range(0, 1 << block_log2, 2):
        limiter = WidePowerLimit(threshold, block_log2, origin=origin)
        trip, level = limiter.run(powers)
        trips.add(bool(trip.any()))
        expected = limited_expected(base[0], base[1], level)
        if not sum(len(compare(expected[lane], rec, lane, _Quiet(), limit=0)) for lane in range(LANES)):
            fits.append((origin, int(np.argmax(trip))))
    dut._log.info("block origins that fit %s", fits)
    if trips != {True}:
        errors.append("the stimulus does not trip for every block phase")
    if not fits:
        errors.append("tx_out differs from the limiter model for every block phase")
        trip, level = WidePowerLimit(threshold, block_log2).run(powers)
        expected = limited_expected(base[0], base[1], level)
        for lane in range(LANES):
            compare(expected[lane], rec, lane, dut._log, label="origin 0 ")
    live = control.decode_status(await fw.read_reg("STATUS", 0))
    if live["state"] != control.State.FAULT:
        errors.append(f"STATUS after the trip {live}")
    assert not errors, "; ".join(errors)


# METERS
@cocotb.test(skip=cfg_forced())
async def wide_meters(dut):
    """METER_IN and METER_OUT of channel 0 sum both lanes over 2^(p+8) samples; channel 1 reads zero.

    The stimulus repeats one window of beats, so the value does not depend on where windows start.
    """
    bench, models = await wide_bench(dut)
    fw = Firmware(bench)
    rng = np.random.default_rng(SEED + 2)
    errors = []
    for meter_log2 in (1, 0):
        window = 1 << (meter_log2 + 8)
        beats = window // LANES
        await fw.write_reg("PLIM_CONFIG", plim_config(0, False, meter_log2), 0)
        repeats = 5
        n = repeats * beats + TAIL
        stim = Stimulus(n, bench.channels)
        valid = (rng.random(beats) > 0.15).astype(np.int64)
        tdd = np.ones(beats, dtype=np.int64)
        tdd[10:25] = 0
        i, q = gaussian_iq(rng, window, 4000)
        drive_pair(stim, 0, np.tile(valid, repeats), np.tile(i, repeats), np.tile(q, repeats),
                   np.tile(tdd, repeats))
        read_at = (repeats - 1) * beats + models[0].latency_wide + 8
        readings = {}

        async def firmware():
            await fw.until(read_at)
            for channel in range(LANES):
                readings[channel] = (await fw.read_reg("METER_IN", channel),
                                     await fw.read_reg("METER_OUT", channel))

        fw.start_counting()
        task = cocotb.start_soon(firmware())
        rec = await bench.run(stim)
        await task
        fw.stop_counting()
        if check_pairs(models, stim, rec, dut._log):
            errors.append(f"p={meter_log2}: outputs differ from the model")

        power_in = power(i, q, np.repeat(valid, LANES))
        gated = np.repeat(valid & tdd, LANES)
        power_out = power(np.where(gated, i, 0), np.where(gated, q, 0))
        want = (meter(power_in, meter_log2), meter(power_out, meter_log2))
        dut._log.info("p=%d: channel 0 meters %s, model %s, channel 1 %s", meter_log2, readings[0], want,
                      readings[1])
        if readings[0] != want:
            errors.append(f"p={meter_log2}: channel 0 meters {readings[0]}, model {want}")
        if readings[1] != (0, 0):
            errors.append(f"p={meter_log2}: channel 1 meters {readings[1]}")
    assert not errors, "; ".join(errors)


# COUNTERS
@cocotb.test()
async def wide_saturation_and_skipped(dut):
    """SAT_COUNT of channel 0 counts clipped samples of both lanes once each, CFR_SKIPPED the skipped
    peaks of both lanes and stages; channel 1 reads zero."""
    bench, models = await wide_bench(dut)
    fw = Firmware(bench)
    rng = np.random.default_rng(SEED + 3)
    build = bench.build
    lut, poly = clipping_tables(build)
    await configure_cfr(bench, models, 0, (15000, 16000), (1, 2), (sinc_pulse(0.2), None))

    n = 3000
    beats = n - TAIL
    stim = Stimulus(n, bench.channels)
    cycle = stim.table(2, 0, STAGE_LUT, lut)
    cycle = stim.table(cycle, 0, STAGE_POLY, poly)
    valid = (rng.random(beats) > 0.15).astype(np.int64)
    i, q = gaussian_iq(rng, LANES * beats, 9000)
    loud = 2 * (cycle + 300)
    i[loud:loud + 120], q[loud:loud + 120] = random_iq(rng, 120)
    tdd = np.ones(beats, dtype=np.int64)
    tdd[cycle + 320:cycle + 330] = 0
    drive_pair(stim, 0, valid, i, q, tdd)
    stim.arm(cycle + 2, 0, AT_SAMPLE, sample=2 * valid_beats_before(stim, 0, cycle + 3) + 5)
    rec = await bench.run(stim)

    errors = []
    if check_pairs(models, stim, rec, dut._log):
        errors.append("outputs differ from the model")
    wide = models[0].last[0]
    registers = {name: [await fw.read_reg(name, c) for c in range(LANES)] for name in ("SAT_COUNT", "CFR_SKIPPED")}
    dut._log.info("SAT_COUNT %s (model %d), CFR_SKIPPED %s (model %d)", registers["SAT_COUNT"], wide.saturated,
                  registers["CFR_SKIPPED"], wide.skipped)
    if wide.saturated == 0 or wide.skipped == 0:
        errors.append("the stimulus clips nothing or skips no peak")
    if registers["SAT_COUNT"] != [wide.saturated, 0]:
        errors.append(f"SAT_COUNT {registers['SAT_COUNT']}, model {wide.saturated}")
    if registers["CFR_SKIPPED"] != [wide.skipped, 0]:
        errors.append(f"CFR_SKIPPED {registers['CFR_SKIPPED']}, model {wide.skipped}")
    assert not errors, "; ".join(errors)
