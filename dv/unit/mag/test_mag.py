"""hdp_mag against the model of the actuator note, at 16, 32 and 64 nodes."""

import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from mag_model import constants, envelope

LAT_MAG = 9
NODE_COUNTS = (16, 32, 64)
EXPECTED_CONSTANTS = {16: (27, 2387816, 3453479), 32: (26, 2467410, 3453493),
                      64: (25, 2507207, 3453500)}


def signed16(value):
    return value - (1 << 16) if value & 0x8000 else value


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
    dut.rst_n.value = 0
    dut.in_i.value = 0
    dut.in_q.value = 0
    dut.in_side.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1


async def run_stream(dut, samples):
    """Drives one sample per cycle and checks each output LAT_MAG cycles later."""
    sent = []
    errors = 0
    for cycle in range(len(samples) + LAT_MAG):
        if cycle < len(samples):
            i, q, side = samples[cycle]
            dut.in_i.value = i
            dut.in_q.value = q
            dut.in_side.value = side
            sent.append((i, q, side))
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        done = cycle + 1 - LAT_MAG
        if 0 <= done < len(samples):
            i, q, side = sent[done]
            assert signed16(dut.out_i.value.to_unsigned()) == i, f"sample {done} I"
            assert signed16(dut.out_q.value.to_unsigned()) == q, f"sample {done} Q"
            assert dut.out_side.value.to_unsigned() == side, f"sample {done} sideband"
            for nodes in NODE_COUNTS:
                got = (getattr(dut, f"index_{nodes}").value.to_unsigned(),
                       getattr(dut, f"frac_{nodes}").value.to_unsigned())
                want = envelope(i, q, nodes)
                if got != want:
                    errors += 1
                    dut._log.error("N=%d I=%d Q=%d got %s want %s", nodes, i, q, got, want)
    assert errors == 0, f"{errors} mismatches"


@cocotb.test()
async def test_constants(dut):
    """The model constants match the table of the note."""
    for nodes, want in EXPECTED_CONSTANTS.items():
        assert constants(nodes) == want, f"N={nodes}"
    await start(dut)


@cocotb.test()
async def test_corners(dut):
    """Zero, full scale on every axis and diagonal, and the most negative codes."""
    await start(dut)
    corners = [(0, 0), (1, 0), (0, -1), (32767, 0), (-32768, 0), (0, 32767), (0, -32768),
               (-32768, -32768), (32767, 32767), (23170, 23170), (23171, 23170), (-23170, 23170),
               (32767, -32768), (-32768, 1)]
    samples = [(i, q, index % 16) for index, (i, q) in enumerate(corners)]
    await run_stream(dut, samples)
    for nodes in NODE_COUNTS:
        for i, q in [(-32768, 0), (0, -32768), (-32768, -32768), (32767, 32767)]:
            assert envelope(i, q, nodes) == (nodes - 2, 4096)
        assert envelope(0, 0, nodes) == (0, 0)


@cocotb.test()
async def test_node_boundaries(dut):
    """Envelopes on and one LSB either side of every node of the 64-node table."""
    await start(dut)
    rng = random.Random(16)
    samples = []
    for node in range(64):
        radius = node * 32768 / 63
        for delta in (-1, 0, 1):
            angle = rng.uniform(0, 2 * math.pi)
            i = max(-32768, min(32767, round((radius + delta) * math.cos(angle))))
            q = max(-32768, min(32767, round((radius + delta) * math.sin(angle))))
            samples.append((i, q, rng.randrange(16)))
    await run_stream(dut, samples)


@cocotb.test()
async def test_random(dut):
    """Uniform codes over the whole square, and Gaussian samples with a 12 dB crest."""
    await start(dut)
    rng = random.Random(1)
    samples = [(rng.randrange(-32768, 32768), rng.randrange(-32768, 32768), rng.randrange(16))
               for _ in range(4000)]
    sigma = 32768 / 4 / math.sqrt(2)
    for _ in range(4000):
        i = max(-32768, min(32767, round(rng.gauss(0, sigma))))
        q = max(-32768, min(32767, round(rng.gauss(0, sigma))))
        samples.append((i, q, rng.randrange(16)))
    await run_stream(dut, samples)


@cocotb.test()
async def test_accuracy(dut):
    """The index error against the exact envelope stays well below one fraction LSB."""
    await start(dut)
    rng = random.Random(7)
    for nodes in NODE_COUNTS:
        worst = 0.0
        exact = 0
        trials = 20000
        for _ in range(trials):
            i = rng.randrange(-32768, 32768)
            q = rng.randrange(-32768, 32768)
            ideal = math.hypot(i, q) * (nodes - 1) / 8
            if ideal >= (nodes - 1) * 4096:
                continue
            index, frac = envelope(i, q, nodes)
            got = index * 4096 + frac
            worst = max(worst, abs(got - ideal))
            exact += got == round(ideal)
        dut._log.info("N=%d worst %.3f LSB, %.2f%% rounded exactly", nodes, worst,
                      100 * exact / trials)
        assert worst < 1.0
        assert exact / trials > 0.5
