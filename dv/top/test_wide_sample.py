import cocotb
import numpy as np

from model import control
from model.build import STAGE_LUT, STAGE_POLY
from model.ingress import AT_NOW, AT_SAMPLE
from model.wide import LANES, pair_lanes
from tb_sample import TAIL, SampleBench, Stimulus, latency_of
from tb_stimulus import (gap_pattern, gaussian_iq, random_cross_tables, random_iq, random_lut_table,
                         random_poly_table, sinc_pulse)
from tb_wide import (Firmware, bank_read_check, check_pairs, configure_cfr, drive_pair, latency_check,
                     pair_models, pairs_built, set_wide, swap_monitor_check, valid_beats_before,
                     wide_latency)

SEED = 7340


async def wide_bench(dut, wide_pairs=(0,)):
    bench = SampleBench(dut)
    await bench.start()
    await bench.release_reset()
    pairs = pairs_built(dut, bench.channels)
    assert pairs, "the build has no pair of channels in wide mode"
    mask = sum(1 << pair for pair in wide_pairs if pair < pairs)
    await set_wide(bench, mask)
    models = pair_models(bench, {pair for pair in wide_pairs if pair < pairs})
    return bench, models


def wide_traffic(rng, stim, pair, rms, gaps=0.2, tail=TAIL):
    beats = stim.cycles - tail
    valid = (rng.random(beats) > gaps).astype(np.int64)
    i, q = gaussian_iq(rng, LANES * beats, rms)
    drive_pair(stim, pair, valid, i, q)


def narrow_traffic(rng, stim, channels, rms, tail=TAIL):
    n = stim.cycles
    for channel in channels:
        stim.valid[: n - tail, channel] = gap_pattern(rng, n - tail, channel)
        stim.i[:, channel], stim.q[:, channel] = gaussian_iq(rng, n, rms)


def full_tables(rng, build):
    lut = random_lut_table(rng, build.lut_nodes)
    poly = list(random_poly_table(rng, build.memory_depth)) + random_cross_tables(rng, build.cross_terms)
    return lut, poly


async def registers_of(bench, channel, names):
    apb = bench.apb()
    values = {}
    for name in names:
        values[name] = int.from_bytes(await apb.read(control.chan_addr(channel, name)), "little")
    return values


