"""Capture, alignment and correlation against the model of the observation note."""

import cmath
import math
import os

import numpy as np

import cocotb
from cocotb.triggers import FallingEdge

import obs_model as model
from obs_bench import ObsBench, float_bits, rng_for

ST_OK = 0
ST_ALIGN_RANGE = 9
ST_CAPTURE_ABORT = 10
ST_FAULT = 15
HORIZON = 60000
MAX_COUNT = 3960  # longest capture and pass
FRACTION_TOLERANCE = 1 / 128  # samples
ALIGN_BUDGET = 7000  # cycles of ALIGN win 64 on a capture of 1024 with correlation length 256
ROUND_BUDGET = 1100  # cycles of a repeated probe round at correlation length 256
ROUND_TOLERANCE = 4  # 1/256 sample, the Farrow error near the band edge
AL_WEIGHTS = 5
UNRELATED_LEAD = 400  # cycles from the capture request to its tdd trigger
UNRELATED_FIRST = 4000  # scenario cycle of the first word of each unrelated capture


def engine_value(dut, name):
    return getattr(dut.u_align, name).value.to_signed()


class Scenario:
    """One channel's reference tap and its observation, precomputed per cycle."""

    def __init__(self, name, delay=0.0, gain=1.0, rms=0.25, band=0.18, noise=0.0, zero_obs=False,
                 zero_ref=False, loop_delay=40, horizon=HORIZON):
        rng = rng_for(name)
        tones = 24
        freq = np.array([rng.uniform(-band, band) for _ in range(tones)])
        phase = np.array([rng.uniform(0, 2 * math.pi) for _ in range(tones)])
        amp = np.array([rng.uniform(0.3, 1.0) for _ in range(tones)])
        amp *= rms / math.sqrt(np.sum(amp * amp))
        t = np.arange(horizon, dtype=np.float64)

        def signal(times):
            return np.exp(1j * (2 * np.pi * np.outer(times, freq) + phase)) @ amp

        x = signal(t)
        y = gain * signal(t - loop_delay - delay)
        if noise:
            noise_rng = np.random.default_rng(rng.randrange(1 << 30))
            y = y + noise * (noise_rng.standard_normal(horizon) + 1j * noise_rng.standard_normal(horizon))
        self.ref = np.stack([np.clip(np.round(x.real * 32768), -32768, 32767),
                             np.clip(np.round(x.imag * 32768), -32768, 32767)], axis=1).astype(int)
        self.obs = np.stack([np.clip(np.round(y.real * 8192), -8192, 8191),
                             np.clip(np.round(y.imag * 8192), -8192, 8191)], axis=1).astype(int)
        if zero_ref:
            self.ref[:] = 0
        if zero_obs:
            self.obs[:] = 0
        self.ref_list = [tuple(v) for v in self.ref.tolist()]
        self.obs_list = [tuple(v) for v in self.obs.tolist()]

    def tap(self, c):
        return self.ref_list[c] if c < len(self.ref_list) else (0, 0)

    def observation(self, c):
        return self.obs_list[c] if c < len(self.obs_list) else (0, 0)


def attach(bench, channel, scenario):
    bench.tap[channel] = scenario.tap
    bench.observation[channel] = scenario.observation


async def capture_and_read(bench, channel, length, trig_tdd=False):
    """Captures, checks the memories word by word against the driven cycles, returns them."""
    bench.keep_log = True
    request = bench.capture(channel, length, trig_tdd)
    status = await bench.wait(request)
    assert status == ST_OK, f"capture status {status}"
    words = length + model.CAP_MARGIN
    ref_words, obs_words = await bench.read_memories(words)
    ref, obs = model.capture_memories(ref_words, obs_words)
    taps = bench.tap_log[channel]
    c0 = next(c for c in sorted(taps) if c > request.accepted and taps[c][:2] == ref[0]
              and all(taps[c + a][:2] == ref[a] for a in range(words)))
    delay = bench.loop_delay[channel]
    for a in range(words):
        i, q, dest, valid = bench.obs_log[c0 + a + delay]
        assert (i, q) == obs[a], f"obs[{a}] {obs[a]} != driven {(i, q)}"
        assert valid and dest == channel
        assert taps[c0 + a][2] == 1
    bench.keep_log = False
    bench.tap_log.clear()
    bench.obs_log.clear()
    return ref, obs, c0, request


