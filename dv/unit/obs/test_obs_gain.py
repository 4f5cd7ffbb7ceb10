"""Gain pass of ALIGN over the samples that EP keeps."""

import cmath
import math

import cocotb

import obs_model as model
from obs_bench import EP_PEAK_OFF, float_bits
from test_obs import ST_ALIGN_RANGE, ST_OK, Scenario, align_case, attach, capture_and_read, new_bench, run_pass

LOOP_DELAY = 40
TRIGGER_CYCLE = 400
CLIP_LEVEL = 0.26  # observation amplitude of the compressing PA, of ADC full scale
EDGE_PEAK = 0x3000
SPIKE = 0.8  # of full scale, well above EDGE_PEAK
SPIKE_GAIN = 0.4  # observation of a spike, of the reference
DECOY = 0.3  # of full scale, below EDGE_PEAK
DECOY_GAIN = 0.5
FEW_PEAKS = (0x0C00, 0x1000, 0x1400, 0x1800)  # the first to keep a sample of an rms 0.2 capture is used


def clipped(scenario, level):
    """The scenario's observation with every sample above level cut back to it, as a PA that
    compresses hard at its peaks."""
    limit = level * 8192
    out = []
    for i, q in scenario.obs_list:
        magnitude = math.hypot(i, q)
        if magnitude > limit:
            i, q = round(i * limit / magnitude), round(q * limit / magnitude)
        out.append((i, q))
    scenario.obs_list = out
    return scenario


def gain_with(ref, obs, alignment, count, left_out):
    """Gain of the model's formula over the samples n = 0 .. count-1 that left_out(n) keeps."""
    c_re = c_im = e = 0
    for n in range(count):
        if left_out(n):
            continue
        xi, xq = model.farrow(lambda k: ref[model.A0 + k], n, alignment.base_shift, alignment.weights)
        yi, yq = obs[model.A0 + n + alignment.lag]
        c_re += xi * yi + xq * yq
        c_im += xq * yi - xi * yq
        e += yi * yi + yq * yq
    return model.gain_part(c_re, e), model.gain_part(c_im, e)


def stream_differs(ref, obs, alignment, gain, count):
    """Number of y~ samples of a pass of count that another gain would change."""
    other = model.Alignment()
    other.__dict__.update(alignment.__dict__)
    other.gain = gain
    first = model.stream(ref, obs, ref, alignment, model.STREAM_LEAD, count)
    second = model.stream(ref, obs, ref, other, model.STREAM_LEAD, count)
    return sum(1 for a, b in zip(first, second) if a[2] != b[2])


# COMPRESSED PEAKS


@cocotb.test()
async def test_gain_without_peaks(dut):
    """A PA that compresses its peaks pulls the gain over every sample away from the gain over the
    samples that EP keeps. The block must give the latter."""
    bench = await new_bench(dut, ep_peak=model.EP_PEAK_RESET)
    truth = 0.8 * cmath.exp(0.5j)
    scenario = clipped(Scenario("gain peaks", delay=2.4, gain=truth, rms=0.2, noise=0.0005), CLIP_LEVEL)
    attach(bench, 1, scenario)
    length = 1024
    ref, obs, _, _ = await capture_and_read(bench, 1, length)
    alignment, _ = await align_case(bench, ref, obs, length, 8)
    assert alignment.status == ST_OK
    every = model.align(ref, obs, length, 256, 8, float_bits(0.5), EP_PEAK_OFF)

    xs = [model.farrow(lambda k: ref[model.A0 + k], n, alignment.base_shift, alignment.weights)
          for n in range(length)]
    left_out = sum(model.ep_left_out(xs, bench.ep_peak))
    ideal = 4 / truth
    near = abs(complex(*alignment.gain) / 1024 - ideal) / abs(ideal)
    far = abs(complex(*every.gain) / 1024 - ideal) / abs(ideal)
    changed = stream_differs(ref, obs, alignment, every.gain, length)
    dut._log.info(f"{left_out} of {length} samples left out; gain {alignment.gain} ({near:.4f} from the "
                  f"PA's small-signal gain), over every sample {every.gain} ({far:.4f}); the second "
                  f"changes {changed} of {length} y~ samples")
    assert every.status == ST_OK and alignment.mu == every.mu
    assert 0 < left_out < length // 4
    assert changed > length // 2, "the stimulus does not tell the two gains apart"
    assert near < far, "leaving the peaks out does not bring the gain nearer the PA's small-signal gain"

    lanes = [(model.LANE_EP, 0, 0), (model.LANE_R, 0, 0), (model.LANE_P, 1, 0), (model.LANE_EP, 0, 0)]
    await run_pass(bench, ref, obs, ref, alignment, length, lanes)


# WINDOW EDGES


async def placed_capture(bench, channel, name, edits, length):
    """Quiet capture with the samples of edits replaced: edits[n] = (reference, observation) in
    full-scale units at analysis index n. The capture triggers on tdd so that they land there."""
    scenario = Scenario(name, rms=0.08, loop_delay=LOOP_DELAY)
    first = TRIGGER_CYCLE + bench.cycle + model.A0
    for n, (x, y) in edits.items():
        c = first + n
        scenario.ref_list[c] = (round(x.real * 32767), round(x.imag * 32767))
        scenario.obs_list[c + LOOP_DELAY] = (round(y.real * 8191), round(y.imag * 8191))
    attach(bench, channel, scenario)
    start = TRIGGER_CYCLE + bench.cycle
    bench.tdd[channel] = lambda c: int(c >= start)
    ref, obs, c0, _ = await capture_and_read(bench, channel, length, trig_tdd=True)
    assert c0 == start, f"capture started in cycle {c0}, samples placed for {start}"
    bench.tdd[channel] = lambda c: 1
    return ref, obs