# RANDOM TRAFFIC
@cocotb.test()
async def wide_random_traffic(dut):
    """Pair 0 wide beside narrow pairs, both CFR stages, tables swapped at odd and even T, gap beats."""
    bench, models = await wide_bench(dut)
    build = bench.build
    rng = np.random.default_rng(SEED)
    pulse = sinc_pulse(0.1)
    for channel in range(0, bench.channels):
        if channel == 1:
            continue
        await configure_cfr(bench, models, channel, (18000, 19660), (4, 2), (pulse, None))
    counts_before = await registers_of(bench, 0, ("SAT_COUNT", "CFR_SKIPPED"))

    n = 4000 + 200 * bench.channels
    stim = Stimulus(n, bench.channels)
    wide_traffic(rng, stim, 0, 9830)
    burst = int(rng.integers(n // 4, n // 2))
    i, q = random_iq(rng, 2 * 40)
    stim.i[burst:burst + 40, 0], stim.i[burst:burst + 40, 1] = i[0::2], i[1::2]
    stim.q[burst:burst + 40, 0], stim.q[burst:burst + 40, 1] = q[0::2], q[1::2]
    narrow_traffic(rng, stim, range(LANES, bench.channels), 9830)

    cycle = 2
    for channel in [0] + list(range(LANES, bench.channels)):
        lut, poly = full_tables(rng, build)
        cycle = stim.table(cycle, channel, STAGE_LUT, lut)
        cycle = stim.table(cycle, channel, STAGE_POLY, poly)
    arm = cycle + 4
    target = 2 * valid_beats_before(stim, 0, arm + 1) + 61  # odd T
    stim.arm(arm, 0, AT_SAMPLE, sample=target)
    back = (arm + n) // 2
    stim.arm(back, 0, AT_SAMPLE, lut=True, poly=False, sample=2 * valid_beats_before(stim, 0, back + 1) + 24)
    for channel in range(LANES, bench.channels):
        stim.arm(arm, channel, AT_SAMPLE, sample=int(stim.valid[:arm + 1, channel].sum()) + 30)
    rec = await bench.run(stim)

    mismatches = check_pairs(models, stim, rec, dut._log)
    monitors = swap_monitor_check(models, rec, dut._log, stim)
    banks = bank_read_check(models, rec, dut._log, stim)
    wrong_latency = latency_check(models, stim, rec, dut._log)
    counts_after = await registers_of(bench, 0, ("SAT_COUNT", "CFR_SKIPPED"))
    odd = await registers_of(bench, 1, ("SAT_COUNT", "CFR_SKIPPED", "METER_IN", "METER_OUT"))
    wide = models[0].last[0]
    saturated = counts_after["SAT_COUNT"] - counts_before["SAT_COUNT"]
    skipped = counts_after["CFR_SKIPPED"] - counts_before["CFR_SKIPPED"]
    dut._log.info("pair 0: saturated %d (model %d), skipped %d (model %d), swaps %s", saturated,
                  wide.saturated, skipped, wide.skipped, wide.swaps)
    assert mismatches == 0
    assert monitors == 0 and banks == 0
    assert not wrong_latency, f"lanes off their latency: {wrong_latency}"
    assert saturated == wide.saturated and skipped == wide.skipped
    assert not any(odd.values()), f"channel 1 of a wide pair reads {odd}"


@cocotb.test()
async def wide_latency_per_mode(dut):
    """Identity traffic with unique samples: every wide sample leaves 97 cycles (96 without cross
    terms) after it was presented, on the lane it came in on, and a narrow pair keeps 127 (126)."""
    bench, models = await wide_bench(dut)
    rng = np.random.default_rng(SEED + 1)
    n = 2500
    stim = Stimulus(n, bench.channels)
    beats = n - TAIL
    valid = gap_pattern(rng, beats, 2)
    i, q = random_iq(rng, LANES * beats, unique=True)
    drive_pair(stim, 0, valid, i, q)
    for channel in range(LANES, bench.channels):
        stim.valid[:beats, channel] = gap_pattern(rng, beats, channel)
        stim.i[:, channel], stim.q[:, channel] = random_iq(rng, n, unique=True)
    rec = await bench.run(stim)

    errors = []
    for channel in range(bench.channels):
        want = wide_latency(bench.build) if channel < LANES else bench.build.latency
        seen = latency_of(stim, rec, channel)
        accepted = int(stim.valid[:, channel].sum())
        dut._log.info("ch%d: %d of %d samples found, latencies %s", channel, len(seen), accepted,
                      sorted(set(seen.tolist())))
        if len(seen) != accepted or set(seen.tolist()) != {want}:
            errors.append(f"ch{channel}: latencies {sorted(set(seen.tolist()))}, {len(seen)} of {accepted}")
        if not np.array_equal(rec.valid[want:, channel], stim.valid[: n - want, channel]):
            errors.append(f"ch{channel}: tx_out_valid is not tvalid of lane 2k delayed by {want}")
    mismatches = check_pairs(models, stim, rec, dut._log)
    assert not errors, "; ".join(errors)
    assert mismatches == 0


# CRAFTED PEAKS
def place(values, at, amplitude, angle=0.0):
    values[at] = amplitude * np.exp(1j * angle)


@cocotb.test()
async def wide_peaks_across_lanes(dut):
    """Peaks at even and odd samples: three on successive even samples in both stages, alternating
    lanes, windows that span both lanes, four overlapping pulses and a skipped fifth peak."""
    bench, models = await wide_bench(dut)
    pulse = sinc_pulse(0.15)
    await configure_cfr(bench, models, 0, (16384, 14746), (1, 3), (pulse, pulse))
    before = await registers_of(bench, 0, ("CFR_SKIPPED",))

    n = 1600
    beats = n - TAIL
    rng = np.random.default_rng(SEED + 2)
    x = (rng.standard_normal(LANES * beats) + 1j * rng.standard_normal(LANES * beats)) * 600
    scale = 32768
    # review case: 0.9, 0.5, 0.8, 0.3, 0.7, 0.2 from an even sample
    for k, a in enumerate((0.9, 0.5, 0.8, 0.3, 0.7, 0.2)):
        place(x, 400 + k, a * scale, 0.3 * k)
    # alternating lanes
    for k, a in enumerate((0.85, 0.2, 0.2, 0.82, 0.2, 0.2, 0.8, 0.2, 0.79)):
        place(x, 701 + k, a * scale, -0.2 * k)
    # window of three across lanes: the larger neighbour three samples away wins
    place(x, 1000, 0.7 * scale)
    place(x, 1003, 0.75 * scale, 1.0)
    place(x, 1007, 0.72 * scale, 2.0)
    # five peaks inside one pulse span, the fifth is skipped
    for k in range(5):
        place(x, 1401 + 9 * k, (0.8 + 0.02 * k) * scale, 0.5 * k)
    # equal neighbours: the earlier one is not a peak, the later one is
    place(x, 1800, 0.77 * scale)
    place(x, 1801, 0.77 * scale)
    i = np.clip(np.round(x.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(x.imag), -32768, 32767).astype(np.int64)
    valid = np.ones(beats, dtype=np.int64)
    valid[1200:1203] = 0
    stim = Stimulus(n, bench.channels)
    drive_pair(stim, 0, valid, i, q)
    rec = await bench.run(stim)

    mismatches = check_pairs(models, stim, rec, dut._log)
    after = await registers_of(bench, 0, ("CFR_SKIPPED",))
    skipped = after["CFR_SKIPPED"] - before["CFR_SKIPPED"]
    dut._log.info("skipped %d, model %d", skipped, models[0].last[0].skipped)
    assert models[0].last[0].skipped >= 1, "the stimulus should make the model skip a peak"
    assert mismatches == 0
    assert skipped == models[0].last[0].skipped


# RESET OF A PAIR ON AIR
@cocotb.test()
async def wide_reset_on_air(dut):
    """Reset of a wide pair on air with both lanes driven: pass-through from the first sample after
    reset until WIDE_MODE is written again, then wide operation from zero history."""
    bench, models = await wide_bench(dut)
    build = bench.build
    rng = np.random.default_rng(SEED + 3)
    await configure_cfr(bench, models, 0, (17000, 18500), (3, 5), (sinc_pulse(0.12), None))

    n = 3600
    reset = 900
    rewrite = reset + 500
    stim = Stimulus(n, bench.channels)
    wide_traffic(rng, stim, 0, 9000, gaps=0.1)
    narrow_traffic(rng, stim, range(LANES, bench.channels), 6000)
    lut, poly = full_tables(rng, build)
    cycle = stim.table(2, 0, STAGE_LUT, lut)
    cycle = stim.table(cycle, 0, STAGE_POLY, poly)
    stim.arm(cycle + 2, 0, AT_NOW)
    stim.rst_n[reset:reset + 2] = 0
    # quiet while the settings change after the rewrite, so that their exact cycle does not matter
    quiet = slice(rewrite - 20, rewrite + 400)
    stim.i[quiet, :LANES] //= 16
    stim.q[quiet, :LANES] //= 16
    lut, poly = full_tables(rng, build)
    cycle = stim.table(rewrite + 600, 0, STAGE_LUT, lut)
    cycle = stim.table(cycle, 0, STAGE_POLY, poly)
    stim.arm(cycle + 2, 0, AT_NOW)

    fw = Firmware(bench)
    seen = {}

    async def firmware():
        await fw.until(rewrite)
        seen["access"] = await fw.write_traced(0x054, 1)
        await fw.write_reg("CFR_THRESHOLD", 18500 << 16 | 17000, 0)
        await fw.write_reg("CFR_WINDOW", 5 << 8 | 3, 0)
        seen["settings"] = fw.cycle

    fw.start_counting()
    task = cocotb.start_soon(firmware())
    rec = await bench.run(stim)
    await task
    fw.stop_counting()

    access = seen["access"]
    dut._log.info("WIDE_MODE written with its access phase in cycle %d, settings by cycle %d", access,
                  seen["settings"])
    stim.cfr(seen["settings"] + 4, 0, (17000, 18500), (3, 5))
    mismatches = check_pairs(models, stim, rec, dut._log, flushes={0: [(access + 1, True)]})

    # independent of the model: every lane passes its input through at the narrow latency
    errors = []
    latency = build.latency
    for channel in range(LANES):
        k = np.arange(reset + 2, access - latency + 1)
        k = k[(stim.valid[k, channel] & rec.tready[k, channel]) == 1]
        if not (np.array_equal(rec.i[k + latency, channel], stim.i[k, channel])
                and np.array_equal(rec.q[k + latency, channel], stim.q[k, channel])
                and rec.valid[k + latency, channel].all()):
            errors.append(f"ch{channel} is not a pass-through between reset and the WIDE_MODE write")
    assert not errors, "; ".join(errors)
    assert mismatches == 0


@cocotb.test()
async def wide_pairs_side_by_side(dut):
    """Every pair of the build in wide mode at once with its own tables and settings."""
    bench = SampleBench(dut)
    await bench.start()
    await bench.release_reset()
    pairs = pairs_built(dut, bench.channels)
    assert pairs
    await set_wide(bench, (1 << pairs) - 1)
    models = pair_models(bench, set(range(pairs)))
    build = bench.build
    rng = np.random.default_rng(SEED + 4)
    for pair in range(pairs):
        await configure_cfr(bench, models, LANES * pair, (17500 + 300 * pair, 19000), (2 + pair % 3, 4),
                            (sinc_pulse(0.1 + 0.01 * pair), None))

    n = 2600
    stim = Stimulus(n, bench.channels)
    cycle = 2
    for pair in range(pairs):
        wide_traffic(rng, stim, pair, 8000 + 500 * pair, gaps=0.05 * (pair + 1))
        lut, poly = full_tables(rng, build)
        cycle = stim.table(cycle, LANES * pair, STAGE_LUT, lut)
        cycle = stim.table(cycle, LANES * pair, STAGE_POLY, poly)
    for pair in range(pairs):
        even, _ = pair_lanes(pair)
        stim.arm(cycle + 2, even, AT_SAMPLE, sample=2 * valid_beats_before(stim, pair, cycle + 3) + 2 * pair + 1)
    rec = await bench.run(stim)

    mismatches = check_pairs(models, stim, rec, dut._log)
    banks = bank_read_check(models, rec, dut._log, stim)
    assert mismatches == 0 and banks == 0