def within(value, expected, tolerance, what):
    assert abs(value - expected) <= tolerance, f"{what}: {value} vs {expected} (+-{tolerance})"


async def run_pass(bench, ref, obs, replica, alignment, count, lanes, basis_on_x=False, pairing=0,
                   check_replica=True):
    """One pass: stream and results bit-exact with the model; returns results and samples.

    pairing is the job's pairing in the PAIRING register format."""
    depth = bench.depth
    bench.stream_log.clear()
    request = bench.correlate(count, lanes, basis_on_x, pairing)
    results = await bench.wait(request)
    start = 4 - depth
    length = count + depth - 1 + model.BACK + model.LEAD
    expected_stream = model.stream(ref, obs, replica, alignment, start, length)
    got = bench.stream_log[:length]
    assert len(bench.stream_log) == length, f"{len(bench.stream_log)} stream samples, {length} asked"
    for position, ((_, x, r, y, last), (ex, er, ey)) in enumerate(zip(got, expected_stream)):
        assert (x, y) == (ex, ey), f"stream sample {position}: got x{x} y{y}, model x{ex} y{ey}"
        assert r == er or not check_replica, f"stream sample {position}: got r{r}, model r{er}"
        assert last == (position == length - 1)
    expected = model.pass_results(expected_stream, count, depth, bench.order, lanes, basis_on_x,
                                  bench.ep_peak, model.enabled_terms(pairing))
    for lane in range(4):
        assert results[lane] == expected[lane], \
            f"lane {lane} {lanes[lane]}: got {results[lane][0]:08x} {results[lane][1]:08x}, " \
            f"model {expected[lane][0]:08x} {expected[lane][1]:08x}"
    return results, expected_stream, request


async def align_case(bench, ref, obs, length, win, channel=1, corr_len=256, min_peak=0.5):
    request = bench.align(channel, win)
    status = await bench.wait(request)
    expected = model.align(ref, obs, length, corr_len, win, float_bits(min_peak), bench.ep_peak)
    bench.dut._log.info(f"align win {win}: status {status} in {request.done - request.accepted} cycles, "
                        f"model status {expected.status} lag {expected.lag} mu {expected.mu} "
                        f"gain {expected.gain}")
    assert status == expected.status, f"align status {status}, model {expected.status}"
    return expected, request


async def new_bench(dut, **settings):
    bench = ObsBench(dut, order=int(os.environ.get("OBS_POLY_ORDER", "5")),
                     depth=int(os.environ.get("OBS_MEMORY_DEPTH", "3")))
    await bench.start(**settings)
    return bench


# CAPTURE


@cocotb.test()
async def test_capture_tdd_trigger(dut):
    """tdd_on trigger, memory image word for word, window refused while capturing."""
    bench = await new_bench(dut, loop_delay=[20, 37], settle=[10, 50])
    scenario = Scenario("capture", delay=0.0, loop_delay=37)
    attach(bench, 1, scenario)
    tdd_on = 600
    bench.tdd[1] = lambda c: int(c >= tdd_on)
    bench.keep_log = True
    request = bench.capture(1, 64, trig_tdd=True)
    await bench.cycles(700)
    read = bench.window_read(5)
    data, err = await bench.wait(read)
    assert err == 1 and data == 0, "window read during a capture must fail with zero data"
    status = await bench.wait(request)
    assert status == ST_OK
    assert int(dut.orx_sel.value) == 1 and int(dut.orx_en.value) == 1
    ref_words, obs_words = await bench.read_memories(64 + model.CAP_MARGIN)
    ref, obs = model.capture_memories(ref_words, obs_words)
    for a in range(64 + model.CAP_MARGIN):
        assert ref[a] == scenario.tap(tdd_on + a), f"ref[{a}]"
        assert obs[a] == scenario.observation(tdd_on + a + 37), f"obs[{a}]"
    for c, sel, enabled in bench.orx_log:
        if c > request.accepted + 1:
            assert sel == 1 and enabled == 1


