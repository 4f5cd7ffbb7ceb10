"""The LMS pass tests of dv/unit/obs on a 16-node gain table."""

import os
import sys

os.environ["OBS_LUT_NODES"] = "16"
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "obs"))

from test_lms_pass import (  # noqa: E402,F401
    test_lms_back_to_back,
    test_lms_blocks,
    test_lms_full_scale,
)
