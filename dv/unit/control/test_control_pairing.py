"""Cross-term pairing: the PAIRING registers, their lock by a pending SOLVE and the SOLVE checks."""

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge

from test_control import (ALIGN_ENGINE, BUILD, CMD_WORD0, CMD_WORD1, COEF_WINDOW, CROSS_TERMS,
                          IRQ_COMPLETION, IRQ_ENABLE, IRQ_STATUS, JOBS, LAMBDA, MEMORY_DEPTH,
                          PAIRING, SOLVE_ENGINE, as_int, bench)

OFFSETS = (-1, 1, 2, 3)


def term(delay, offset, enable=1):
    """One byte of PAIRING: [0] enable, [3:1] d, [6:4] l as a signed three-bit field."""
    return enable | (delay & 7) << 1 | (offset & 7) << 4


def pairing(*terms):
    word = 0
    for index, byte in enumerate(terms):
        word |= byte << (8 * index)
    return word


def readable(word):
    """What PAIRING reads back: bit 8j+7 and the bytes of terms the build lacks are zero."""
    kept = sum(0x7F << (8 * j) for j in range(CROSS_TERMS))
    return word & kept


def address(channel):
    return PAIRING + 4 * channel


class Cycles:
    """Clock count, and the cycle of every rise of irq."""

    def __init__(self, dut):
        self.dut = dut
        self.now = 0
        self.irq_rise = []
        cocotb.start_soon(self.run())

    async def run(self):
        irq = 0
        while True:
            await RisingEdge(self.dut.clk)
            self.now += 1
            await ReadOnly()
            level = as_int(self.dut.irq)
            if level and not irq:
                self.irq_rise.append(self.now)
            irq = level


async def timed_write(env, cycles, addr, data):
    """An APB write; returns the cycle of its address phase and PSLVERR."""
    d = env.dut
    await RisingEdge(d.clk)
    d.paddr.value = addr
    d.pwrite.value = 1
    d.pwdata.value = data
    d.psel.value = 1
    d.penable.value = 0
    await ReadOnly()
    setup = cycles.now
    await RisingEdge(d.clk)
    d.penable.value = 1
    while True:
        await ReadOnly()
        if as_int(d.pready):
            error = as_int(d.pslverr)
            break
        await RisingEdge(d.clk)
    await RisingEdge(d.clk)
    d.psel.value = 0
    d.penable.value = 0
    return setup, error


async def back_to_back(env, writes):
    """APB writes with no idle cycle between them; returns PSLVERR of each."""
    d = env.dut
    errors = []
    await RisingEdge(d.clk)
    for addr, data in writes:
        d.paddr.value = addr
        d.pwrite.value = 1
        d.pwdata.value = data
        d.psel.value = 1
        d.penable.value = 0
        await RisingEdge(d.clk)
        d.penable.value = 1
        while True:
            await ReadOnly()
            if as_int(d.pready):
                errors.append(as_int(d.pslverr))
                break
            await RisingEdge(d.clk)
        await RisingEdge(d.clk)
    d.psel.value = 0
    d.penable.value = 0
    return errors


async def aligned(env, ch, align_cycles=10):
    await env.run("CAPTURE", ch, 1, 256, 0, expect="OK")
    env.engines.queue(ALIGN_ENGINE, cycles=align_cycles)
    await env.run("ALIGN", ch, 2, 4, expect="OK")


