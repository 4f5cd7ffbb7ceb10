import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

import obs_model as model
from obs_bench import CLOCK_PS, SETTLE_PS, ObsBench, float_bits
from test_obs import ST_OK, Scenario, capture_and_read

LENGTH = 64  # shortest capture, so that each reset point costs one short ALIGN
WIN = 8
EP_PEAK = 0x4000  # leaves out about a quarter of the samples of the final gain pass
MIN_PEAK = 0.5
PASS_MARGIN = 3  # cycles swept before the final gain pass reads and after its sums are valid

# Registers that reset clears, by unit
ALIGN_RESET = (
    "state_q", "reading_q", "search_reads_q", "gain_reads_q", "peak_reads_q", "sums_pending_q",
    "outstanding_q", "div_busy_q", "aligned_q", "seq_q", "round_q", "flag_search_q", "flag_gain_q",
    "flag_peaks_q", "flag_output_q", "flag_first_q", "flag_last_q", "drain_q",
)
STREAM_RESET = (
    "output_q", "last_q", "gain_q", "peaks_q", "sum_step_q", "sum_first_q", "sum_last_q",
    "sum_open_q", "sum_peaks_q", "pair_step_q", "pair_first_q", "pair_last_q", "pair_peaks_q",
    "late_step_q", "late_first_q", "late_last_q", "sums_valid", "peak_limit_q", "peak_square_q",
    "peak_off_q", "peak_q", "peak_history_q",
)


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def anchor(bench, channel, scenario):
    """Restarts the scenario at the current cycle, so that every capture records the same samples."""
    origin = bench.cycle
    bench.tap[channel] = lambda c: scenario.tap(c - origin)
    bench.observation[channel] = lambda c: scenario.observation(c - origin)


async def settled(bench, cycle):
    """Returns in the given bench cycle, with the registers of the last rising edge readable. A
    request made here would miss the cycle's drive, so the caller waits for a rising edge first."""
    while True:
        await FallingEdge(bench.dut.clk)
        await ReadOnly()
        if bench.cycle >= cycle:
            return


def stored_alignment(dut):
    align = dut.u_align
    weights = int(align.weight_q.value)
    return dict(
        lag=align.lag_q.value.to_signed(),
        base_shift=int(align.base_shift_q.value),
        weights=tuple(signed((weights >> (18 * k)) & 0x3FFFF, 18) for k in range(4)),
        gain=(align.gain_re_q.value.to_signed(), align.gain_im_q.value.to_signed()),
    )


def check_alignment(dut, expected, what):
    got = stored_alignment(dut)
    want = dict(lag=expected.lag, base_shift=expected.base_shift, weights=tuple(expected.weights),
                gain=tuple(expected.gain))
    assert got == want, f"{what}: stored alignment {got}, model {want}"


def reset_state_errors(dut):
    errors = []
    for unit, names in ((dut.u_align, ALIGN_RESET), (dut.u_align.u_stream, STREAM_RESET)):
        for name in names:
            value = int(getattr(unit, name).value)
            if value != 0:
                errors.append(f"{name} {value:#x}")
    for port, value in (("align_ready", 1), ("align_busy", 0), ("align_done", 0), ("cap_ready", 1),
                        ("cap_busy", 0), ("cap_done", 0)):
        if int(getattr(dut, port).value) != value:
            errors.append(f"{port} {int(getattr(dut, port).value)}")
    return errors


