import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from model import control
from model.control import CHANNEL_REGS, GLOBAL, GLOBAL_REGS, chan_addr
from tb_control import Bench

SEED = 11


def reserved_warning(bench, name, value, mask):
    if value & ~mask:
        bench.log.warning(f"{name}: reserved bits read {value & ~mask:#x}")


async def check_reset_values(bench):
    errors = []
    for reg in GLOBAL_REGS:
        if reg.access == "WO" or reg.name == "COMPLETION":
            continue
        seen = await bench.read(reg.offset)
        expected = bench.regs.read(reg.offset)
        if seen != expected:
            errors.append(f"{reg.name}: {seen:#010x}, expected {expected:#010x}")
    for ch in range(control.CHANNELS_MAX):
        for reg in CHANNEL_REGS:
            if reg.access == "WO":
                continue
            addr = chan_addr(ch, reg.name)
            seen = await bench.read(addr)
            expected = bench.regs.read(addr)
            if seen != expected:
                errors.append(f"ch{ch} {reg.name}: {seen:#010x}, expected {expected:#010x}")
    assert await bench.read(GLOBAL["COMPLETION"].offset) == 0, "COMPLETION not empty after reset"
    return errors


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_id_build_and_reset_values(dut):
    bench = Bench(dut)
    await bench.start()
    assert await bench.read_reg("ID") == control.ID_VALUE
    version = await bench.read_reg("VERSION")
    assert version == control.VERSION_VALUE, f"VERSION {version:#x}, expected {control.VERSION_VALUE:#x}"
    build = await bench.read_reg("BUILD")
    assert build == bench.regs.build, f"BUILD {build:#x}, expected {bench.regs.build:#x}"
    errors = await check_reset_values(bench)
    assert not errors, "; ".join(errors)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_read_write_behaviour(dut):
    rng = random.Random(SEED)
    bench = Bench(dut)
    await bench.start()
    errors = []

    # Read-write fields, with values inside every field's range
    def legal(name, value):
        if name == "ALIGN_CORR_LEN":
            return 64 + value % (3960 - 64 + 1)
        if name == "CFR_WINDOW":
            return (1 + value % 8) | (1 + (value >> 8) % 8) << 8
        if name == "PULSE_ADDR":
            return value % 63 | (value >> 8 & 1) << 8
        if name == "PLIM_CONFIG":
            return value & 0xF00F
        if name == "PLIM_THRESHOLD":
            return value | 0x80000000
        if name == "WAIT_TIMEOUT" or name == "LEASE_TIMEOUT":
            return value | 0x100
        return value

    targets = [(reg.offset, reg) for reg in GLOBAL_REGS if reg.access == "RW"]
    for ch in range(bench.channels):
        targets += [(chan_addr(ch, reg.name), reg) for reg in CHANNEL_REGS if reg.access == "RW"]
    for addr, reg in targets:
        for value in (rng.getrandbits(32), rng.getrandbits(32), 0xFFFFFFFF, 0):
            value = legal(reg.name, value)
            await bench.write(addr, value)
            bench.regs.write(addr, value)
            seen = await bench.read(addr)
            if seen & reg.mask != value & reg.mask:
                errors.append(f"{reg.name}@{addr:#x}: wrote {value:#x}, read {seen:#x}")
            reserved_warning(bench, reg.name, seen, reg.mask)

    # Read-only registers ignore writes
    for reg in GLOBAL_REGS:
        if reg.access in ("RO", "W1C") and reg.name != "COMPLETION":
            before = await bench.read(reg.offset)
            await bench.write(reg.offset, 0 if reg.access == "W1C" else rng.getrandbits(32))
            after = await bench.read(reg.offset)
            if before != after:
                errors.append(f"{reg.name}: write changed {before:#x} to {after:#x}")
    for ch in range(bench.channels):
        for reg in CHANNEL_REGS:
            if reg.access == "RO":
                addr = chan_addr(ch, reg.name)
                before = await bench.read(addr)
                await bench.write(addr, rng.getrandbits(32))
                after = await bench.read(addr)
                if before != after:
                    errors.append(f"ch{ch} {reg.name}: write changed {before:#x} to {after:#x}")

    # Unmapped addresses and absent channels read zero, without PSLVERR
    unmapped = control.unmapped_addresses(bench.channels)
    for addr in unmapped + [0xFFFC, 0x0FF00]:
        await bench.write(addr, rng.getrandbits(32))
    for addr in unmapped + [0xFFFC, 0x0FF00]:
        seen = await bench.read(addr)
        if seen:
            errors.append(f"unmapped {addr:#x} read {seen:#x}")

    # Registers written above keep their values after the unmapped writes
    for addr, reg in targets:
        seen = await bench.read(addr)
        if seen & reg.mask != bench.regs.read(addr) & reg.mask:
            errors.append(f"{reg.name}@{addr:#x} changed to {seen:#x} by unmapped writes")
    assert not errors, "; ".join(errors[:20])


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_pulse_indirect_port(dut):
    bench = Bench(dut)
    await bench.start()
    for ch in range(bench.channels):
        stage = ch & 1
        await bench.write_reg("PULSE_ADDR", 58 | stage << 8, ch)
        expected = 58
        for n in range(70):
            await bench.write(chan_addr(ch, "PULSE_DATA"), (n << 16) | (0xFFFF - n))
            bench.regs.pulse_write(ch)
            expected = 0 if expected == 62 else expected + 1
            seen = await bench.read_reg("PULSE_ADDR", ch)
            assert seen & 0x13F == expected | stage << 8, (
                f"ch{ch}: after {n + 1} pulse writes from tap 58 PULSE_ADDR reads {seen:#x}, expected "
                f"{expected | stage << 8:#x}")
    for ch in range(bench.channels):
        await bench.write_reg("PULSE_ADDR", 0, ch)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_interrupt(dut):
    bench = Bench(dut)
    await bench.start()
    assert int(dut.irq.value) == 0

    # Completion sets IRQ_STATUS whether enabled or not
    await bench.push(control.status(1))
    await bench.cycles(50)
    assert (await bench.read_reg("IRQ_STATUS")) >> control.IRQ_COMPLETION & 1
    assert int(dut.irq.value) == 0, "irq high with IRQ_ENABLE clear"

    await bench.write_reg("IRQ_ENABLE", 1 << control.IRQ_OVERFLOW)
    await bench.cycles(2)
    assert int(dut.irq.value) == 0, "irq high for a disabled status bit"
    await bench.write_reg("IRQ_ENABLE", 1 << control.IRQ_COMPLETION)
    await bench.cycles(2)
    assert int(dut.irq.value) == 1, "irq low with IRQ_COMPLETION set and enabled"

    # Writing zero leaves the bit, writing one clears it
    await bench.write_reg("IRQ_STATUS", 0)
    assert (await bench.read_reg("IRQ_STATUS")) & 1
    record = await bench.pop()
    assert record is not None and record.status == control.Status.OK
    await bench.write_reg("IRQ_STATUS", 1 << control.IRQ_COMPLETION)
    assert (await bench.read_reg("IRQ_STATUS")) & 1 == 0
    await bench.cycles(2)
    assert int(dut.irq.value) == 0, "irq still high after W1C"

    # Another completion raises it again
    await bench.push(control.status(0))
    await bench.cycles(50)
    assert int(dut.irq.value) == 1
    await bench.pop()
    await bench.write_reg("IRQ_STATUS", 0xF)
    await bench.write_reg("IRQ_ENABLE", 0)


