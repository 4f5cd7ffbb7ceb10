"""The LMS tests of dv/unit/solve with a 16-node gain table."""

import os
import sys

os.environ["SOLVE_LUT_NODES"] = "16"
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "solve"))

from test_solve_lms import (  # noqa: E402,F401
    lms_abort_in_loop,
    lms_divergence_is_singular,
    lms_matches_reference,
    lms_range_edges,
    lms_rise_rolls_back,
    lms_step_sizes,
)