@cocotb.test()
async def test_pairing_registers(dut):
    env = await bench(dut)
    n = env.channels
    assert (await env.read(BUILD) >> 20) & 7 == CROSS_TERMS
    for c in range(8):
        assert await env.read(address(c)) == 0, c

    # every field written reads back, bit 8j+7 and missing terms read zero
    patterns = [0xFFFFFFFF, pairing(term(2, -1), term(0, 3), term(1, 2), term(2, 1)), 0x5A5A5A5A]
    for c in range(8):
        for word in patterns:
            assert await env.write(address(c), word) == 0, (c, hex(word))
            expected = readable(word) if c < n else 0
            assert await env.read(address(c)) == expected, (c, hex(word))

    # the neighbours of the block read zero, the coefficient window passes the bank pairings on
    for addr in [0x07C, 0x0A0]:
        assert await env.read(addr) == 0, hex(addr)
    for offset in [0x800, 0x804]:
        rdata, error = await env.transfer(COEF_WINDOW + 0x1000 * (n - 1) + offset)
        assert (rdata, error) == (0xC0000000 | (n - 1) << 10 | offset >> 2, 0), hex(rdata)

    # reset clears every register
    await env.write(address(0), pairing(term(1, 1)))
    await env.reset()
    await RisingEdge(dut.clk)
    for c in range(n):
        assert await env.read(address(c)) == 0, c


@cocotb.test(skip=CROSS_TERMS == 0)
async def test_pairing_locked_by_solve(dut):
    """DR-11: refused while the SOLVE is queued and while it runs, free again after its record."""
    # A test picked by name runs even when marked skip.
    if CROSS_TERMS == 0:
        pytest.skip("the build has no PAIRING registers")
    env = await bench(dut)
    cycles = Cycles(dut)
    engines = env.engines
    ch = min(2, env.channels - 1)
    other = env.other(ch)
    first = pairing(term(0, 1), term(0, -1), term(1, 2), term(2, 3))
    second = pairing(term(1, 3), term(2, -1), term(0, 2), term(1, 1))

    assert await env.write(address(ch), first) == 0
    await aligned(env, ch)

    # SOLVE waits in the queue behind a long ALIGN of its own channel. The PAIRING write follows
    # the push with no idle cycle.
    engines.queue(ALIGN_ENGINE, cycles=300)
    engines.queue(SOLVE_ENGINE, ep=0.5, cycles=300)
    assert await env.push(2, ch, 3, 4) == 0
    word0 = 3 | ch << 4 | 4 << 8 | LAMBDA << 16
    errors = await back_to_back(env, [(CMD_WORD0, word0), (CMD_WORD1, 0), (address(ch), second)])
    assert errors == [0, 0, 1], errors
    assert await env.read(address(ch)) == readable(first)
    assert not any(job["kind"] == JOBS["SOLVE"] for job in engines.jobs)
    if other != ch:
        assert await env.write(address(other), second) == 0
        assert await env.read(address(other)) == readable(second)

    # refused while the solver runs it
    while not any(job["kind"] == JOBS["SOLVE"] for job in engines.jobs):
        assert await env.write(address(ch), second) == 1
    job = engines.jobs[-1]
    assert job["done"] is None
    assert await env.write(address(ch), second) == 1
    assert await env.read(address(ch)) == readable(first)
    if other != ch:
        assert await env.write(address(other), first) == 0

    # The solver's copy is the pairing programmed at the push.
    assert (job["channel"], job["pairing"]) == (ch, readable(first)), job

    # Accepted from the cycle after the record is written, which raises irq one cycle later.
    await env.write(IRQ_STATUS, 0xF)
    await env.write(IRQ_ENABLE, IRQ_COMPLETION)
    outcomes = []
    while True:
        setup, error = await timed_write(env, cycles, address(ch), second)
        outcomes.append((setup, error))
        if not error:
            break
    assert cycles.irq_rise, "no completion record"
    written = cycles.irq_rise[-1] - 1
    for setup, error in outcomes:
        assert error == (setup <= written), (setup, error, written)
    assert any(error for _, error in outcomes)
    assert await env.read(address(ch)) == readable(second)
    records = [await env.pop(), await env.pop()]
    assert [(r["opcode"], r["status"]) for r in records] == [(2, "OK"), (3, "OK")], records
    await env.write(IRQ_ENABLE, 0)