@cocotb.test()
async def test_gain_window_edges(dut):
    """Peaks just outside the capture and one inside it, with samples that the PA compresses on both
    sides of each five-sample window, so that a window of another reach or one that counts peaks
    outside the capture gives another gain."""
    bench = await new_bench(dut, loop_delay=LOOP_DELAY, ep_peak=EDGE_PEAK)
    length = 256
    inside = 12
    spikes = (-1, inside, length)
    decoys = (0, 1, inside - 3, inside - 2, inside + 2, inside + 3, length - 2, length - 1)
    edits = {}
    for n in spikes:
        x = SPIKE * cmath.exp(1j * (0.7 + n))
        edits[n] = (x, x * SPIKE_GAIN)
    for n in decoys:
        x = DECOY * cmath.exp(1j * (1.9 + n))
        edits[n] = (x, x * DECOY_GAIN)
    ref, obs = await placed_capture(bench, 1, "gain edges", edits, length)
    alignment, _ = await align_case(bench, ref, obs, length, 8)
    assert alignment.status == ST_OK

    streamed = model.stream(ref, obs, ref, alignment, model.STREAM_LEAD - 3, length + 5)
    peaks = [n - 3 for n, (x, _, _) in enumerate(streamed) if x[0] ** 2 + x[1] ** 2 > EDGE_PEAK ** 2]
    assert peaks == list(spikes), f"peaks of x_al at {peaks}, placed at {spikes}"

    def reach(r, outside=False):
        near = [m for m in peaks if outside or 0 <= m < length]
        return lambda n: any(abs(n - m) <= r for m in near)

    expected = gain_with(ref, obs, alignment, length, reach(model.PEAK_REACH))
    assert expected == alignment.gain, f"model gain {alignment.gain}, rule of the note {expected}"
    variants = {
        "every sample": gain_with(ref, obs, alignment, length, lambda n: False),
        "peaks outside the capture counted": gain_with(ref, obs, alignment, length, reach(2, True)),
        "reach 1": gain_with(ref, obs, alignment, length, reach(1)),
        "reach 3": gain_with(ref, obs, alignment, length, reach(3)),
    }
    dut._log.info(f"gain {alignment.gain}, " + ", ".join(f"{k} {v}" for k, v in variants.items()))
    for label, gain in variants.items():
        changed = stream_differs(ref, obs, alignment, gain, length)
        assert changed > 0, f"{label}: the stimulus does not tell its gain {gain} from {alignment.gain}"

    lanes = [(model.LANE_EP, 0, 0), (model.LANE_R, 0, 1), (model.LANE_OFF, 0, 0), (model.LANE_EP, 0, 0)]
    await run_pass(bench, ref, obs, ref, alignment, length, lanes)


# EVERY SAMPLE LEFT OUT


@cocotb.test()
async def test_gain_every_sample_left_out(dut):
    """EP_PEAK 0 and 1 leave every sample of a capture without zero samples out, so ALIGN ends with
    ALIGN_RANGE. A level that keeps a few samples still aligns, with the gain of those few."""
    bench = await new_bench(dut)
    attach(bench, 1, Scenario("gain none", delay=-1.3, gain=0.9 * cmath.exp(-0.6j), rms=0.2, noise=0.001))
    length = 512
    ref, obs, _, _ = await capture_and_read(bench, 1, length)
    alignment, _ = await align_case(bench, ref, obs, length, 8)
    assert alignment.status == ST_OK
    xs = [model.farrow(lambda k: ref[model.A0 + k], n, alignment.base_shift, alignment.weights)
          for n in range(length)]
    assert min(x[0] ** 2 + x[1] ** 2 for x in xs) > 1

    for level in (0, 1):
        bench.set_ep_peak(level)
        await bench.cycles(4)
        assert all(model.ep_left_out(xs, level))
        expected, _ = await align_case(bench, ref, obs, length, 8)
        assert expected.status == ST_ALIGN_RANGE and expected.gain_sums[2] == 0

    level = next(level for level in FEW_PEAKS if not all(model.ep_left_out(xs, level)))
    bench.set_ep_peak(level)
    await bench.cycles(4)
    kept = length - sum(model.ep_left_out(xs, level))
    few, _ = await align_case(bench, ref, obs, length, 8)
    dut._log.info(f"EP_PEAK 0x{level:04x}: gain {few.gain} from {kept} samples, {alignment.gain} from all")
    assert few.status == ST_OK and 0 < kept < 64
    assert stream_differs(ref, obs, few, alignment.gain, length) > 0
    await run_pass(bench, ref, obs, ref, few, length, [(model.LANE_EP, 0, 0)] * 4)

    bench.set_ep_peak(EP_PEAK_OFF)
    await bench.cycles(4)
    again, _ = await align_case(bench, ref, obs, length, 8)
    assert again.status == ST_OK and again.gain == alignment.gain
    await run_pass(bench, ref, obs, ref, again, 64, [(model.LANE_EP, 0, 0), (model.LANE_R, 0, 0),
                                                     (model.LANE_OFF, 0, 0), (model.LANE_P, 0, 0)])
