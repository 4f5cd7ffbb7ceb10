"""The solver bench of dv/unit/solve at the largest build, order 7 and depth 4 (K M = 28)."""

import os
import sys

os.environ["SOLVE_POLY_ORDER"] = "7"
os.environ["SOLVE_MEMORY_DEPTH"] = "4"
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "solve"))

from test_solve import (  # noqa: E402,F401
    every_fma_matches_softfloat,
    ila_matches_lstsq,
    single_tone_is_singular,
    two_pass_matches_numpy,
    zero_capture_is_singular,
)