@cocotb.test()
async def test_capture_aborts(dut):
    """An observation gap, a foreign tag and a power-limit trip each abort with CAPTURE_ABORT."""
    bench = await new_bench(dut)
    scenario = Scenario("aborts")
    attach(bench, 0, scenario)
    for fault in ("gap", "tag", "plim"):
        request = bench.capture(0, 128)
        await bench.cycles(120)
        mark = bench.cycle
        if fault == "gap":
            bench.obs_valid = lambda c: int(c != mark + 5)
        elif fault == "tag":
            bench.obs_dest = lambda c: 1 if c == mark + 5 else 0
        else:
            bench.plim = lambda c: 1 if c == mark + 5 else 0
        status = await bench.wait(request)
        bench.obs_valid = lambda c: 1
        bench.obs_dest = None
        bench.plim = lambda c: 0
        assert status == ST_CAPTURE_ABORT, f"{fault}: status {status}"
    request = bench.align(0, 8)
    assert await bench.wait(request) == model.ST_NO_CAPTURE


# ALIGNMENT


@cocotb.test()
async def test_align_integer_edges(dut):
    """Integer delays at 0 and at +-win align; win+1 gives ALIGN_RANGE."""
    bench = await new_bench(dut)
    for delay in (0, 12, -12):
        scenario = Scenario(f"integer{delay}", delay=float(delay))
        attach(bench, 1, scenario)
        ref, obs, _, _ = await capture_and_read(bench, 1, 256)
        wins = (3,) if delay == 0 else (12, 11, 13)
        for win in wins:
            expected, _ = await align_case(bench, ref, obs, 256, win)
            if abs(delay) == win + 1:
                assert expected.status == ST_ALIGN_RANGE and abs(expected.lag) == win + 1
            else:
                assert expected.status == ST_OK and expected.lag == delay
                await run_pass(bench, ref, obs, ref, expected, 64,
                               [(model.LANE_EP, 0, 0), (model.LANE_R, 0, 0), (model.LANE_OFF, 0, 0),
                                (model.LANE_P, 1, 0)])


@cocotb.test()
async def test_align_far_outside(dut):
    """A delay far outside a small window fails on the edge lag or the normalised peak."""
    bench = await new_bench(dut)
    scenario = Scenario("far", delay=40.0)
    attach(bench, 1, scenario)
    ref, obs, _, _ = await capture_and_read(bench, 1, 256)
    expected, _ = await align_case(bench, ref, obs, 256, 4)
    assert expected.status == ST_ALIGN_RANGE
    expected, _ = await align_case(bench, ref, obs, 256, 4, min_peak=0.95)
    assert expected.status == ST_ALIGN_RANGE
    bench.configure(min_peak=-1.0)
    expected, _ = await align_case(bench, ref, obs, 256, 4, min_peak=-1.0)


