import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from params_tests import (  # noqa: E402,F401
    build_latency,
    every_pairing_swaps,
    all_channels_adapt,
    full_scale_last_node,
    ila_round,
    last_node_gaps_and_swaps,
    lms_round,
    random_traffic,
    reset_during_cross_swap,
    reset_during_stage_swap,
    swap_at_sample,
    wide_latency_per_mode,
    wide_random_traffic,
    wide_swap_even_odd,
)
