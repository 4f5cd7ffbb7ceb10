import cocotb
import numpy as np

from tb_sample import TAIL, Stimulus, check_channels, configure_cfr, counters, prepared
from tb_stimulus import gaussian_iq, sinc_pulse

SEED = 7373
DISABLED = 0x8000
THRESHOLD = 15000
CLUSTERS = (300, 800, 1300)  # six peaks ten samples apart in each
PEAKS = 6
SPACING = 10


@cocotb.test()
async def stage_two_generators(dut):
    """Stage 1 disabled and clusters of six peaks for stage 2, whose four generators all start a pulse
    and which skips the last two of each cluster, bit-exact with the channel model."""
    bench, models = await prepared(dut)
    rng = np.random.default_rng(SEED)
    pulse = sinc_pulse(0.1)
    for channel in range(bench.channels):
        await configure_cfr(bench, models, channel, (DISABLED, THRESHOLD), (3, 3), (None, pulse))

    n = 1800
    stim = Stimulus(n, bench.channels)
    for channel in range(bench.channels):
        stim.valid[: n - TAIL, channel] = 1
        stim.i[:, channel], stim.q[:, channel] = gaussian_iq(rng, n, 1500)
    for start in CLUSTERS:
        for k in range(PEAKS):
            amplitude, phase = rng.uniform(20000, 30000), rng.uniform(0, 2 * np.pi)
            stim.i[start + k * SPACING, :] = int(round(amplitude * np.cos(phase)))
            stim.q[start + k * SPACING, :] = int(round(amplitude * np.sin(phase)))
    rec = await bench.run(stim)
    assert check_channels(models, stim, rec, dut._log) == 0

    # Stage 1 is disabled, so every skipped peak is a stage 2 peak
    _, skipped = counters(dut, bench.channels)
    for channel, model in enumerate(models):
        dut._log.info("ch%d: skipped %d, model %d", channel, skipped[channel], model.last.skipped)
        assert model.last.skipped >= len(CLUSTERS), f"ch{channel}: the model skips {model.last.skipped}"
        assert skipped[channel] == model.last.skipped
