"""LMS passes of the correlator against the stream model and the gain-table envelope."""

import cmath
import os

import numpy as np

import cocotb

import obs_model as model
from model.mag import envelope
from obs_bench import ObsBench, Request, rng_for, signed
from test_obs import Scenario, align_case, attach, capture_and_read, run_pass

LUT_NODES = int(os.environ.get("OBS_LUT_NODES", "32"))
FIRST_PUSH_CYCLES = 60  # accept to first push
FRAC_ONE = 4096
NO_LANES = [(model.LANE_OFF, 0, 0)] * 4


class LmsBench(ObsBench):
    """The observation bench with LMS pass requests and a log of every push and done."""

    def __init__(self, dut, **settings):
        super().__init__(dut, **settings)
        self.push_log = []
        self.done_log = []

    async def start(self, **settings):
        self.dut.pass_lms.value = 0
        self.dut.pass_first.value = 0
        await super().start(**settings)

    def lms(self, first, count):
        request = Request(dict(count=count, lanes=NO_LANES, basis_on_x=0, lms=1, first=first))
        self.pass_queue.append(request)
        return request

    def drive_requests(self):
        super().drive_requests()
        fields = self.pass_queue[0].fields if self.pass_queue else {}
        self.dut.pass_lms.value = fields.get("lms", 0)
        self.dut.pass_first.value = fields.get("first", 0)

    def sample_outputs(self, c):
        super().sample_outputs(c)
        if c in self.reset_cycles:
            return
        dut = self.dut
        if int(dut.pass_sample_valid.value):
            x = (signed(int(dut.pass_sample_x_i.value), 18), signed(int(dut.pass_sample_x_q.value), 18))
            e = (signed(int(dut.pass_sample_e_i.value), 19), signed(int(dut.pass_sample_e_q.value), 19))
            self.push_log.append((c, (x, e, int(dut.pass_sample_node.value),
                                      int(dut.pass_sample_frac.value))))
        if int(dut.pass_done.value):
            self.done_log.append(c)


async def new_bench(dut, **settings):
    bench = LmsBench(dut, order=int(os.environ.get("OBS_POLY_ORDER", "5")),
                     depth=int(os.environ.get("OBS_MEMORY_DEPTH", "3")))
    await bench.start(**settings)
    return bench


# REFERENCE


def expected_pushes(ref, obs, alignment, first, count):
    """Stream samples of n = first .. first + count - 1 and the push each one must give."""
    samples = model.stream(ref, obs, ref, alignment, first + model.STREAM_LEAD, count)
    x = np.array([sample[0] for sample in samples], dtype=np.int64)
    y = np.array([sample[2] for sample in samples], dtype=np.int64)
    node, frac = envelope(np.clip(x[:, 0], -32768, 32767), np.clip(x[:, 1], -32768, 32767), LUT_NODES)
    pushes = [((int(xs[0]), int(xs[1])), (int(xs[0] - ys[0]), int(xs[1] - ys[1])), int(k), int(f))
              for xs, ys, k, f in zip(x, y, node, frac)]
    return samples, pushes


def check_pushes(got, expected, what):
    assert len(got) == len(expected), f"{what}: {len(got)} pushes, {len(expected)} asked"
    for position, ((cycle, push), want) in enumerate(zip(got, expected)):
        assert push == want, f"{what}, sample {position} (cycle {cycle}): got {push}, model {want}"


def check_lms_pass(bench, request, pushes, expected, what):
    """Pushes bit-exact and one per cycle, done one cycle after the last, zero results."""
    check_pushes(pushes, expected, what)
    cycles = [cycle for cycle, _ in pushes]
    assert cycles == list(range(cycles[0], cycles[0] + len(cycles))), f"{what}: pushes not back to back"
    assert request.accepted < cycles[0] and cycles[-1] < request.done, f"{what}: pushes outside the pass"
    assert request.done == cycles[-1] + 1, \
        f"{what}: done in cycle {request.done}, last push in cycle {cycles[-1]}"
    assert request.result == [(0, 0)] * 4, f"{what}: results {request.result} of an LMS pass"
    assert cycles[0] - request.accepted <= FIRST_PUSH_CYCLES, \
        f"{what}: first push {cycles[0] - request.accepted} cycles after accept"


