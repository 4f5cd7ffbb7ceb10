import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from test_control import (CAPTURE_ENGINE, COMPLETION, LAMBDA, LMS_ARG, OPCODES, QUEUE_STATUS, SOLVE_ENGINE,
                          WAIT_TIMEOUT, Bench)

COMMANDS = 400
ENGINE_CYCLES_MAX = 40  # an engine answers every job within this many cycles of accepting it
WAIT_CYCLES = 300  # WAIT_TIMEOUT
QUEUE_DEPTH = 16
SWAP_DELAY = 20  # ingress, tag to flip

# A slot holds one command for at most its three engine jobs with their handshakes, the commit wait and
# the flip, and a command leaves the queue within one cycle per older entry once its slot is free.
SLOT_CYCLES = WAIT_CYCLES + 3 * (ENGINE_CYCLES_MAX + 8) + SWAP_DELAY + 16
DISPATCH_CYCLES = QUEUE_DEPTH
POP_CYCLES = 16 * 8  # the reader below pops at least once every 8 cycles


def bound(ahead):
    """Cycles from the push of a command to the pop of its record, with ahead commands of its slot before it."""
    return (ahead + 1) * (SLOT_CYCLES + DISPATCH_CYCLES) + POP_CYCLES


ROUND = ["CAPTURE", "ALIGN", "SOLVE", "COMMIT", "VERIFY"]


def command_stream(rng):
    """Bring-up rounds on channel 0, which keep the engines busy, with other commands and refused channel
    fields mixed in."""
    while True:
        if rng.random() < 0.7:
            yield from ROUND
        else:
            yield rng.choice(["LMS", "COMMIT", "VERIFY", "STATUS", "CLEAR", "BAD_CHANNEL"])


def command_fields(rng, kind, index):
    if kind == "BAD_CHANNEL":
        return rng.choice(list(OPCODES.values())), rng.randrange(8, 16), 0, 0
    arg = param = 0
    if kind == "CAPTURE":
        arg, param = 256, rng.randrange(2)
    elif kind == "ALIGN":
        arg = 4
    elif kind == "SOLVE":
        arg = LAMBDA
    elif kind == "LMS":
        arg, param = LMS_ARG, 2
    elif kind == "COMMIT":
        arg = rng.randrange(3)
        if arg == 1:
            param = (index + rng.randrange(2 * WAIT_CYCLES)) & 0xFFFFFFFF
    return OPCODES[kind], 0, arg, param


@cocotb.test()
async def test_every_record_within_bound(dut):
    """Random commands on one channel and refused channel fields, with the engines answering within
    ENGINE_CYCLES_MAX and the completion FIFO read: every command gets one record, within the bound of
    its place in the queue."""
    rng = random.Random(20261221)
    env = Bench(dut)
    env.ingress.swap_delay = SWAP_DELAY
    await env.start()
    await env.write(WAIT_TIMEOUT, WAIT_CYCLES)
    channels = env.channels

    # Engine results: any status an engine can give, each within the cycle limit
    for _ in range(3 * COMMANDS):
        for engine in range(3):
            status = rng.choice(["OK"] * 12 + (["CAPTURE_ABORT", "TIMEOUT"] if engine == CAPTURE_ENGINE else
                                               ["ALIGN_RANGE"] if engine != SOLVE_ENGINE else ["SINGULAR"]))
            env.engines.queue(engine, status=status, ep=rng.uniform(0.01, 1.0),
                              cycles=rng.randrange(1, ENGINE_CYCLES_MAX + 1))

    cycle = 0

    async def count():
        nonlocal cycle
        while True:
            await RisingEdge(dut.clk)
            cycle += 1

    cocotb.start_soon(count())

    stream = command_stream(rng)
    pushed = {}
    outstanding = {}
    worst = {}
    late = []
    tag = 0
    sent = 0
    while sent < COMMANDS or pushed:
        if sent < COMMANDS and (await env.read(QUEUE_STATUS)) & 0x1F < QUEUE_DEPTH:
            opcode, channel, arg, param = command_fields(rng, next(stream), env.ingress.sample_index[0])
            tag = tag % 255 + 1
            slot = channel if channel < channels else channels
            assert tag not in pushed, f"tag {tag} reused while outstanding"
            await env.push(opcode, channel, tag, arg, param)
            ahead = outstanding.get(slot, 0)
            pushed[tag] = (cycle, ahead, opcode, channel)
            outstanding[slot] = ahead + 1
            sent += 1
        word = await env.read(COMPLETION)
        if word >> 31:
            record_tag = word >> 16 & 0xFF
            assert record_tag in pushed, f"record {word:#x} for no outstanding command"
            start, ahead, opcode, channel = pushed.pop(record_tag)
            assert (word >> 4 & 0xF, word >> 8 & 7) == (opcode, channel & 7), f"record {word:#x} for tag {record_tag}"
            slot = channel if channel < channels else channels
            outstanding[slot] -= 1
            waited = cycle - start
            worst[ahead] = max(worst.get(ahead, 0), waited)
            if waited > bound(ahead):
                late.append(f"tag {record_tag} with {ahead} ahead: {waited} cycles, bound {bound(ahead)}")
        elif sent >= COMMANDS:
            await ClockCycles(dut.clk, 4)
            oldest = min(start for start, *_ in pushed.values())
            assert cycle - oldest <= bound(QUEUE_DEPTH), f"{len(pushed)} commands without a record"

    dut._log.info("longest wait by commands ahead: " + ", ".join(
        f"{ahead}: {worst[ahead]} of {bound(ahead)}" for ahead in sorted(worst)))
    assert not late, "; ".join(late[:5])
