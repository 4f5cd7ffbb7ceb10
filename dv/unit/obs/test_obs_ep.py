"""EP lane with the samples around the largest reference peaks left out."""

import cmath

import cocotb

import obs_model as model
from obs_bench import EP_PEAK_OFF
from test_obs import (ST_OK, Scenario, align_case, attach, capture_and_read, check_against_float,
                      new_bench, run_pass)

LOOP_DELAY = 40
TRIGGER_CYCLE = 400
EDGE_PEAK = 0x3000
SPIKE = 0.8  # of full scale, well above EDGE_PEAK


def energies(samples, depth, count):
    return [x[0] * x[0] + x[1] * x[1] for x, _, _ in samples[depth - 1:depth - 1 + count]]


def near_spikes(spikes, count):
    """Summed samples within two of a spike that is itself summed, from the spike positions."""
    inside = [s for s in spikes if 0 <= s < count]
    return {n for n in range(count) if any(abs(n - s) <= model.PEAK_REACH for s in inside)}


# LEVELS


@cocotb.test()
async def test_ep_peak_levels(dut):
    """EP_PEAK from zero to above full scale on one capture, other lanes untouched."""
    bench = await new_bench(dut)
    attach(bench, 1, Scenario("ep levels", delay=1.7, gain=0.8 * cmath.exp(0.3j), rms=0.2,
                              noise=0.002))
    ref, obs, _, _ = await capture_and_read(bench, 1, 1024)
    alignment, _ = await align_case(bench, ref, obs, 1024, 8)
    assert alignment.status == ST_OK
    lanes = [(model.LANE_EP, 0, 0), (model.LANE_R, 0, 1), (model.LANE_EP, 0, 0), (model.LANE_P, 0, 0)]
    count = 1024

    results = {}
    for level in (0x8000, 0xFFFF, 0x5000, 0x3800, model.EP_PEAK_RESET, 0x2000, 0x0001, 0):
        bench.set_ep_peak(level)
        await bench.cycles(4)
        got, samples, _ = await run_pass(bench, ref, obs, ref, alignment, count, lanes)
        check_against_float(samples, count, bench.depth, bench.order, lanes, False, got, level)
        left_out = model.ep_left_out([s[0] for s in samples[bench.depth - 1:]], level)
        dut._log.info(f"EP_PEAK 0x{level:04x}: {sum(left_out)} of {count} samples left out, "
                      f"EP lane {got[0][0]:08x} {got[0][1]:08x}")
        results[level] = (got, sum(left_out))
        assert got[0] == got[2], "two EP lanes of one pass differ"

    every = model.pass_results(samples, count, bench.depth, bench.order, lanes, False, EP_PEAK_OFF)
    assert results[0x8000][0] == every and results[0xFFFF][0] == every
    assert results[0x8000][1] == 0 and results[0xFFFF][1] == 0
    spread = [results[level][1] for level in (0x5000, 0x3800, model.EP_PEAK_RESET, 0x2000)]
    assert spread[0] <= spread[1] and 0 < spread[1] < spread[2] < spread[3] < count, \
        f"left-out counts {spread} do not spread over the levels"

    # no x_al here is zero, so EP_PEAK 0 and 1 leave every sample out
    assert min(energies(samples, bench.depth, count)) > 1
    for level in (0x0001, 0):
        assert results[level][1] == count
        assert results[level][0][0] == (0, 0) and results[level][0][2] == (0, 0)

    for level, (got, _) in results.items():
        assert got[1] == every[1] and got[3] == every[3], f"EP_PEAK 0x{level:04x} moved another lane"


# WINDOW EDGES