async def run_lms(bench, ref, obs, alignment, first, count):
    """One LMS pass on its own, stream and pushes against the model."""
    bench.stream_log.clear()
    bench.push_log.clear()
    request = bench.lms(first, count)
    await bench.wait(request)
    samples, expected = expected_pushes(ref, obs, alignment, first, count)
    what = f"LMS pass first {first} count {count}"
    assert len(bench.stream_log) == count, f"{what}: {len(bench.stream_log)} stream samples"
    for position, ((_, x, _, y, last), (want_x, _, want_y)) in enumerate(zip(bench.stream_log, samples)):
        assert (x, y) == (want_x, want_y), f"{what}: stream sample {position}"
        assert last == (position == count - 1)
    check_lms_pass(bench, request, bench.push_log, expected, what)
    return request, expected


async def aligned_capture(bench, scenario, length, win=8):
    attach(bench, 1, scenario)
    ref, obs, _, _ = await capture_and_read(bench, 1, length)
    alignment, _ = await align_case(bench, ref, obs, length, win)
    assert alignment.status == model.ST_OK
    return ref, obs, alignment


# TESTS


@cocotb.test()
async def test_lms_blocks(dut):
    """Single samples, blocks inside the capture and at both of its ends, and one whole pass."""
    bench = await new_bench(dut)
    length = 512
    scenario = Scenario("lms blocks", delay=2.6, gain=0.85 * cmath.exp(0.5j), rms=0.4, noise=0.002)
    ref, obs, alignment = await aligned_capture(bench, scenario, length)
    cases = [(0, 1), (0, 16), (123, 16), (200, 1), (301, 37), (length - 16, 16), (length - 1, 1),
             (length - 5, 5), (0, length)]
    for first, count in cases:
        request, _ = await run_lms(bench, ref, obs, alignment, first, count)
        pushes = [cycle for cycle, _ in bench.push_log]
        dut._log.info(f"LMS first {first} count {count}: first push {pushes[0] - request.accepted} "
                      f"cycles after accept, {count} pushes in {pushes[-1] - pushes[0] + 1} cycles, "
                      f"done {request.done - request.accepted} cycles after accept")


@cocotb.test()
async def test_lms_full_scale(dut):
    """x_al at and above full scale takes node N-2 with fraction 4096, and x_al beyond 16 bits is
    saturated before the envelope as the gain table does."""
    bench = await new_bench(dut)
    length = 256
    scenario = Scenario("lms full scale", delay=-1.45, gain=0.9, rms=0.95, noise=0.001)
    ref, obs, alignment = await aligned_capture(bench, scenario, length)
    _, expected = expected_pushes(ref, obs, alignment, 0, length)
    clamped = sum(node == LUT_NODES - 2 and frac == FRAC_ONE for _, _, node, frac in expected)
    beyond = sum(any(not -32768 <= part <= 32767 for part in x) for x, _, _, _ in expected)
    dut._log.info(f"{clamped} samples at or above full scale, {beyond} beyond 16 bits")
    assert clamped >= 10 and beyond >= 1, "the stimulus does not reach full scale"
    await run_lms(bench, ref, obs, alignment, 0, length)
    for first in (17, 100, length - 16):
        await run_lms(bench, ref, obs, alignment, first, 16)


