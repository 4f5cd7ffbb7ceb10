import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from tb_sample import CLOCK_HIGH_PS, CLOCK_PERIOD_PS

RESET_CYCLES = 4
IDLE_CYCLES = 200

CONTROL_OUTPUTS = (
    "pready",
    "pslverr",
    "s_axis_tx_tready",
    "tx_out_valid",
    "s_axis_obs_tready",
    "orx_sel",
    "orx_en",
    "irq",
)


@cocotb.test()
async def controls_known_after_reset(dut):
    """From an unknown start, every control output is known from the first cycle after reset."""
    for port in ("rst_n", "psel", "penable", "pwrite", "s_axis_tx_tvalid", "tdd_tx_on", "s_axis_obs_tvalid"):
        getattr(dut, port).value = 0
    for port in ("paddr", "pwdata", "pstrb", "pprot", "s_axis_tx_tdata", "s_axis_obs_tdata", "s_axis_obs_tdest"):
        getattr(dut, port).value = 0
    Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps", period_high=CLOCK_HIGH_PS).start(start_high=False)

    for _ in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    unknown = []
    for cycle in range(IDLE_CYCLES):
        await FallingEdge(dut.clk)
        if not dut.controls_known.value.is_resolvable or int(dut.controls_known.value) != 1:
            unknown.append(cycle)
    for cycle in unknown[:1]:
        for name in CONTROL_OUTPUTS:
            dut._log.error("cycle %d after reset: %s = %s", cycle, name, getattr(dut, name).value)
    assert not unknown, f"control outputs unknown in {len(unknown)} of {IDLE_CYCLES} cycles after reset"
