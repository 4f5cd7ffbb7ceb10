"""The observation bench of dv/unit/obs at the largest build, order 7 and depth 4."""

import os
import sys

os.environ["OBS_POLY_ORDER"] = "7"
os.environ["OBS_MEMORY_DEPTH"] = "4"
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "obs"))

from test_obs import (  # noqa: E402,F401
    test_align_fraction_and_gain,
    test_corr_passes,
)
from test_obs_ep import test_ep_window_edges  # noqa: E402,F401