@cocotb.test()
async def test_align_fraction_and_gain(dut):
    """Fractional delays, complex gain and phase; model bit-exact, truth within tolerance."""
    bench = await new_bench(dut)
    cases = ((5.25, 1.0), (-3.625, 0.8), (0.5, 1.3 * cmath.exp(0.7j)), (-0.3, 0.6 * cmath.exp(-2.2j)))
    for delay, gain in cases:
        scenario = Scenario(f"fraction{delay}", delay=delay, gain=gain, noise=0.0005)
        attach(bench, 1, scenario)
        ref, obs, _, _ = await capture_and_read(bench, 1, 512)
        expected, _ = await align_case(bench, ref, obs, 512, 8)
        assert expected.status == ST_OK
        truth = delay - expected.lag
        within(expected.mu / 256, truth, FRACTION_TOLERANCE, f"fraction of delay {delay}")
        g = complex(*expected.gain) / 1024
        within(abs(g), 4 / abs(gain), 0.05 * 4 / abs(gain), "gain magnitude")
        within(cmath.phase(g * gain), 0.0, 0.05, "gain phase")
        _, samples, _ = await run_pass(bench, ref, obs, ref, expected, 256,
                                       [(model.LANE_EP, 0, 0), (model.LANE_R, 0, 0),
                                        (model.LANE_R, 3, 4), (model.LANE_P, 2, 0)])
        # the aligned observation follows the aligned reference
        error = sum(abs(complex(*x) - complex(*y)) ** 2 for x, _, y in samples)
        power = sum(abs(complex(*x)) ** 2 for x, _, _ in samples)
        assert error < 0.01 * power, f"aligned error power {error / power:.4f}"


@cocotb.test()
async def test_align_fraction_probes(dut):
    """Fraction refinement at its edges: fractions near half a sample, and residuals without
    curvature from an observation that does not follow the reference."""
    bench = await new_bench(dut)
    for delay in (0.49, -0.51, 7.5):
        scenario = Scenario(f"half{delay}", delay=delay, gain=0.9, noise=0.0005)
        attach(bench, 1, scenario)
        ref, obs, _, _ = await capture_and_read(bench, 1, 256)
        expected, _ = await align_case(bench, ref, obs, 256, 8)
        assert expected.status == ST_OK
        dut._log.info(f"delay {delay}: coarse {expected.coarse}, mu {expected.mu}")
        within(expected.mu / 256, delay - expected.lag, FRACTION_TOLERANCE, f"fraction of delay {delay}")
        await run_pass(bench, ref, obs, ref, expected, 64, [(model.LANE_EP, 0, 0)] * 4)

    # Each capture starts on the same scenario cycle whatever the cycle counts of the jobs before it,
    # because only some captures of unrelated signals give residuals without curvature.
    flat = 0
    bench.configure(min_peak=-1.0)
    for number in range(6):
        reference = Scenario(f"unrelated ref {number}", rms=0.3)
        observation = Scenario(f"unrelated obs {number}", rms=0.3, noise=0.05)
        start = bench.cycle + UNRELATED_LEAD
        shift = UNRELATED_FIRST - start
        bench.tap[1] = lambda c, scenario=reference, shift=shift: scenario.tap(c + shift)
        bench.observation[1] = lambda c, scenario=observation, shift=shift: scenario.observation(c + shift)
        bench.tdd[1] = lambda c, start=start: int(c >= start)
        ref, obs, c0, _ = await capture_and_read(bench, 1, 128, trig_tdd=True)
        bench.tdd[1] = lambda c: 1
        assert c0 == start, f"capture started in cycle {c0}, placed for {start}"
        expected, _ = await align_case(bench, ref, obs, 128, 4, min_peak=-1.0)
        if expected.status != ST_OK:
            continue
        minus, centre, plus = expected.residuals
        flat += minus + plus - 2 * centre <= 0
        dut._log.info(f"unrelated {number}: coarse {expected.coarse}, mu {expected.mu}, curvature "
                      f"{minus + plus - 2 * centre}")
        await run_pass(bench, ref, obs, ref, expected, 64, [(model.LANE_EP, 0, 0)] * 4)
    assert flat, "no capture without curvature"


