"""Bit-exact checks of hdp_fma against softfloat's f32_mulAdd, one vector per clock."""

import os
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from fp_vectors import VectorSource, directed_vectors, ref_fma, same_result

RANDOM_VECTORS = int(os.environ.get("FMA_VECTORS", "40000"))
SEED = int(os.environ.get("FMA_SEED", "20240611"))
LAT_FMA = 7


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2713, period_high=1357, unit="ps").start())
    dut.rst_n.value = 0
    dut.fma_in_valid.value = 0
    dut.cfma_in_valid.value = 0
    dut.fma_a.value = 0
    dut.fma_b.value = 0
    dut.fma_c.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def stream(dut, vectors, gap_every=0):
    """Drives one vector per clock (with optional idle cycles) and checks every result."""
    expected = deque()
    mismatches = []
    checked = 0
    cycle = 0
    pending = list(vectors)
    index = 0
    while index < len(pending) or expected:
        await FallingEdge(dut.clk)
        cycle += 1

        if int(dut.fma_out_valid.value):
            a, b, c, want, sent = expected.popleft()
            assert cycle - sent == LAT_FMA, f"latency {cycle - sent}, expected {LAT_FMA}"
            got = int(dut.fma_y.value)
            checked += 1
            if not same_result(got, want):
                mismatches.append((a, b, c, got, want))

        idle = gap_every and cycle % gap_every == 0
        if index < len(pending) and not idle:
            a, b, c = pending[index]
            index += 1
            dut.fma_a.value = a
            dut.fma_b.value = b
            dut.fma_c.value = c
            dut.fma_in_valid.value = 1
            expected.append((a, b, c, ref_fma(a, b, c), cycle))
        else:
            dut.fma_in_valid.value = 0
    return checked, mismatches


def report(dut, checked, mismatches):
    for a, b, c, got, want in mismatches[:20]:
        dut._log.error(f"a={a:08x} b={b:08x} c={c:08x} got={got:08x} want={want:08x}")
    assert checked > 0, "no result was checked"
    assert not mismatches, f"{len(mismatches)} of {checked} results differ from softfloat"
    dut._log.info(f"{checked} results match softfloat")


@cocotb.test()
async def directed_corners(dut):
    await start(dut)
    checked, mismatches = await stream(dut, directed_vectors())
    report(dut, checked, mismatches)


@cocotb.test()
async def random_classes(dut):
    await start(dut)
    source = VectorSource(SEED)
    vectors = [source.draw() for _ in range(RANDOM_VECTORS)]
    checked, mismatches = await stream(dut, vectors)
    assert checked == RANDOM_VECTORS
    report(dut, checked, mismatches)


@cocotb.test()
async def result_coverage(dut):
    """Every result class of the stimulus plan must actually occur in the random stream."""
    source = VectorSource(SEED + 1)
    seen = Counter()
    vectors = [source.draw() for _ in range(RANDOM_VECTORS // 4)]
    for a, b, c in vectors:
        result = ref_fma(a, b, c)
        exponent = (result >> 23) & 0xFF
        fraction = result & 0x7FFFFF
        if exponent == 0 and fraction == 0:
            seen["zero+" if result == 0 else "zero-"] += 1
        elif exponent == 0:
            seen["subnormal"] += 1
        elif exponent == 0xFF and fraction == 0:
            seen["infinity"] += 1
        elif exponent == 0xFF:
            seen["nan"] += 1
        else:
            seen["normal"] += 1
    await start(dut)
    checked, mismatches = await stream(dut, vectors, gap_every=7)
    report(dut, checked, mismatches)
    dut._log.info(f"result classes: {dict(seen)}")
    for name in ("zero+", "zero-", "subnormal", "infinity", "nan", "normal"):
        assert seen[name] > 0, f"no {name} result in the stream"


@cocotb.test()
async def reset_flushes_valid(dut):
    """A reset in mid-stream drops every result still in flight."""
    await start(dut)
    source = VectorSource(SEED + 2)
    for _ in range(3):
        await FallingEdge(dut.clk)
        a, b, c = source.draw()
        dut.fma_a.value = a
        dut.fma_b.value = b
        dut.fma_c.value = c
        dut.fma_in_valid.value = 1
    await FallingEdge(dut.clk)
    dut.fma_in_valid.value = 0
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(LAT_FMA + 2):
        await FallingEdge(dut.clk)
        assert int(dut.fma_out_valid.value) == 0, "a result survived the reset"