@cocotb.test(skip=CROSS_TERMS == 0)
async def test_pairing_copied_at_dispatch(dut):
    """Each SOLVE carries the pairing of its push, with the terms the build lacks cleared."""
    if CROSS_TERMS == 0:
        pytest.skip("the build has no PAIRING registers")
    env = await bench(dut)
    engines = env.engines
    ch = env.channels - 1
    rounds = [pairing(term(0, 1), term(0, -1), term(2, 3), term(1, 2)),
              pairing(term(2, 2, 0), term(1, 3), term(0, 1, 0), term(2, -1)),
              0]
    for index, word in enumerate(rounds):
        await aligned(env, ch)
        assert await env.write(address(ch), word | 0x80808080) == 0
        engines.queue(SOLVE_ENGINE, ep=0.5)
        await env.run("SOLVE", ch, 8 + index, LAMBDA, expect="OK")
        job = engines.jobs[-1]
        assert (job["kind"], job["pairing"]) == (JOBS["SOLVE"], readable(word)), (index, job)


def pairing_cases():
    """(pairing, BAD_COMMAND expected) for the build's terms, from the specification's ranges."""
    last = CROSS_TERMS - 1
    cases = []

    def place(index, byte, rest=0):
        return (rest & ~(0xFF << (8 * index))) | byte << (8 * index)

    for j in range(CROSS_TERMS):
        for offset in range(-4, 4):
            for delay in range(8):
                legal = delay < MEMORY_DEPTH and offset in OFFSETS
                cases.append((place(j, term(delay, offset)), not legal))
                # a disabled term is never checked
                cases.append((place(j, term(delay, offset, 0)), False))
    if CROSS_TERMS >= 2:
        for first in range(CROSS_TERMS):
            for second in range(first + 1, CROSS_TERMS):
                same = place(second, term(1, 2), place(first, term(1, 2)))
                cases.append((same, True))
                cases.append((place(second, term(1, 2, 0), place(first, term(1, 2))), False))
                cases.append((place(second, term(0, 2), place(first, term(1, 2))), False))
                cases.append((place(second, term(1, -1), place(first, term(1, 2))), False))
        every = 0
        for j in range(CROSS_TERMS):
            every = place(j, term(j % MEMORY_DEPTH, OFFSETS[j]), every)
        cases.append((every, False))
        cases.append((place(last, term(MEMORY_DEPTH, 1), every), True))
    # bytes of terms the build lacks are neither stored nor checked
    for j in range(CROSS_TERMS, 4):
        cases.append((place(j, term(7, 0)), False))
    return cases


@cocotb.test()
async def test_pairing_checks(dut):
    """SOLVE completes BAD_COMMAND for equal enabled terms and enabled fields out of range.

    With no capture in the buffer, a pairing that passes ends in NO_CAPTURE, which comes later in
    the check order.
    """
    env = await bench(dut)
    ch = 0
    for index, (word, bad) in enumerate(pairing_cases()):
        assert await env.write(address(ch), word) == 0
        expect = "BAD_COMMAND" if bad else "NO_CAPTURE"
        status = await env.run("SOLVE", ch, index & 0xFF, LAMBDA)
        assert status == expect, (hex(word), status, expect)
        # the lock ends with the record
        assert await env.write(address(ch), 0) == 0

    # a SOLVE refused on its pairing stages nothing and the channel goes on
    await aligned(env, ch)
    if CROSS_TERMS:
        await env.write(address(ch), pairing(term(MEMORY_DEPTH, 1)))
        await env.run("SOLVE", ch, 1, LAMBDA, expect="BAD_COMMAND")
        assert (await env.status(ch))["poly"] == 0
        await env.write(address(ch), pairing(term(MEMORY_DEPTH - 1, 1)))
    env.engines.queue(SOLVE_ENGINE, ep=0.5)
    await env.run("SOLVE", ch, 2, LAMBDA, expect="OK")
    assert (await env.status(ch))["poly"] == 1
