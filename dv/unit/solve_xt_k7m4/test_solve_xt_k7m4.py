"""The solver bench of dv/unit/solve at order 7, depth 4 and four cross terms, the largest n of 52."""

import os
import sys

os.environ["SOLVE_POLY_ORDER"] = "7"
os.environ["SOLVE_MEMORY_DEPTH"] = "4"
os.environ["SOLVE_LUT_NODES"] = "64"
os.environ["SOLVE_CROSS_TERMS"] = "4"
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "solve"))

from test_solve import ila_cross_matches_lstsq, ila_matches_lstsq  # noqa: E402,F401
from test_solve_replica import (  # noqa: E402,F401
    replica_load_cross_bank_for_solve_without_terms,
    replica_load_plain_bank_for_solve_with_terms,
    two_pass_replica_loads_without_terms,
)
