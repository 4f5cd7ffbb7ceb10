import argparse
import pickle
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from model import lsq, pa, signals  # noqa: E402

ORDER = 5
DEPTH = 3
NODES = 32
CAPTURE_LEN = 1024
MU = 2.0 ** -9
SWEEPS = 4
MODEL_MARGIN = 16
ACLR_WINDOW = 8192


def adapted(saved, fractional):
    """The float model of the test, adapted on the source rows of the block's kept rounds."""
    x = saved["source"]
    reference = lsq.JointLoop(pa.PowerAmplifier(saved["drive"]).block, ORDER, DEPTH, capture=CAPTURE_LEN,
                              nodes=NODES, fractional=fractional)
    for stage, row in saved["kept_rows"]:
        rows = np.roll(x, MODEL_MARGIN - row)
        if stage == "poly":
            reference.round(rows, start=MODEL_MARGIN)
        else:
            reference.table_round(rows, MU, SWEEPS, start=MODEL_MARGIN)
    return reference


def window_aclr(output, first_rows):
    return np.array([signals.aclr_db(np.roll(output, -row)[:ACLR_WINDOW]) for row in first_rows])


def replay(path):
    with open(path, "rb") as file:
        saved = pickle.load(file)
    x = saved["source"]
    rows = saved["first_rows"]
    step = rows[1] - rows[0]
    block = np.array([signals.aclr_db(saved["output"][k * step:k * step + ACLR_WINDOW]) for k in range(len(rows))])
    print(f"block over {len(rows)} window starts: {block.min():.2f} to {block.max():.2f} dB; first window "
          f"{block[0]:.2f} dB, {signals.aclr_db(saved['output'][:ACLR_WINDOW - 1]):.2f} dB one sample short")
    for fractional in (True, False):
        reference = adapted(saved, fractional)
        label = "aligned" if fractional else "zero-delay"
        models = {"periodic output": reference.output(x),
                  "output from a zero history": reference.pa_block(reference.actuate(x))}
        for name, output in models.items():
            model = window_aclr(output, rows)
            gap = block - model
            wrapped = np.array([row + ACLR_WINDOW > len(x) for row in rows])
            print(f"{label} model, {name}: {model.min():.2f} to {model.max():.2f} dB, block minus model "
                  f"{gap.min():+.2f} to {gap.max():+.2f} dB (mean {gap.mean():+.2f}); first window "
                  f"{model[0]:.2f} dB; windows over the record's start {gap[wrapped].mean():+.2f}, "
                  f"others {gap[~wrapped].mean():+.2f}")
        if fractional:
            print(f"  fractions {[f'{256 * f:.0f}/256' for f in reference.fractions]}")


def main():
    parser = argparse.ArgumentParser(description="ACLR of the table test's final banks over window starts")
    parser.add_argument("pickle", type=Path, help="table_aclr.pickle of the run folder")
    replay(parser.parse_args().pickle)


if __name__ == "__main__":
    main()