async def spiked_capture(bench, channel, name, spikes, length):
    """Quiet reference with full-scale spikes at the given analysis indices, mirrored in the
    observation. The capture triggers on tdd so that the spikes land where they were put."""
    scenario = Scenario(name, rms=0.08, loop_delay=LOOP_DELAY)
    first = TRIGGER_CYCLE + bench.cycle + model.A0
    for n in spikes:
        c = first + n
        value = SPIKE * cmath.exp(1j * (0.7 + n))
        ref = scenario.ref_list[c]
        obs = scenario.obs_list[c + LOOP_DELAY]
        scenario.ref_list[c] = (ref[0] + round(value.real * 32768), ref[1] + round(value.imag * 32768))
        scenario.obs_list[c + LOOP_DELAY] = (obs[0] + round(value.real * 8192),
                                             obs[1] + round(value.imag * 8192))
    attach(bench, channel, scenario)
    start = TRIGGER_CYCLE + bench.cycle
    bench.tdd[channel] = lambda c: int(c >= start)
    ref, obs, c0, _ = await capture_and_read(bench, channel, length, trig_tdd=True)
    assert c0 == start, f"capture started in cycle {c0}, spikes placed for {start}"
    alignment, _ = await align_case(bench, ref, obs, length, 8, channel=channel)
    assert alignment.status == ST_OK
    bench.tdd[channel] = lambda c: 1
    return ref, obs, alignment


@cocotb.test()
async def test_ep_window_edges(dut):
    """Peaks at both ends of a pass, in the warm-up samples and beyond the last summed sample."""
    bench = await new_bench(dut, loop_delay=LOOP_DELAY, ep_peak=EDGE_PEAK)
    lanes = [(model.LANE_EP, 0, 0), (model.LANE_R, 0, 0), (model.LANE_OFF, 0, 0), (model.LANE_EP, 0, 0)]
    cases = [
        ("ep edges warm-up", [-2, -1, 20, 40, 43, 63, 64], [1, 2, 21, 23, 64, 66, 128]),
        ("ep edges start", [0, 5, 9], [1, 3, 6, 12, 64]),
    ]
    depth = bench.depth
    for name, spikes, counts in cases:
        ref, obs, alignment = await spiked_capture(bench, 1, name, spikes, 256)
        streamed = model.stream(ref, obs, ref, alignment, 4 - depth, 256 + depth - 1)
        peaks = [n for n, e in zip(range(1 - depth, 256), energies(streamed, 1, 256 + depth - 1))
                 if e > EDGE_PEAK * EDGE_PEAK]
        assert peaks == [s for s in spikes if s >= 1 - depth], f"{name}: peaks of x_al at {peaks}"
        for count in counts:
            _, samples, _ = await run_pass(bench, ref, obs, ref, alignment, count, lanes)
            left_out = model.ep_left_out([s[0] for s in samples[depth - 1:]], EDGE_PEAK)
            expected = near_spikes(spikes, count)
            got = {n for n in range(count) if left_out[n]}
            dut._log.info(f"{name}, count {count}: samples {sorted(got)} left out")
            assert got == expected, f"{name}, count {count}: {sorted(got)} vs {sorted(expected)}"


@cocotb.test()
async def test_ep_back_to_back(dut):
    """Passes in flight together keep their windows apart."""
    bench = await new_bench(dut, loop_delay=LOOP_DELAY, ep_peak=EDGE_PEAK)
    ref, obs, alignment = await spiked_capture(bench, 1, "ep back to back", [-1, 2, 30, 31], 256)
    lanes = [(model.LANE_EP, 0, 0), (model.LANE_R, 1, 2), (model.LANE_P, 3, 0), (model.LANE_EP, 0, 0)]
    depth = bench.depth
    counts = [32, 3, 31, 256, 30]
    requests = [bench.correlate(count, lanes) for count in counts]
    for count, request in zip(counts, requests):
        await bench.wait(request)
        samples = model.stream(ref, obs, ref, alignment, 4 - depth, count + depth - 1)
        expected = model.pass_results(samples, count, depth, bench.order, lanes, False, EDGE_PEAK)
        assert request.result == expected, f"count {count}: {request.result} vs {expected}"
        check_against_float(samples, count, depth, bench.order, lanes, False, request.result,
                            EDGE_PEAK)
