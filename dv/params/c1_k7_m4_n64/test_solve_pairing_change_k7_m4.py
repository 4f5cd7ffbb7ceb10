import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "top"))

import cocotb  # noqa: E402

from tb_pairing_change import pairing_change  # noqa: E402


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def ila_after_cross_bank(dut):
    """SOLVE ila with PAIRING 0 after a committed bank with one cross term, against lstsq."""
    await pairing_change(dut, two_pass=False)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def two_pass_after_cross_bank(dut):
    """The same with two_pass."""
    await pairing_change(dut, two_pass=True)
