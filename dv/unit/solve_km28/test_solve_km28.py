"""The solver bench of dv/unit/solve at the largest build, order 7, depth 4 (K M = 28) and 64 table
nodes."""

import os
import sys

os.environ["SOLVE_POLY_ORDER"] = "7"
os.environ["SOLVE_MEMORY_DEPTH"] = "4"
os.environ["SOLVE_LUT_NODES"] = "64"
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "solve"))

import cocotb  # noqa: E402

from test_solve_lms import (  # noqa: E402,F401
    lms_abort_in_table_writes,
    lms_matches_reference,
    lms_range_edges,
    lms_rise_rolls_back,
    lms_step_sizes,
)
from test_solve import (  # noqa: E402,F401
    check_two_pass,
    every_fma_matches_softfloat,
    ila_matches_lstsq,
    single_tone_is_singular,
    two_pass_matches_numpy,
    zero_capture_is_singular,
)


@cocotb.test()
async def two_pass_well_conditioned(dut):
    """A milder amplifier (gain 0.2 r^2, turn 0.4 r^2, memory 0.05) keeps the envelope of x close to
    that of y, so the equilibrated second-fit matrix has a condition number of about 520, within the
    1e3 that the lstsq check needs. The second fit still differs from the first by 0.7%."""
    await check_two_pass(dut, seed=6, gain=0.2, turn=0.4, memory=0.05)
