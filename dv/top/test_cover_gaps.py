import cocotb
import numpy as np

import coverage_model
from model.ingress import AT_SAMPLE
from tb_cover_sample import cover_gap_pattern, save
from tb_sample import TAIL, Stimulus, index_at, prepared, write_all_tables
from tb_stimulus import gaussian_iq
from test_sample_swap import run_and_check

SEED = 6262
VALID_SHARE = 0.3  # sparse: fewer than half of the cycles carry a sample


@cocotb.test()
async def swap_under_sparse_gaps(dut):
    """Both stages swap at a sample index on every channel while fewer than a third of the cycles carry a
    sample, bit-exact with the channel model (the sparse bins of both gap-pattern points)."""
    bench, models = await prepared(dut)
    rng = np.random.default_rng(SEED)
    n = 1200 + 600 * bench.channels + TAIL
    stim = Stimulus(n, bench.channels)
    for channel in range(bench.channels):
        stim.valid[: n - TAIL, channel] = (rng.random(n - TAIL) < VALID_SHARE).astype(np.int64)
        stim.i[:, channel], stim.q[:, channel] = gaussian_iq(rng, n, 9000)

    cycle, _ = write_all_tables(stim, rng, bench.build, 2)
    for channel in range(bench.channels):
        stim.arm(cycle + 1, channel, AT_SAMPLE, sample=index_at(stim, channel, cycle + 1) + 20)
    await run_and_check(dut, bench, models, stim)
    for channel in range(bench.channels):
        cover_gap_pattern(coverage_model.gap_class(stim.valid[:, channel]))
    save()
