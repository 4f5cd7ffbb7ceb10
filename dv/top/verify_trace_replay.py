import argparse
import pickle
import sys
from pathlib import Path
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from model import align, control  # noqa: E402
from tb_loop import LOOP_DELAY, qam_loop  # noqa: E402
from tb_verify_trace import CaptureTracer, RefitTrace  # noqa: E402

CHANNEL = 1
LENGTH = 1024
WINDOW = 64
FRACTION_STEP = 1


class Log:
    def info(self, text):
        print(text)

    error = info


def offline_tracer(saved, channel=CHANNEL, channels=4, order=5, depth=3):
    bench = SimpleNamespace(channels=channels, order=order, depth=depth, dut=None, log=Log())
    loop = qam_loop(bench)
    loop.obs_sent = saved["obs_sent"]
    loop.tx_raw = saved["tx_raw"]
    loop.tdd_override = saved["tdd_override"]
    loop.input_offset = saved["input_offset"]
    tracer = CaptureTracer.__new__(CaptureTracer)
    tracer.bench = bench
    tracer.loop = loop
    tracer.ch = channel
    tracer.heads = list(saved["heads"])
    tracer.ep_peak = control.GLOBAL["EP_PEAK"].reset
    tracer.corr_len = control.GLOBAL["ALIGN_CORR_LEN"].reset
    tracer.min_peak = control.GLOBAL["ALIGN_MIN_PEAK"].reset
    tracer.path = loop.paths[channel].pa
    tracer.source = loop.source.x[:, channel]
    return tracer


def best_fraction(tracer, head, record):
    """Lag and fraction of the lowest EP over lags lag - 1 .. lag + 1 and every fraction step."""
    start = tracer.find_start(*head)
    image, _ = tracer.image(start, LENGTH, LOOP_DELAY)
    best = None
    for lag in (record.block[0] - 1, record.block[0], record.block[0] + 1):
        for mu in range(-160, 161, FRACTION_STEP):
            found = align.align_at(image, lag, mu, ep_peak=tracer.ep_peak)
            if found.status != align.ALIGN_OK:
                continue
            ep = align.error_power(*align.stream(image, found), peak=tracer.ep_peak)
            if best is None or ep < best[0]:
                best = (ep, lag, mu)
    return best


def replay(path):
    with open(path, "rb") as file:
        saved = pickle.load(file)
    tracer = offline_tracer(saved)
    trace = RefitTrace(tracer, LOOP_DELAY, WINDOW, LENGTH)
    trace.kept = saved["kept"]
    trace.solve_block = saved["solve_block"]
    trace.verify_block = saved["verify_block"]
    decision = saved["decision"]
    print(f"refit {saved['number']}: {decision.text()}")
    result = trace.analyse(saved["number"], decision, saved["candidate"])
    baseline, verify, _ = result
    for label, head, record in (("SOLVE", saved["heads"][0], baseline), ("VERIFY", saved["heads"][1], verify)):
        ep, lag, mu = best_fraction(tracer, head, record)
        print(f"refit {saved['number']} {label} capture: best EP {ep:.4e} at lag {lag} mu {mu}, "
              f"block {record.block_ep:.4e} at lag {record.block[0]} mu {record.block[2]}")


def main():
    parser = argparse.ArgumentParser(description="trace of the refits saved by a traced run")
    parser.add_argument("folder", type=Path, help="run folder holding refit_NN.pickle")
    parser.add_argument("numbers", type=int, nargs="*", help="refits to trace, every one if none")
    args = parser.parse_args()
    for path in sorted(args.folder.glob("refit_*.pickle")):
        if not args.numbers or int(path.stem.split("_")[1]) in args.numbers:
            replay(path)


if __name__ == "__main__":
    main()
