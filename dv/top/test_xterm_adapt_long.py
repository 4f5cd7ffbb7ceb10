import cocotb

from test_xterm_adapt import PRE_TAPS, linearization


@cocotb.test(timeout_time=6000, timeout_unit="ms")
async def test_xterm_table_aclr(dut):
    """Three polynomial rounds and table rounds to TRACKING, with and without cross terms, on the
    requirements' PA."""
    await linearization(dut, tables=True)


@cocotb.test(timeout_time=6000, timeout_unit="ms")
async def test_xterm_table_aclr_prefilter(dut):
    """The same comparison on a PA with a three-tap filter on each side of the TWT."""
    await linearization(dut, pre_taps=PRE_TAPS, tables=True)
