import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from model.cfr import cfr_stage  # noqa: E402
from tb_ofdm import added_evm, band_pulse, nr_downlink, papr_db, to_fixed  # noqa: E402

SAMPLES = 16384
NOMINAL_RMS = 32768 * 10 ** (-15 / 20)  # -15 dBFS, the level firmware sets up the carriers for
TRAINING_SEEDS = range(1000, 1064)
WINDOW = 4
AIM_DB = 8.0
MARGIN_DB = 0.05  # left below the aim for seeds outside the training set
STAGE1_DB = np.round(np.arange(7.80, 8.601, 0.05), 2)
STAGE2_DB = np.round(np.arange(7.80, 8.001, 0.05), 2)


def thresholds(offsets_db):
    return tuple(int(NOMINAL_RMS * 10 ** (db / 20)) for db in offsets_db)


def two_stages(x_i, x_q, setting, pulse):
    valid = np.ones(len(x_i), dtype=np.int64)
    y_i, y_q = x_i, x_q
    for threshold in setting:
        y_i, y_q, _ = cfr_stage(y_i, y_q, valid, np.full(len(x_i), threshold), np.full(len(x_i), WINDOW), pulse)
    return y_i, y_q


def figures(offsets_db, inputs, pulse):
    setting = thresholds(offsets_db)
    result = []
    for x_i, x_q in inputs:
        y_i, y_q = two_stages(x_i, x_q, setting, pulse)
        x = x_i + 1j * x_q
        y = y_i + 1j * y_q
        result.append((papr_db(y), added_evm(x, y)))
    return np.array(result)


def choose(pulse, inputs):
    """Of the settings whose worst training PAPR keeps the margin, the one with the lowest worst EVM,
    then the lowest mean EVM."""
    candidates = []
    for stage1 in STAGE1_DB:
        for stage2 in STAGE2_DB:
            result = figures((stage1, stage2), inputs, pulse)
            papr, evm = result[:, 0].max(), result[:, 1].max()
            print(f"{stage1:.2f} {stage2:.2f} dB: PAPR out max {papr:.3f} dB, added EVM max {100 * evm:.2f} %, "
                  f"mean {100 * result[:, 1].mean():.2f} %", flush=True)
            if papr <= AIM_DB - MARGIN_DB:
                candidates.append((round(evm, 6), round(result[:, 1].mean(), 6), stage1, stage2, result))

    _, _, stage1, stage2, result = min(candidates, key=lambda item: item[:4])
    over = int((result[:, 1] > 0.025).sum())
    print(f"chosen: stage 1 at {stage1:.2f} dB, stage 2 at {stage2:.2f} dB above {NOMINAL_RMS:.1f}, thresholds "
          f"{thresholds((stage1, stage2))}; on {len(inputs)} training seeds PAPR out {result[:, 0].min():.2f} to "
          f"{result[:, 0].max():.2f} dB, added EVM {100 * result[:, 1].min():.2f} to {100 * result[:, 1].max():.2f} %, "
          f"{over} above 2.5 %")


def main():
    inputs = [to_fixed(nr_downlink(np.random.default_rng(seed), SAMPLES, NOMINAL_RMS, coreset_prbs=None))
              for seed in TRAINING_SEEDS]
    choose(band_pulse(), inputs)


if __name__ == "__main__":
    main()
