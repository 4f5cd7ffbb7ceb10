"""The LMS pass tests of dv/unit/obs on a 64-node gain table, at order 7 and depth 4."""

import os
import sys

os.environ["OBS_LUT_NODES"] = "64"
os.environ["OBS_POLY_ORDER"] = "7"
os.environ["OBS_MEMORY_DEPTH"] = "4"
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "obs"))

from test_lms_pass import (  # noqa: E402,F401
    test_lms_back_to_back,
    test_lms_blocks,
    test_lms_full_scale,
)
