import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from model import control
from model.build import LAT_TOTAL
from model.control import GLOBAL
from tb_control import Bench

MARK_I = 0x1234
MARK_Q = -0x2345
HELD_WRITE = 0xA
RESET_CYCLES = 4


def packed_sample(channels, i, q, channel_step=0):
    word = 0
    for channel in range(channels):
        lane = ((q + channel * channel_step) & 0xFFFF) << 16 | ((i + channel * channel_step) & 0xFFFF)
        word |= lane << (32 * channel)
    return word


def lanes(value, channels):
    return [(value >> (32 * channel)) & 0xFFFFFFFF for channel in range(channels)]


class OutputLog:
    """tx_out of every cycle, by the number of the cycle as the interface specification counts it."""

    def __init__(self, dut):
        self.dut = dut
        self.edges = 0
        self.cycles = {}
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.edges += 1
            await ReadOnly()
            # values after edge e are those of cycle e + 1, the cycle that edge e + 1 ends
            self.cycles[self.edges + 1] = (int(self.dut.tx_out_valid.value), int(self.dut.tx_out_data.value))


async def drop_reset(dut):
    """Lower rst_n at a falling edge; the cycle that follows is the first cycle of reset."""
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0


async def raise_reset(bench):
    dut = bench.dut
    for _ in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.regs.reset()
    # the edge that ends this cycle is the first to see rst_n high
    await FallingEdge(dut.clk)


def ready_levels(dut):
    return int(dut.s_axis_tx_tready.value), int(dut.s_axis_obs_tready.value), int(dut.pready.value)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def transfers_in_first_cycle_of_reset(dut):
    """A transfer at each port in the first cycle of reset is refused, and the held APB write
    completes after reset."""
    bench = Bench(dut)
    await bench.start()
    channels = bench.channels
    log = OutputLog(dut)
    dut.tdd_tx_on.value = (1 << channels) - 1
    await bench.write_reg("IRQ_ENABLE", 0x5)

    # APB write whose access phase is the first cycle of reset
    await FallingEdge(dut.clk)
    dut.paddr.value = GLOBAL["IRQ_ENABLE"].offset
    dut.pwdata.value = HELD_WRITE
    dut.pwrite.value = 1
    dut.psel.value = 1
    dut.penable.value = 0
    await drop_reset(dut)
    dut.penable.value = 1
    dut.s_axis_tx_tdata.value = packed_sample(channels, MARK_I, MARK_Q, 0x101)
    dut.s_axis_tx_tvalid.value = (1 << channels) - 1
    dut.s_axis_obs_tdata.value = 0x0ABC_0123
    dut.s_axis_obs_tvalid.value = 1
    await ReadOnly()
    first_reset_cycle = log.edges + 1
    tx_ready, obs_ready, pready = ready_levels(dut)
    assert tx_ready == 0, f"s_axis_tx_tready {tx_ready:#x} in the first cycle of reset"
    assert obs_ready == 0, "s_axis_obs_tready high in the first cycle of reset"
    assert pready == 0, "pready high in the first cycle of reset"

    await FallingEdge(dut.clk)
    dut.s_axis_tx_tvalid.value = 0
    dut.s_axis_obs_tvalid.value = 0
    await raise_reset(bench)

    # The master still holds the write: it completes after reset with the written value
    waits = 0
    while True:
        await ReadOnly()
        if int(dut.pready.value):
            break
        waits += 1
        assert waits < 10, "held APB write never completed after reset"
        await FallingEdge(dut.clk)
    assert int(dut.pslverr.value) == 0, "held APB write completed with PSLVERR"
    await FallingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    seen = await bench.read_reg("IRQ_ENABLE")
    assert seen & 0xF == HELD_WRITE, f"IRQ_ENABLE {seen:#x} after the held write, expected {HELD_WRITE:#x}"

    # The sample offered in the first cycle of reset never leaves
    await bench.cycles(LAT_TOTAL + 8)
    late = [cycle for cycle in range(first_reset_cycle, log.edges) if log.cycles[cycle][0]]
    assert not late, f"tx_out valid in cycles {late[:4]} after a sample offered only in reset"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def transfers_in_first_cycle_after_reset(dut):
    """Each port takes a transfer in the first cycle after reset: a sample on every channel comes out
    unchanged LAT_TOTAL cycles later, the observation input is ready, and an APB read set up in that
    cycle completes without wait states."""
    bench = Bench(dut)
    await bench.start()
    channels = bench.channels
    log = OutputLog(dut)
    dut.tdd_tx_on.value = (1 << channels) - 1

    # Stream and observation transfers
    await drop_reset(dut)
    await raise_reset(bench)
    dut.s_axis_tx_tdata.value = packed_sample(channels, MARK_I, MARK_Q, 0x101)
    dut.s_axis_tx_tvalid.value = (1 << channels) - 1
    dut.s_axis_obs_tdata.value = 0x0ABC_0123
    dut.s_axis_obs_tvalid.value = 1
    await ReadOnly()
    presented = log.edges + 1
    tx_ready, obs_ready, _ = ready_levels(dut)
    assert tx_ready == (1 << channels) - 1, f"s_axis_tx_tready {tx_ready:#x} in the first cycle after reset"
    assert obs_ready == 1, "s_axis_obs_tready low in the first cycle after reset"
    await FallingEdge(dut.clk)
    dut.s_axis_tx_tvalid.value = 0
    dut.s_axis_obs_tvalid.value = 0

    await bench.cycles(LAT_TOTAL + 4)
    out = [cycle for cycle in range(presented, log.edges) if log.cycles[cycle][0]]
    assert out, "the sample of the first cycle after reset never left"
    valid, data = log.cycles[out[0]]
    assert valid == (1 << channels) - 1, f"tx_out_valid {valid:#x}"
    assert out[0] - presented == LAT_TOTAL, f"latency {out[0] - presented}, expected {LAT_TOTAL}"
    expected = lanes(packed_sample(channels, MARK_I, MARK_Q, 0x101), channels)
    assert lanes(data, channels) == expected, f"tx_out {lanes(data, channels)}, expected {expected}"
    assert len(out) == 1, f"valid outputs in cycles {out}"

    # APB read set up in the first cycle after reset
    await drop_reset(dut)
    await raise_reset(bench)
    dut.paddr.value = GLOBAL["ID"].offset
    dut.pwrite.value = 0
    dut.psel.value = 1
    dut.penable.value = 0
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    await ReadOnly()
    result = (int(dut.pready.value), int(dut.prdata.value), int(dut.pslverr.value))
    assert result == (1, control.ID_VALUE, 0), f"first read after reset: pready, prdata, pslverr {result}"
    await FallingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
