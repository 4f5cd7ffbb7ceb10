import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from model import align, control
from model.control import CHANNEL_REGS, CHANNELS_MAX, GLOBAL_REGS, REG_WIDE_MODE, ControlModel, Status, chan_addr
from tb_control import Bench
from tb_loop import LAT_PORT, AdaptingChannel, configure_channels, input_word, qam_loop, wait_loop
from tb_verify_trace import signed

CAPTURE_LEN = 256
ALIGN_WIN = 8
SETTLE_CYCLES = 2000  # loop start to the first capture
PASSTHROUGH_CYCLES = 1500
METERS = ("METER_IN", "METER_OUT")

# Edges ahead of the ALIGN's record at which the reset starts. The four passes of the gain sums of an
# ALIGN with one probe round end about 45, 391, 714 and 1,037 edges ahead of its record, so the points
# fall inside passes, between them, in the delay search and in the last steps before the record.
RESET_POINTS = {
    1: (1, 2, 3, 43, 150, 330, 520, 1100, 1450),
    2: (1, 2, 44, 97, 280, 600, 880, 1200, 1499),
}


# HELPERS

class ResetChannel(AdaptingChannel):
    """Keeps the model's alignment of the last capture beside the aligned samples."""

    alignment = None

    async def observe(self, length=None, win=None):
        self.alignment = await super().observe(length, win)
        return self.alignment

    def block_alignment(self):
        unit = self.bench.dut.dut.u_align
        return (signed(unit.lag_q), signed(unit.coarse_q), signed(unit.fraction_q),
                (signed(unit.gain_re_q), signed(unit.gain_im_q)))


async def start(dut, reset_cycles=8):
    bench = Bench(dut)
    await bench.start(reset_cycles)
    return bench


async def run_loop(bench):
    loop = qam_loop(bench)
    loop.start()
    await configure(bench)
    await wait_loop(bench, loop, SETTLE_CYCLES)
    return loop


async def configure(bench):
    await configure_channels(bench)
    await bench.write_reg("IRQ_ENABLE", 1 << control.IRQ_COMPLETION)


async def clear_irq(bench):
    await bench.write_reg("IRQ_STATUS", 1 << control.IRQ_COMPLETION)
    assert int(bench.dut.irq.value) == 0, "irq still high after IRQ_STATUS was cleared"


async def pulse_reset(bench, cycles):
    """rst_n low for exactly cycles rising edges, from the next one. Returns irq as it was just before."""
    dut = bench.dut
    await FallingEdge(dut.clk)
    irq = int(dut.irq.value)
    dut.rst_n.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.regs.reset()
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    return irq


# STATE LEFT BY RESET

async def register_errors(bench):
    """Every register at its reset value. The meters come first, because they latch 256 cycles after reset."""
    errors = []
    addresses = [chan_addr(ch, name) for name in METERS for ch in range(CHANNELS_MAX)]
    addresses += [reg.offset for reg in GLOBAL_REGS if reg.access != "WO" and reg.name != "COMPLETION"]
    addresses += [chan_addr(ch, reg.name) for ch in range(CHANNELS_MAX) for reg in CHANNEL_REGS
                  if reg.access != "WO" and reg.name not in METERS]
    addresses += [control.pairing_addr(ch) for ch in range(CHANNELS_MAX)]
    for addr in addresses:
        seen = await bench.read(addr)
        expected = bench.regs.read(addr)
        if seen != expected:
            errors.append(f"register {addr:#05x} reads {seen:#010x}, reset value {expected:#010x}")
    seen = await bench.read(REG_WIDE_MODE)
    if seen:
        errors.append(f"WIDE_MODE reads {seen:#010x}")
    record = await bench.pop()
    if record is not None:
        errors.append(f"record {record} in the completion FIFO")
    return errors