@cocotb.test()
async def test_align_probe_rounds(dut):
    """Wideband captures whose coarse fraction misses the delay by more than a probe step: every
    probe fraction the engine loads, round by round, against the model, the fraction against the
    true delay, and the cycles of a repeated round."""
    bench = await new_bench(dut)
    loaded = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            engine = dut.u_align
            if int(engine.state_q.value) == AL_WEIGHTS and int(engine.weight_step_q.value) == 0:
                loaded.append(engine.fraction_q.value.to_signed())

    # The envelope correlation of a wideband capture peaks low, so the peak limit is off.
    bench.configure(min_peak=-1.0)
    watcher = cocotb.start_soon(watch())
    cycles = {}
    for number, delay in enumerate((0.45, -0.45, 0.4, -0.4, 0.45, -0.45, 0.5, 0.35)):
        attach(bench, 1, Scenario(f"edge {number} {delay}", delay=delay, band=0.45, gain=0.9, noise=0.0005))
        ref, obs, _, _ = await capture_and_read(bench, 1, 256)
        loaded.clear()
        expected, request = await align_case(bench, ref, obs, 256, 8, min_peak=-1.0)
        assert expected.status == ST_OK
        truth = round((delay - expected.lag) * 256)
        rounds = len(expected.centres)
        dut._log.info(f"delay {delay}: coarse {expected.coarse}, centres {expected.centres}, "
                      f"mu {expected.mu}, true {truth}, {request.done - request.accepted} cycles")
        probes = [centre + step for centre in expected.centres
                  for step in (-model.PROBE_STEP, 0, model.PROBE_STEP)]
        assert loaded == probes + [expected.mu], f"probe fractions {loaded}, model {probes + [expected.mu]}"
        assert engine_value(dut, "coarse_q") == expected.coarse
        assert engine_value(dut, "centre_q") == expected.centres[-1]
        within(expected.mu, truth, ROUND_TOLERANCE, f"fraction of delay {delay}")
        if abs(expected.coarse - truth) > model.PROBE_STEP + ROUND_TOLERANCE:
            assert rounds > 1, "a coarse miss beyond the probe step kept one round"
        cycles.setdefault(rounds, []).append(request.done - request.accepted)
        await run_pass(bench, ref, obs, ref, expected, 64, [(model.LANE_EP, 0, 0)] * 4)
    watcher.cancel()

    assert max(cycles) >= 3, f"rounds seen {sorted(cycles)}"
    single = min(cycles[1])
    for rounds, spans in sorted(cycles.items()):
        for span in spans:
            per_round = (span - single) / (rounds - 1) if rounds > 1 else 0
            dut._log.info(f"{rounds} rounds: {span} cycles, {per_round:.0f} per repeated round")
            assert per_round <= ROUND_BUDGET, f"{per_round:.0f} cycles per repeated round"


@cocotb.test()
async def test_align_zero_capture(dut):
    """A zero observation and a zero reference both give ALIGN_RANGE."""
    bench = await new_bench(dut)
    for name, settings in (("zero_obs", dict(zero_obs=True)), ("zero_ref", dict(zero_ref=True))):
        scenario = Scenario(name, **settings)
        attach(bench, 1, scenario)
        ref, obs, _, _ = await capture_and_read(bench, 1, 64)
        expected, _ = await align_case(bench, ref, obs, 64, 8)
        assert expected.status == ST_ALIGN_RANGE


@cocotb.test()
async def test_align_abort(dut):
    """An abort in the middle of the search gives FAULT, and the next ALIGN is not disturbed by
    the bank that the peak search was working on."""
    bench = await new_bench(dut)
    scenario = Scenario("abort", delay=-60.3, gain=0.8)
    attach(bench, 1, scenario)
    ref, obs, _, _ = await capture_and_read(bench, 1, 256)
    for wait in (300, 1):
        request = bench.align(1, 64)
        while request.accepted is None:
            await bench.cycles(1)
        bench.align_abort_cycle = request.accepted + wait
        assert await bench.wait(request) == ST_FAULT
        await align_case(bench, ref, obs, 256, 8)
    expected, _ = await align_case(bench, ref, obs, 256, 64)
    assert expected.status == ST_OK and expected.lag in (-60, -61)
    await run_pass(bench, ref, obs, ref, expected, 32, [(model.LANE_EP, 0, 0)] * 4)


