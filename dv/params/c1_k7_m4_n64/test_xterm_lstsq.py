import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "top"))

import cocotb  # noqa: E402

from test_xterm_adapt import lstsq_cases  # noqa: E402


@cocotb.test(timeout_time=1200, timeout_unit="ms")
async def test_solve_matches_lstsq(dut):
    """ILA with every cross term of the largest build enabled against numpy.linalg.lstsq."""
    await lstsq_cases(dut, every_only=True)