async def coefficient_errors(bench, channel):
    """Every copy of the channel reads as identity."""
    one = control.f32_bits(1.0)
    count = bench.order * bench.depth
    cross = (bench.order - 1) * bench.cross_terms
    copies = [("polynomial active", control.COEF_POLY_ACTIVE, [one] + [0] * (2 * count - 1)),
              ("polynomial shadow", control.COEF_POLY_SHADOW, [one] + [0] * (2 * count - 1)),
              ("table active", control.COEF_LUT_ACTIVE, [one, 0] * bench.nodes),
              ("table shadow", control.COEF_LUT_SHADOW, [one, 0] * bench.nodes)]
    if bench.cross_terms:
        copies += [("cross active", control.COEF_CROSS_ACTIVE, [0] * 2 * cross),
                   ("cross shadow", control.COEF_CROSS_SHADOW, [0] * 2 * cross),
                   ("pairing active", control.COEF_PAIRING_ACTIVE, [0]),
                   ("pairing shadow", control.COEF_PAIRING_SHADOW, [0])]
    errors = []
    base = control.WIN_COEF + control.WIN_COEF_STRIDE * channel
    for name, offset, expected in copies:
        words = [await bench.read(base + offset + 4 * w) for w in range(len(expected))]
        wrong = [w for w in range(len(words)) if words[w] != expected[w]]
        if wrong:
            errors.append(f"ch{channel} {name} copy word {wrong[0]} reads {words[wrong[0]]:#010x}, "
                          f"identity {expected[wrong[0]]:#010x}")
    return errors


def passthrough_errors(loop, channels, first, last):
    errors = []
    for ch in range(channels):
        bad = [k for k in range(first, last)
               if loop.tx_raw[k + LAT_PORT] >> (32 * ch) & 0xFFFFFFFF != input_word(loop, ch, k)]
        if bad:
            errors.append(f"ch{ch}: {len(bad)} of {last - first} samples from loop cycle {first} did not pass "
                          f"through, first at {bad[0]}")
    return errors


async def reset_state_errors(bench, loop=None):
    """What the specification says a reset leaves, read through APB and the ports."""
    dut = bench.dut
    errors = []
    ports = {name: int(getattr(dut, name).value) for name in ("orx_en", "orx_sel", "orx_wide", "irq")
             if hasattr(dut, name)}
    if any(ports.values()):
        errors.append(f"ports after reset {ports}")
    reset_at = loop.cycle if loop else 0
    errors += await register_errors(bench)
    for ch in range(bench.channels):
        errors += await coefficient_errors(bench, ch)
    if loop:
        await wait_loop(bench, loop, reset_at + LAT_PORT + PASSTHROUGH_CYCLES + 64)
        errors += passthrough_errors(loop, bench.channels, reset_at + 20, reset_at + 20 + PASSTHROUGH_CYCLES)
    return errors


# CAPTURE AND ALIGN

async def command_edge(bench):
    """Rising edge that takes the write of CMD_WORD1, which pushes a command."""
    dut = bench.dut
    while True:
        await RisingEdge(dut.clk)
        if (int(dut.psel.value) and int(dut.penable.value) and int(dut.pwrite.value) and int(dut.pready.value)
                and int(dut.paddr.value) == control.GLOBAL["CMD_WORD1"].offset):
            return bench.cycle


async def push_align(bench, channel):
    """Pushes an ALIGN and returns it with the edge that took the push. The edge, and not the return of the
    bus master, places the reset, because the master can finish a cycle later."""
    await clear_irq(bench)
    watch = cocotb.start_soon(command_edge(bench))
    cmd = await bench.push(control.align(channel, ALIGN_WIN))
    return cmd, await watch


async def timed_align(bench, channel):
    """ALIGN of the capture in the buffer, to its record. Returns the command, the record and the edges
    from the push to the rise of irq."""
    cmd, pushed = await push_align(bench, channel)
    await RisingEdge(bench.dut.irq)
    cycles = bench.cycle - pushed
    record = await bench.pop()
    await clear_irq(bench)
    assert record is not None and record.tag == cmd.tag, f"ch{channel} ALIGN record {record}"
    return cmd, record, cycles