class Aligner:
    """Capture and ALIGN of channel 1 with the model's alignment of every distinct capture."""

    def __init__(self, bench, scenario):
        self.bench = bench
        self.scenario = scenario
        self.models = {}
        self.cycles = None

    async def capture(self):
        anchor(self.bench, 1, self.scenario)
        ref, obs, _, _ = await capture_and_read(self.bench, 1, LENGTH)
        self.memories = (ref, obs)

    async def align(self, what):
        ref, obs = self.memories
        key = (tuple(ref), tuple(obs))
        request = self.bench.align(1, WIN)
        status = await self.bench.wait(request)
        if key not in self.models:
            self.models[key] = model.align(ref, obs, LENGTH, LENGTH, WIN, float_bits(MIN_PEAK),
                                           self.bench.ep_peak)
        expected = self.models[key]
        assert status == expected.status == ST_OK, f"{what}: status {status}, model {expected.status}"
        check_alignment(self.bench.dut, expected, what)

        # Every ALIGN of the same capture takes as long, so a reset point counted from the
        # acceptance falls in the same cycle of the final gain pass each time.
        cycles = request.done - request.accepted
        if self.cycles is None:
            self.cycles = cycles
        assert cycles == self.cycles, f"{what}: ALIGN took {cycles} cycles, the first {self.cycles}"


async def final_gain_pass(bench, request):
    """Cycles, counted from the ALIGN's acceptance, from the first read of its final gain pass to
    the pulse that marks its sums valid."""
    dut = bench.dut
    first = None
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        if request.accepted is None:
            continue
        if first is None and int(dut.u_align.reading_q.value) and int(dut.u_align.peak_reads_q.value):
            first = bench.cycle - request.accepted
        if first is not None and int(dut.u_align.u_stream.sums_valid.value):
            return first, bench.cycle - request.accepted


@cocotb.test()
async def test_short_reset_in_gain_pass(dut):
    """Resets of one and two cycles at every cycle of the final gain pass of an ALIGN, each followed
    by the reset state, a capture and an ALIGN exact against the model."""
    bench = ObsBench(dut)
    await bench.start(corr_len=LENGTH, ep_peak=EP_PEAK)
    aligner = Aligner(bench, Scenario("short reset", delay=2.4, gain=0.8, rms=0.3, horizon=4000))
    await aligner.capture()
    await aligner.align("ALIGN before the resets")

    request = bench.align(1, WIN)
    first, last = await final_gain_pass(bench, request)
    assert await bench.wait(request) == ST_OK
    assert request.done - request.accepted == aligner.cycles
    dut._log.info(f"final gain pass reads from cycle {first} of the ALIGN, sums valid in cycle {last}")

    points = range(first - PASS_MARGIN, last + PASS_MARGIN + 1)
    for length in (1, 2):
        for point in points:
            what = f"reset of {length} in cycle {point} of the ALIGN"
            request = bench.align(1, WIN)
            while request.accepted is None:
                await bench.cycles(1)
            start = request.accepted + point
            bench.reset_cycles = range(start, start + length)
            await settled(bench, start + length)
            errors = reset_state_errors(dut)
            assert not errors, f"{what}: not as reset leaves it: {', '.join(errors)}"
            await RisingEdge(dut.clk)
            await aligner.capture()
            await aligner.align(what)
        dut._log.info(f"{len(points)} resets of {length} cycles, each followed by an exact ALIGN")
    assert len(aligner.models) == 1, f"{len(aligner.models)} distinct captures of one scenario"


@cocotb.test()
async def test_one_cycle_reset_at_power_up(dut):
    """One reset cycle after power-up leaves every unit ready, and a capture and ALIGN are exact."""
    bench = ObsBench(dut)
    dut.rst_n.value = 0
    bench.configure(corr_len=LENGTH, ep_peak=EP_PEAK)
    for name in ("cap_req", "cap_abort", "align_req", "align_abort", "solve_busy", "tap_valid",
                 "plim_trip", "s_axis_obs_tvalid", "win_req", "tbl_valid", "pass_req"):
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, period_high=1357, unit="ps").start(start_high=False))
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    await ReadOnly()
    errors = reset_state_errors(dut)
    assert not errors, f"not as reset leaves it: {', '.join(errors)}"
    await Timer(SETTLE_PS, unit="ps")
    dut.rst_n.value = 1
    cocotb.start_soon(bench.loop())
    aligner = Aligner(bench, Scenario("power-up", delay=-1.7, gain=0.9, rms=0.3, horizon=4000))
    await aligner.capture()
    await aligner.align("ALIGN after power-up")