@cocotb.test()
async def test_reset_mid_capture(dut):
    """tready is low in every reset cycle; after reset the buffer is empty and a capture in the
    first cycle out of reset completes."""
    bench = await new_bench(dut)
    scenario = Scenario("reset", delay=1.0)
    attach(bench, 0, scenario)
    request = bench.capture(0, 512)
    await bench.cycles(200)
    start = bench.cycle + 2
    bench.reset_cycles = range(start, start + 5)
    bench.cap_queue.clear()
    await bench.cycles(5)
    while bench.cycle < start + 4:
        await bench.cycles(1)
    align = bench.align(0, 8)
    request = bench.capture(0, 64)
    assert await bench.wait(align) == model.ST_NO_CAPTURE
    assert align.accepted == start + 5
    status = await bench.wait(request)
    assert request.accepted == start + 5, f"capture accepted in cycle {request.accepted}"
    assert status == ST_OK
    for c, in_reset, ready in bench.ready_log:
        if in_reset or c == start + 5:
            assert ready == 0, f"tready high in cycle {c}, in reset or the first cycle after it"
        else:
            assert ready == 1, f"tready low out of reset in cycle {c}"


# CORRELATION


def replica_tables(rng, depth):
    tables = []
    for tap in range(depth):
        nodes = []
        for node in range(64):
            r = node / 63
            base = (1 << 15) if tap == 0 else 0
            gi = base + int(rng.uniform(-3000, 3000) * r) - (int(2500 * r * r) if tap == 0 else 0)
            gq = int(rng.uniform(-2000, 2000) * r)
            nodes.append((gi, gq))
        tables.append(nodes)
    return tables


@cocotb.test()
async def test_corr_passes(dut):
    """Every lane operation on both basis signals, with a loaded replica, bit-exact and near NumPy."""
    bench = await new_bench(dut)
    scenario = Scenario("corr", delay=2.4, gain=0.9 * cmath.exp(0.4j), rms=0.35, noise=0.001)
    attach(bench, 1, scenario)
    tables = replica_tables(rng_for("tables"), bench.depth)
    await bench.write_replica(tables)
    ref, obs, _, _ = await capture_and_read(bench, 1, 512)
    expected, _ = await align_case(bench, ref, obs, 512, 8)
    assert expected.status == ST_OK
    replica = model.replica_output(ref, tables, bench.depth)
    last = bench.order * bench.depth - 1
    passes = [
        [(model.LANE_R, 0, 0), (model.LANE_R, 0, 1), (model.LANE_R, 4, 9), (model.LANE_R, last, 13)],
        [(model.LANE_P, 0, 0), (model.LANE_P, 7, 0), (model.LANE_P, last, 0), (model.LANE_EP, 0, 0)],
        [(model.LANE_R, 2, 11), (model.LANE_OFF, 0, 0), (model.LANE_R, last, last),
         (model.LANE_P, 5, 0)],
    ]
    for basis_on_x in (False, True):
        for lanes in passes:
            results, samples, _ = await run_pass(bench, ref, obs, replica, expected, 400, lanes,
                                                 basis_on_x)
            check_against_float(samples, 400, bench.depth, bench.order, lanes, basis_on_x, results)


def peak_mask(x_al, ep_peak):
    """Samples that EP keeps: no |x_al| above EP_PEAK within two samples, in NumPy."""
    if ep_peak >= 1 << 15:
        return np.ones(len(x_al), dtype=bool)
    peak = np.abs(x_al * 32768) ** 2 > float(ep_peak) ** 2
    reach = model.PEAK_REACH
    near = np.convolve(peak, np.ones(2 * reach + 1), mode="full")[reach:reach + len(x_al)]
    return near == 0