async def checked_align(chan):
    """ALIGN that must complete with OK and align as the model does on the same capture."""
    bench = chan.bench
    cmd, record, cycles = await timed_align(bench, chan.ch)
    result = await chan.observe(CAPTURE_LEN, ALIGN_WIN)
    outcome = control.Outcome(align="ok" if result.status == align.ALIGN_OK else "range")
    expected = chan.model.execute(cmd, outcome)
    assert record.status == expected == Status.OK, (f"ch{chan.ch} ALIGN {Status(record.status).name}, model "
                                                    f"{Status(expected).name}")
    model = (result.lag, result.coarse, result.mu, tuple(result.gain))
    block = chan.block_alignment()
    bench.log.info(f"ch{chan.ch} ALIGN took {cycles} cycles, block lag {block[0]} coarse {block[1]} mu {block[2]} "
                   f"gain {block[3]}")
    if block != model:
        chan.fail(f"ch{chan.ch} ALIGN lag, coarse, fraction and gain {block}, model {model}")
    return cycles


async def aligned_capture(chan):
    await chan.step(control.capture(chan.ch, CAPTURE_LEN))
    return await checked_align(chan)


async def reset_in_align(chan, cycles, before, length):
    """ALIGN again on the capture in the buffer, whose last ALIGN took cycles, with rst_n low for length
    edges from the edge that lies before edges ahead of the record."""
    bench = chan.bench
    _, pushed = await push_align(bench, chan.ch)
    await bench.cycles(pushed + cycles - before - 1 - bench.cycle)
    irq = await pulse_reset(bench, length)
    chan.model.reset()
    assert not irq, f"ALIGN completed before a reset {before} cycles ahead of its record"


# TESTS

@cocotb.test(timeout_time=300, timeout_unit="ms")
async def one_cycle_reset_at_power_up(dut):
    """rst_n low for the first rising edge alone, then the reset state and a round of one channel."""
    bench = await start(dut, reset_cycles=0)
    errors = await reset_state_errors(bench)
    loop = await run_loop(bench)
    model = ControlModel(bench.channels)
    chan = ResetChannel(bench, loop, model, 2 % bench.channels)
    await aligned_capture(chan)
    await chan.step(control.solve(chan.ch))
    await chan.commit()
    record = await chan.verify()
    bench.log.info(f"ch{chan.ch} VERIFY {Status(record.status).name}, EP {await bench.ep(chan.ch):.3e}")
    loop.stop()
    errors += chan.errors
    assert not errors, "; ".join(errors)


async def resets_in_align(dut, length):
    """Resets of length cycles at the points of RESET_POINTS, each followed by the reset state and a new
    CAPTURE and ALIGN, which the next reset interrupts again."""
    bench = await start(dut)
    loop = await run_loop(bench)
    model = ControlModel(bench.channels)
    channels = [ResetChannel(bench, loop, model, ch) for ch in range(bench.channels)]
    chan = channels[0]

    # The first run locates the record, and a second ALIGN of the capture must take as long
    cycles = await aligned_capture(chan)
    again = await checked_align(chan)
    assert again == cycles, f"ch{chan.ch} ALIGN took {cycles} cycles, then {again} on the same capture"

    errors = []
    for number, before in enumerate(RESET_POINTS[length]):
        await reset_in_align(chan, cycles, before, length)
        errors += [f"reset {before} cycles before the record: {e}" for e in await reset_state_errors(bench, loop)]
        await configure(bench)
        chan = channels[(number + 1) % bench.channels]
        cycles = await aligned_capture(chan)
    await chan.step(control.solve(chan.ch))
    loop.stop()
    for chan in channels:
        errors += chan.errors
    assert not errors, "; ".join(errors)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def one_cycle_resets_in_align(dut):
    await resets_in_align(dut, 1)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def two_cycle_resets_in_align(dut):
    await resets_in_align(dut, 2)
