import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from cfr_firmware_setting import NOMINAL_RMS, SAMPLES, choose  # noqa: E402
from tb_wide_cfr import wide_band_pulse, wide_nr_fixed  # noqa: E402

# The narrow rule on 200 MHz carriers, trained on seeds that no test uses
TRAINING_SEEDS = range(2000, 2064)


def main():
    choose(wide_band_pulse(), [wide_nr_fixed(seed, SAMPLES, NOMINAL_RMS) for seed in TRAINING_SEEDS])


if __name__ == "__main__":
    main()
