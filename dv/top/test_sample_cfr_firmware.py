import cocotb

from tb_ofdm import band_pulse
from tb_sample import prepared
from test_sample_cfr import nr_input, papr_run

# Chosen by cfr_firmware_setting.py on its training seeds 1000 to 1063, never on the seeds below
FIRMWARE_THRESHOLDS = (14552, 14469)  # 7.95 and 7.90 dB above -15 dBFS rms
FIRST_SEED = 16
RUNS = 4


@cocotb.test()
async def cfr_papr_nr_firmware_setting(dut):
    """Fully loaded NR carriers with the thresholds firmware programs for 8.0 dB, the same on every channel
    and seed."""
    bench, models = await prepared(dut)
    errors = []
    table = []
    for run in range(RUNS):
        seeds = [FIRST_SEED + bench.channels * run + channel for channel in range(bench.channels)]
        found, figures = await papr_run(dut, bench, models, nr_input(None, seeds), band_pulse(), label=f"run {run} ",
                                        fixed_thresholds=FIRMWARE_THRESHOLDS)
        errors += found
        table += [(channel, seed, *figure) for channel, (seed, figure) in enumerate(zip(seeds, figures))]
    for channel, seed, papr_in, papr_out, evm in sorted(table):
        dut._log.info("ch%d seed %d: PAPR in %.2f dB, out %.2f dB, added EVM %.2f %%", channel, seed, papr_in,
                      papr_out, 100 * evm)
    assert not errors, "; ".join(errors)
