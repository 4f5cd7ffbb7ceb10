import cocotb
from cocotb.triggers import RisingEdge

import obs_model as model
from test_obs import (
    ST_FAULT, ST_OK, Scenario, align_case, attach, capture_and_read, new_bench, run_pass,
)

AL_GAIN_WAIT = 7
DRAIN_CYCLES = 8  # reads of an aborted ALIGN leaving the pipeline


def gain_of(dut):
    def s18(v):
        return v - (1 << 18) if v & (1 << 17) else v
    return s18(int(dut.u_align.gain_re_q.value)), s18(int(dut.u_align.gain_im_q.value))


@cocotb.test()
async def test_abort_in_gain_pass(dut):
    """An ALIGN aborted in its gain pass must not disturb the gain of the next ALIGN."""
    bench = await new_bench(dut)
    scenario = Scenario("abort", delay=-3.3, gain=0.8)
    attach(bench, 1, scenario)
    ref, obs, _, _ = await capture_and_read(bench, 1, 256)

    expected, _ = await align_case(bench, ref, obs, 256, 8)
    assert expected.status == ST_OK
    clean = gain_of(dut)
    dut._log.info(f"gain of a clean ALIGN {clean}, model {expected.gain}")

    request = bench.align(1, 8)
    while int(dut.u_align.state_q.value) != AL_GAIN_WAIT:
        await bench.cycles(1)
    await bench.cycles(150)
    bench.align_abort_cycle = bench.cycle + 1
    assert await bench.wait(request) == ST_FAULT
    dut._log.info(f"aborted in the gain pass, cycle {bench.align_abort_cycle}, "
                  f"sum_open_q {int(dut.u_align.u_stream.sum_open_q.value)}")

    again, _ = await align_case(bench, ref, obs, 256, 8)
    after = gain_of(dut)
    dut._log.info(f"gain of the ALIGN after the abort {after}, model {again.gain}")
    assert after == clean, f"gain {after} after an aborted gain pass, {clean} before"
    await run_pass(bench, ref, obs, ref, again, 32, [(model.LANE_EP, 0, 0)] * 4)


@cocotb.test()
async def test_abort_in_gain_pass_other_channel(dut):
    """The partial gain sums of an aborted ALIGN of channel 1 enter the next ALIGN of channel 0."""
    bench = await new_bench(dut)
    attach(bench, 1, Scenario("abort", delay=-3.3, gain=0.8))
    attach(bench, 0, Scenario("other", delay=2.6, gain=0.25))
    ref, obs, _, _ = await capture_and_read(bench, 1, 256)

    request = bench.align(1, 8)
    while int(dut.u_align.state_q.value) != AL_GAIN_WAIT:
        await bench.cycles(1)
    await bench.cycles(250)
    bench.align_abort_cycle = bench.cycle + 1
    assert await bench.wait(request) == ST_FAULT

    ref0, obs0, _, _ = await capture_and_read(bench, 0, 256)
    expected, _ = await align_case(bench, ref0, obs0, 256, 8, channel=0)
    got = gain_of(dut)
    dut._log.info(f"channel 0 gain {got}, model {expected.gain}")
    assert got == tuple(expected.gain), f"channel 0 gain {got}, model {expected.gain}"


@cocotb.test()
async def test_abort_drain_holds_ready(dut):
    """ALIGN is not ready for the eight cycles after an abort that stops the search reads."""
    bench = await new_bench(dut)
    attach(bench, 1, Scenario("drain", delay=-60.3, gain=0.8))
    ref, obs, _, _ = await capture_and_read(bench, 1, 256)

    request = bench.align(1, 64)
    while request.accepted is None:
        await bench.cycles(1)
    await bench.cycles(300)
    bench.align_abort_cycle = bench.cycle + 1

    # Values at the rising edge are those of the cycle that the loop counted at the falling edge
    seen = {}
    while bench.cycle < bench.align_abort_cycle + DRAIN_CYCLES + 4:
        await RisingEdge(dut.clk)
        seen[bench.cycle] = (int(dut.u_align.reading_q.value), int(dut.align_ready.value))
    assert await bench.wait(request) == ST_FAULT

    abort = bench.align_abort_cycle
    assert seen[abort][0] == 1, "the search was not reading when the abort came"
    for cycle in range(abort + 1, abort + DRAIN_CYCLES + 1):
        assert seen[cycle][1] == 0, f"ALIGN ready {cycle - abort} cycles after the abort"
    expected, _ = await align_case(bench, ref, obs, 256, 64)
    assert expected.status == ST_OK
