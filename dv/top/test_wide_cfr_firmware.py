import cocotb
import numpy as np

from tb_ofdm import added_evm, papr_db
from tb_wide_cfr import (
    WIDE_LATENCY,
    configure_wide,
    run_wide,
    set_sequence,
    skipped_errors,
    wide_band_pulse,
    wide_nr_fixed,
    wide_prepared,
    wide_stimulus,
)

# Chosen by cfr_wide_firmware_setting.py on its training seeds 2000 to 2063, never on the seeds below
FIRMWARE_THRESHOLDS = (14721, 14469)  # 8.05 and 7.90 dB above -15 dBFS rms
WINDOWS = (4, 4)
NOMINAL_RMS = 32768 * 10 ** (-15 / 20)
SAMPLES = 16384
FIRST_SEED = 100
RUNS = 4
PAIRS = (0, 1)
PAPR_TARGET_DB = 8.0
EVM_LIMIT = 0.025


@cocotb.test()
async def wide_cfr_papr_nr_firmware_setting(dut):
    """Two fully loaded 100 MHz NR carriers at 737.28 Msps on every wide transmitter, with the thresholds
    firmware programs for 8.0 dB, to 8.0 dB PAPR at 0.1 % CCDF with at most 2.5 % added EVM."""
    bench, _, wide = await wide_prepared(dut, PAIRS)
    pulse = wide_band_pulse()
    for transmitter in wide.values():
        await configure_wide(bench, transmitter, FIRMWARE_THRESHOLDS, WINDOWS, (pulse, pulse))

    beats = SAMPLES // 2
    errors = []
    table = []
    failures = 0
    for run in range(RUNS):
        stim = wide_stimulus(bench, beats)
        inputs = {}
        for pair in wide:
            seed = FIRST_SEED + len(PAIRS) * run + pair
            inputs[pair] = (seed, *wide_nr_fixed(seed, SAMPLES, NOMINAL_RMS))
            set_sequence(stim, pair, inputs[pair][1], inputs[pair][2])
        rec, found = await run_wide(dut, bench, wide, stim, label=f"run {run}: ")
        failures += found

        out = slice(WIDE_LATENCY, WIDE_LATENCY + beats)
        for pair, (seed, x_i, x_q) in inputs.items():
            y = np.empty(SAMPLES, dtype=complex)
            for lane in range(2):
                y[lane::2] = rec.i[out, 2 * pair + lane] + 1j * rec.q[out, 2 * pair + lane]
            x = x_i + 1j * x_q
            papr_in, papr_out, evm = papr_db(x), papr_db(y), added_evm(x, y)
            table.append((pair, seed, papr_in, papr_out, evm))
            if papr_out > PAPR_TARGET_DB:
                errors.append(f"pair {pair} seed {seed}: PAPR {papr_out:.2f} dB")
            if evm > EVM_LIMIT:
                errors.append(f"pair {pair} seed {seed}: added EVM {100 * evm:.2f} %")

    for pair, seed, papr_in, papr_out, evm in sorted(table):
        dut._log.info("pair %d seed %d: PAPR in %.2f dB, out %.2f dB, added EVM %.2f %%", pair, seed, papr_in,
                      papr_out, 100 * evm)
    for transmitter in wide.values():
        dut._log.info("pair %d: model skipped %d peaks", transmitter.pair, transmitter.skipped_total)
    errors += await skipped_errors(bench, wide)
    assert failures == 0, f"{failures} lane samples differ from the model"
    assert not errors, "; ".join(errors)
