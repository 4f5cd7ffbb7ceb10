from cocotb.triggers import FallingEdge, ReadOnly, ReadWrite, RisingEdge

from model import control, lms
from model.build import LAT_TOTAL
from model.control import State, Status


# COEFFICIENT WINDOW

async def coef_pairs(bench, channel, offset, count):
    """(re, im) binary32 words of one copy, read through the coefficient window."""
    base = control.WIN_COEF + control.WIN_COEF_STRIDE * channel + offset
    words = [await bench.read(base + 4 * w) for w in range(2 * count)]
    return list(zip(words[0::2], words[1::2]))


def describe(pairs, limit=4):
    return ", ".join(f"{control.bits_f32(re):+.6f}{control.bits_f32(im):+.6f}j" for re, im in pairs[:limit])


async def identity_errors(bench, channel, label):
    """Every polynomial and table copy of the channel must read as identity."""
    errors = []
    count = bench.order * bench.depth
    poly = [(control.f32_bits(1.0), 0)] + [(0, 0)] * (count - 1)
    table = lms.identity_words(bench.nodes)
    for name, offset, expected in (("polynomial active", control.COEF_POLY_ACTIVE, poly),
                                   ("polynomial shadow", control.COEF_POLY_SHADOW, poly),
                                   ("table active", control.COEF_LUT_ACTIVE, table),
                                   ("table shadow", control.COEF_LUT_SHADOW, table)):
        seen = await coef_pairs(bench, channel, offset, len(expected))
        if seen != expected:
            first = next(k for k in range(len(seen)) if seen[k] != expected[k])
            errors.append(f"{label}: ch{channel} {name} copy entry {first} reads {describe(seen[first:first + 1])}")
    return errors


async def table_errors(chan, label):
    """Both table copies of the channel against the model, where the model knows them."""
    errors = []
    for name, offset, active in (("active", control.COEF_LUT_ACTIVE, True),
                                 ("shadow", control.COEF_LUT_SHADOW, False)):
        expected = chan.model.table_copy(chan.ch, active)
        if expected == control.UNKNOWN:
            continue
        expected = [tuple(pair) for pair in expected]
        seen = await coef_pairs(chan.bench, chan.ch, offset, len(expected))
        wrong = [k for k in range(len(seen)) if seen[k] != expected[k]]
        if wrong:
            k = wrong[0]
            errors.append(f"{label}: {len(wrong)} of {len(seen)} nodes of the {name} table copy differ from the "
                          f"model, node {k} reads {describe(seen[k:k + 1])}, model {describe(expected[k:k + 1])}")
    return errors


# ONE CHANNEL

async def expect(chan, cmd, status):
    """A command of an AdaptingChannel whose modelled status the test relies on."""
    record = await chan.step(cmd)
    assert record.status == status, (f"ch{chan.ch} {control.Op(cmd.op).name}: model and design give "
                                     f"{Status(record.status).name}, the test needs {Status(status).name}")
    return record


async def status_errors(chan, label):
    live = await chan.bench.channel_status(chan.ch)
    modelled = control.decode_status(chan.model.chan[chan.ch].status_word(chan.model.buffer))
    return [] if live == modelled else [f"{label}: ch{chan.ch} STATUS {live}, model {modelled}"]


async def realign(chan, win):
    await expect(chan, control.align(chan.ch, win), Status.OK)


async def converge(chan, length, win):
    """Two kept polynomial rounds, a VERIFY, and an ALIGN of the VERIFY capture for the next LMS."""
    for _ in range(2):
        await expect(chan, control.capture(chan.ch, length), Status.OK)
        await expect(chan, control.align(chan.ch, win), Status.OK)
        await expect(chan, control.solve(chan.ch), Status.OK)
        await expect(chan, control.commit(chan.ch), Status.OK)
    await expect(chan, control.verify(chan.ch), Status.OK)
    live = await chan.bench.channel_status(chan.ch)
    assert live["state"] == State.POLY and live["converged"], f"ch{chan.ch} after two rounds: {live}"
    await realign(chan, win)


# PASS-THROUGH ON THE LOOP

def lane(word, channel):
    return word >> (32 * channel) & 0xFFFFFFFF


def input_word(loop, channel, cycle):
    row = loop.input_index(cycle)
    if not loop.source.valid[row, channel] or not loop.tdd_words[row] >> channel & 1:
        return 0
    return lane(loop.words[row], channel)


def passthrough_errors(loop, channel, first, last, label):
    bad = [k for k in range(first, last)
           if lane(loop.tx_raw[k + LAT_TOTAL], channel) != input_word(loop, channel, k)]
    if bad:
        return [f"{label}: {len(bad)} of {last - first} samples from loop cycle {first} did not pass through, "
                f"first at {bad[0]}"]
    return []


# APB BY HAND

async def raw_access(dut, addr, write=False, data=0, limit=400):
    """One APB transfer driven by hand, returning (prdata, pslverr) instead of raising on PSLVERR.

    The setup phase is driven at the next falling edge, so a caller can place it in a chosen cycle."""
    await FallingEdge(dut.clk)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.paddr.value = addr
    dut.pwrite.value = int(write)
    dut.pwdata.value = data & 0xFFFFFFFF
    dut.pstrb.value = 0xF
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    await ReadOnly()
    waited = 0
    while not int(dut.pready.value):
        waited += 1
        if waited > limit:
            raise AssertionError(f"no pready within {limit} cycles for address {addr:#x}")
        await RisingEdge(dut.clk)
        await ReadOnly()
    result = int(dut.prdata.value), int(dut.pslverr.value)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    return result


# LOOP TIMING

async def loop_edge(loop):
    """Wait for the next falling edge and return the loop cycle whose inputs were just driven.

    Writes made after this return land in the same cycle as those inputs."""
    await FallingEdge(loop.dut.clk)
    await ReadWrite()
    return loop.cycle - 1


async def until_loop_cycle(loop, cycle):
    while loop.cycle < cycle - 40:
        await RisingEdge(loop.dut.clk)
    presented = await loop_edge(loop)
    while presented < cycle:
        presented = await loop_edge(loop)
    assert presented == cycle, f"loop cycle {cycle} had passed ({presented}) when asked for"


async def wait_loop(bench, loop, cycle):
    while loop.cycle < cycle:
        await bench.cycles(1 if cycle - loop.cycle < 64 else 64)