def check_against_float(samples, count, depth, order, lanes, basis_on_x, results,
                        ep_peak=1 << 15):
    """The binary32 results against double sums of the same basis, within binary32 rounding."""
    sums = model.pass_sums(samples, count, depth, order, lanes, basis_on_x, ep_peak)
    for lane, ((re, im, shift, shift_im), (re_bits, im_bits)) in enumerate(zip(sums, results)):
        for exact, bits, s in ((re, re_bits, shift), (im, im_bits, shift_im)):
            value = exact * 2.0 ** (s - 30)
            got = model.binary32_value(bits)
            assert abs(got - value) <= abs(value) * 2.0 ** -24, f"lane {lane}: {got} vs {value}"
    # and the float basis in NumPy reproduces the sums to the fixed-point error
    s = np.array([complex(*(smp[0] if basis_on_x else smp[2])) for smp in samples]) / 32768
    r = np.minimum(np.abs(s), 1.0)
    q = [np.polyval([model.coefficient(k, l) for l in range(k, 0, -1)], r) for k in range(1, order + 1)]
    psi = [s * q[k] for k in range(order)]
    target = np.array([complex(*smp[1]) for smp in samples]) / 32768
    x_al = np.array([complex(*smp[0]) for smp in samples]) / 32768
    y_al = np.array([complex(*smp[2]) for smp in samples]) / 32768

    def column(j):
        k, m = divmod(j, depth)
        return psi[k][depth - 1 - m: depth - 1 - m + count]

    scale = float(np.sum(np.abs(x_al[depth - 1:]) ** 2))
    for lane, (op, a, b) in enumerate(lanes):
        if op == model.LANE_OFF:
            continue
        if op == model.LANE_R:
            reference = np.sum(np.conj(column(a)) * column(b))
        elif op == model.LANE_P:
            reference = np.sum(np.conj(column(a)) * target[depth - 1:])
        else:
            keep = peak_mask(x_al[depth - 1:], ep_peak)
            reference = complex(np.sum(np.abs(x_al[depth - 1:] - y_al[depth - 1:])[keep] ** 2),
                                np.sum(np.abs(x_al[depth - 1:])[keep] ** 2))
        got = complex(model.binary32_value(results[lane][0]), model.binary32_value(results[lane][1]))
        tolerance = 0.02 * scale + 0.01 * abs(reference)
        assert abs(got - reference) <= tolerance, f"lane {lane} {op}: {got} vs NumPy {reference}"


@cocotb.test()
async def test_pass_holds_buffer(dut):
    """A pass left running by an aborted solver job keeps the alignment engine busy for every read
    of its stream, refuses the window, and the capture, ALIGN and pass of another channel that
    follow it are bit-exact."""
    bench = await new_bench(dut)
    attach(bench, 1, Scenario("hold first", delay=3.3, gain=0.9))
    attach(bench, 0, Scenario("hold second", delay=-7.6, gain=1.1 * cmath.exp(0.3j), noise=0.0005))
    ref, obs, _, _ = await capture_and_read(bench, 1, 1024)
    expected, _ = await align_case(bench, ref, obs, 1024, 8)
    assert expected.status == ST_OK
    lanes = [(model.LANE_R, 0, 3), (model.LANE_P, 2, 0), (model.LANE_R, 1, 1), (model.LANE_EP, 0, 0)]

    reads = []
    unguarded = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            engine = dut.u_align
            if (int(engine.reading_q.value) and not int(engine.search_reads_q.value)
                    and not int(engine.gain_reads_q.value)):
                reads.append(bench.cycle)
                if not int(dut.align_busy.value):
                    unguarded.append(bench.cycle)

    watcher = cocotb.start_soon(watch())
    running = cocotb.start_soon(run_pass(bench, ref, obs, ref, expected, 1024, lanes))
    await bench.cycles(600)
    window = bench.window_read(100)
    data, err = await bench.wait(window)
    assert err == 1 and data == 0, "window read during the stream must fail with zero data"
    align = bench.align(1, 8)
    _, _, request = await running
    watcher.cancel()
    assert await bench.wait(align) == ST_OK
    dut._log.info(f"{len(reads)} stream reads, pass done in cycle {request.done}, "
                  f"next ALIGN accepted in cycle {align.accepted}")
    assert len(reads) == 1024 + bench.depth - 1 + 25, f"{len(reads)} stream reads"
    assert not unguarded, f"{len(unguarded)} reads with the alignment engine idle"
    assert align.accepted > reads[-1], "ALIGN accepted while the stream was reading"

    ref, obs, _, _ = await capture_and_read(bench, 0, 512)
    expected, _ = await align_case(bench, ref, obs, 512, 16, channel=0)
    assert expected.status == ST_OK
    await run_pass(bench, ref, obs, ref, expected, 512, lanes)