@cocotb.test()
async def test_lms_back_to_back(dut):
    """Two LMS passes in flight at once, and LMS passes right behind and ahead of correlation
    passes, with every push, done and sum in order."""
    bench = await new_bench(dut)
    length = 384
    scenario = Scenario("lms back to back", delay=4.2, gain=1.1 * cmath.exp(-0.8j), rms=0.3,
                        noise=0.001)
    ref, obs, alignment = await aligned_capture(bench, scenario, length)

    blocks = [(0, 16), (16, 16), (32, 16), (length - 16, 16), (length - 3, 3), (5, 1)]
    bench.push_log.clear()
    bench.done_log.clear()
    requests = [bench.lms(first, count) for first, count in blocks]
    for request in requests:
        await bench.wait(request)
    position = 0
    for (first, count), request in zip(blocks, requests):
        _, expected = expected_pushes(ref, obs, alignment, first, count)
        check_lms_pass(bench, request, bench.push_log[position:position + count], expected,
                       f"back-to-back LMS pass first {first} count {count}")
        position += count
    assert position == len(bench.push_log), f"{len(bench.push_log) - position} pushes too many"
    assert bench.done_log == [request.done for request in requests]
    for earlier, later in zip(requests, requests[1:]):
        assert later.accepted < earlier.done, \
            f"pass accepted in cycle {later.accepted}, the one before it done in {earlier.done}"
    gaps = [later.accepted - earlier.accepted for earlier, later in zip(requests, requests[1:])]
    dut._log.info(f"back-to-back LMS passes of 16: accepted {gaps[:3]} cycles apart")

    # correlation pass, LMS pass, correlation pass, all queued at once
    lanes = [(model.LANE_EP, 0, 0), (model.LANE_R, 0, 1), (model.LANE_P, 2, 0), (model.LANE_R, 3, 3)]
    bench.push_log.clear()
    bench.done_log.clear()
    corr_count = 64
    mixed = [bench.correlate(corr_count, lanes), bench.lms(40, 16), bench.correlate(corr_count, lanes),
             bench.lms(length - 1, 1)]
    for request in mixed:
        await bench.wait(request)
    assert bench.done_log == [request.done for request in mixed], "dones out of pass order"
    depth = bench.depth
    samples = model.stream(ref, obs, ref, alignment, 4 - depth, corr_count + depth - 1)
    sums = model.pass_results(samples, corr_count, depth, bench.order, lanes, False)
    for request in (mixed[0], mixed[2]):
        assert request.result == sums, f"correlation results {request.result}, model {sums}"
    _, first_block = expected_pushes(ref, obs, alignment, 40, 16)
    _, last_sample = expected_pushes(ref, obs, alignment, length - 1, 1)
    check_lms_pass(bench, mixed[1], bench.push_log[:16], first_block, "LMS pass after a correlation pass")
    check_lms_pass(bench, mixed[3], bench.push_log[16:], last_sample, "LMS pass after a correlation pass")
    for earlier, later in zip(mixed, mixed[1:]):
        assert later.accepted < earlier.done, "passes of mixed kinds not overlapped"

    # and a correlation pass on its own is unchanged after them
    await run_pass(bench, ref, obs, ref, alignment, 100, lanes)


@cocotb.test()
async def test_lms_reset(dut):
    """A reset in the middle of an LMS pass ends its pushes, and a pass after a new capture runs."""
    bench = await new_bench(dut)
    scenario = Scenario("lms reset", delay=-2.3, gain=0.7, rms=0.35, noise=0.001)
    ref, obs, alignment = await aligned_capture(bench, scenario, 256)
    bench.push_log.clear()
    request = bench.lms(0, 200)
    limit = bench.cycle + 1000
    while len(bench.push_log) < 50 and bench.cycle < limit:
        await bench.cycles(1)
    assert len(bench.push_log) >= 50, "no pushes from the LMS pass"
    start = bench.cycle + 2
    bench.reset_cycles = range(start, start + 3)
    await bench.cycles(4)
    pushes = len(bench.push_log)
    await bench.cycles(100)
    assert len(bench.push_log) == pushes, "pushes after reset"
    assert request.done is None, "done of a pass cut by reset"
    assert int(dut.pass_ready.value) == 1, "correlator not ready after reset"

    scenario = Scenario("lms after reset", delay=1.7, gain=0.9, rms=0.35, noise=0.001)
    ref, obs, alignment = await aligned_capture(bench, scenario, 128)
    await run_lms(bench, ref, obs, alignment, 10, 16)
    await run_lms(bench, ref, obs, alignment, 127, 1)


@cocotb.test()
async def test_lms_random_blocks(dut):
    """Random first and count over a capture of 1024, one sweep of blocks of 16 kept two in flight."""
    bench = await new_bench(dut)
    length = 1024
    scenario = Scenario("lms sweep", delay=-6.8, gain=0.95 * cmath.exp(1.2j), rms=0.3, noise=0.001)
    ref, obs, alignment = await aligned_capture(bench, scenario, length, win=16)
    rng = rng_for("lms random blocks")
    for _ in range(12):
        count = rng.choice((1, 2, 15, 16, 17, rng.randint(1, 300)))
        first = rng.randint(0, length - count)
        await run_lms(bench, ref, obs, alignment, first, count)

    block = 16
    bench.push_log.clear()
    blocks = [(first, min(block, length - first)) for first in range(0, length, block)]
    requests = [bench.lms(first, count) for first, count in blocks]
    for request in requests:
        await bench.wait(request)
    _, expected = expected_pushes(ref, obs, alignment, 0, length)
    check_pushes(bench.push_log, expected, "sweep of blocks")
    total = requests[-1].done - requests[0].accepted
    dut._log.info(f"sweep of {len(blocks)} blocks of {block}: {total} cycles, "
                  f"{total / len(blocks):.1f} per block")
