"""Checks hdp_cfma against the four softfloat FMAs it is defined by, one operation per clock."""

import os
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from fp_vectors import VectorSource, neg, ref_fma, same_result

RANDOM_VECTORS = int(os.environ.get("CFMA_VECTORS", "10000"))
SEED = int(os.environ.get("FMA_SEED", "20240611"))
LAT_CFMA = 14


def ref_cfma(a, b, c, conj):
    ar, ai = a
    br, bi = b
    cr, ci = c
    if conj:
        re = ref_fma(ai, bi, ref_fma(ar, br, cr))
        im = ref_fma(neg(ai), br, ref_fma(ar, bi, ci))
    else:
        re = ref_fma(neg(ai), bi, ref_fma(ar, br, cr))
        im = ref_fma(ai, br, ref_fma(ar, bi, ci))
    return re, im


def pack(value):
    re, im = value
    return (im << 32) | re


@cocotb.test()
async def random_complex(dut):
    cocotb.start_soon(Clock(dut.clk, 2713, period_high=1357, unit="ps").start())
    dut.rst_n.value = 0
    dut.cfma_in_valid.value = 0
    dut.fma_in_valid.value = 0
    dut.cfma_conj_a.value = 0
    dut.cfma_a.value = 0
    dut.cfma_b.value = 0
    dut.cfma_c.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    source = VectorSource(SEED + 10)
    expected = deque()
    mismatches = []
    checked = 0
    cycle = 0
    sent = 0
    while sent < RANDOM_VECTORS or expected:
        await FallingEdge(dut.clk)
        cycle += 1
        if int(dut.cfma_out_valid.value):
            operands, want, issued = expected.popleft()
            assert cycle - issued == LAT_CFMA, f"latency {cycle - issued}, expected {LAT_CFMA}"
            word = int(dut.cfma_y.value)
            got = (word & 0xFFFF_FFFF, word >> 32)
            checked += 1
            if not (same_result(got[0], want[0]) and same_result(got[1], want[1])):
                mismatches.append((operands, got, want))
        if sent < RANDOM_VECTORS:
            first = source.draw()
            second = source.draw()
            a = (first[0], second[0])
            b = (first[1], second[1])
            c = (first[2], second[2])
            conj = source.rng.getrandbits(1)
            dut.cfma_a.value = pack(a)
            dut.cfma_b.value = pack(b)
            dut.cfma_c.value = pack(c)
            dut.cfma_conj_a.value = conj
            dut.cfma_in_valid.value = 1
            expected.append(((a, b, c, conj), ref_cfma(a, b, c, conj), cycle))
            sent += 1
        else:
            dut.cfma_in_valid.value = 0

    for operands, got, want in mismatches[:20]:
        dut._log.error(f"{operands} got={got} want={want}")
    assert checked == RANDOM_VECTORS
    assert not mismatches, f"{len(mismatches)} of {checked} complex results differ"
    dut._log.info(f"{checked} complex results match softfloat")