async def apb_raw(dut, addr, data, write):
    """One APB transfer whose setup phase is the current cycle; returns (prdata, pslverr, wait states).

    Signals change at falling edges and are read in the read-only phase there, which shows what the
    next rising edge samples."""
    dut.paddr.value = addr
    dut.pwrite.value = int(write)
    dut.pwdata.value = data
    dut.psel.value = 1
    dut.penable.value = 0
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    waits = 0
    while True:
        await ReadOnly()
        if int(dut.pready.value):
            break
        waits += 1
        assert waits < 100, "no pready"
        await FallingEdge(dut.clk)
    result = (int(dut.prdata.value), int(dut.pslverr.value), waits)
    await FallingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    return result


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_access_in_and_after_reset(dut):
    bench = Bench(dut)
    await bench.start()
    await bench.write_reg("IRQ_ENABLE", 0x5)

    # Reset with a write held on the bus: nothing is accepted
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.paddr.value = GLOBAL["IRQ_ENABLE"].offset
    dut.pwdata.value = 0xA
    dut.pwrite.value = 1
    dut.psel.value = 1
    dut.penable.value = 1
    for cycle in range(12):
        await FallingEdge(dut.clk)
        if cycle >= 1:
            assert int(dut.pready.value) == 0, f"pready high in reset cycle {cycle}"
            assert int(dut.s_axis_tx_tready.value) == 0, "s_axis_tx_tready high in reset"
            assert int(dut.s_axis_obs_tready.value) == 0, "s_axis_obs_tready high in reset"
    dut.psel.value = 0
    dut.penable.value = 0
    dut.rst_n.value = 1
    bench.regs.reset()

    # The edge that ends this cycle is the first to see rst_n high; ready rises in the next cycle
    await ReadOnly()
    assert int(dut.pready.value) == 0
    await FallingEdge(dut.clk)
    assert int(dut.s_axis_tx_tready.value) == (1 << bench.channels) - 1, "tx tready not high in the first cycle"
    assert int(dut.s_axis_obs_tready.value) == 1, "obs tready not high in the first cycle"

    # A write presented in the first cycle after reset
    prdata, error, waits = await apb_raw(dut, GLOBAL["IRQ_ENABLE"].offset, 0x9, True)
    assert error == 0 and waits == 0, f"first write after reset: pslverr {error}, {waits} wait states"
    seen = await bench.read_reg("IRQ_ENABLE")
    assert seen & 0xF == 0x9, f"IRQ_ENABLE {seen:#x} after a write in the first cycle, expected 0x9"

    # A read in the first cycle after another reset
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    prdata, error, waits = await apb_raw(dut, GLOBAL["ID"].offset, 0, False)
    assert (prdata, error, waits) == (control.ID_VALUE, 0, 0), f"first read after reset {prdata:#x} {error} {waits}"
    assert await bench.read_reg("IRQ_ENABLE") == 0, "IRQ_ENABLE not reset"


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_reset_in_traffic(dut):
    rng = random.Random(SEED + 1)
    bench = Bench(dut)
    await bench.start()
    await bench.write_reg("WAIT_TIMEOUT", 1 << 20)
    for ch in range(bench.channels):
        await bench.write_reg("LOOP_DELAY", rng.getrandbits(16), ch)
        await bench.write_reg("SETTLE", 64, ch)
    await bench.write_reg("IRQ_ENABLE", 0xF)

    # A capture waits for a trigger that never comes, with commands queued behind it
    dut.tdd_tx_on.value = 0
    await bench.push(control.capture(0, 512, trig_tdd=True))
    for n in range(6):
        await bench.push(control.status(n % bench.channels))
    await bench.push(control.status(7))
    await bench.cycles(40)
    queued, records, _ = await bench.queue_status()
    assert queued + records > 0

    await bench.reset(5)
    errors = []
    queued, records, overflow = await bench.queue_status()
    if (queued, records, overflow) != (0, 0, 0):
        errors.append(f"QUEUE_STATUS after reset: {queued} queued, {records} records, overflow {overflow}")
    if int(dut.orx_en.value) or int(dut.orx_sel.value):
        errors.append("orx_en or orx_sel not cleared by reset")
    errors += await check_reset_values(bench)
    await bench.cycles(2000)
    record = await bench.pop()
    if record is not None:
        errors.append(f"record {record} after reset")
    assert not errors, "; ".join(errors)