@cocotb.test()
async def test_full_scale_pass(dut):
    """A pass of the longest count with sums in the top bits of the accumulators.

    ALIGN measures a quiet observation, which gives a large gain. A second capture then records a
    loud observation, and the stream runs on it with the alignment of the first, so that y~
    saturates and every basis term is near 2^35. The gain pass covers the whole capture, so a
    loud part within one capture would pull the gain down instead.
    """
    bench = await new_bench(dut)
    quiet = Scenario("loud tail", delay=1.3, gain=0.05)
    attach(bench, 1, quiet)
    rng = rng_for("loud tail samples")
    loud = [tuple(rng.choice((-1, 1)) * rng.randint(2000, 8191) for _ in range(2)) for _ in range(HORIZON)]

    ref, obs, _, _ = await capture_and_read(bench, 1, MAX_COUNT)
    expected, _ = await align_case(bench, ref, obs, MAX_COUNT, 8)
    assert expected.status == ST_OK
    bench.observation[1] = lambda c: loud[c % HORIZON]
    ref, obs, _, _ = await capture_and_read(bench, 1, MAX_COUNT)
    lanes = [(model.LANE_EP, 0, 0), (model.LANE_R, 0, 0), (model.LANE_R, 0, 1), (model.LANE_P, 0, 0)]
    _, samples, _ = await run_pass(bench, ref, obs, ref, expected, MAX_COUNT, lanes)

    # A sum at or above 2^46 differs from its sign bit in the next bit down
    sums = model.pass_sums(samples, MAX_COUNT, bench.depth, bench.order, lanes, False, bench.ep_peak)
    largest = max(abs(value) for re, im, _, _ in sums for value in (re, im))
    dut._log.info(f"largest sum 2^{math.log2(largest):.2f}")
    assert largest >= 2**46, f"largest sum 2^{math.log2(largest):.2f}, the stimulus is too quiet"


# CYCLE COUNTS


@cocotb.test()
async def test_cycle_counts(dut):
    """ALIGN of 131 lags over 256 samples on a capture of 1024, and 34 back-to-back passes of 1024
    samples."""
    bench = await new_bench(dut)
    scenario = Scenario("cycles", delay=-30.4, gain=0.7, noise=0.0005)
    attach(bench, 1, scenario)
    ref, obs, _, _ = await capture_and_read(bench, 1, 1024)
    expected, request = await align_case(bench, ref, obs, 1024, 64)
    assert expected.status == ST_OK and expected.lag in (-30, -31)
    align_cycles = request.done - request.accepted
    dut._log.info(f"ALIGN win 64, correlation length 256: {align_cycles} cycles")

    lanes = [(model.LANE_R, 0, 1), (model.LANE_R, 2, 3), (model.LANE_P, 4, 0), (model.LANE_EP, 0, 0)]
    bench.stream_log.clear()
    requests = [bench.correlate(1024, lanes) for _ in range(34)]
    for request in requests:
        await bench.wait(request)
    first = requests[0].accepted
    total = requests[-1].done - first
    dut._log.info(f"34 passes of 1024 samples: {total} cycles, {total / 34:.1f} per pass")
    samples = model.stream(ref, obs, ref, expected, 4 - bench.depth, 1024 + bench.depth - 1)
    expected_results = model.pass_results(samples, 1024, bench.depth, bench.order, lanes, False,
                                          bench.ep_peak)
    for request in requests:
        assert request.result == expected_results
    assert align_cycles <= ALIGN_BUDGET, f"ALIGN took {align_cycles} cycles"
    assert total <= 37000, f"passes took {total} cycles"
