import argparse
import pickle
import sys
from pathlib import Path

import numpy as np
from scipy.optimize import minimize_scalar

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from model import align, control, lsq, pa, verify_stats  # noqa: E402
from model.control import Status  # noqa: E402
from tb_loop import LAT_TAP, LAT_TAP_TO_OUT, LOOP_DELAY  # noqa: E402
from tb_verify_trace import TX_OFFSETS  # noqa: E402
from verify_trace_replay import offline_tracer  # noqa: E402

CHANNEL = 2
LENGTH = 1024
WINDOW = 64
MODEL_MARGIN = 16
ORDER = 5
DEPTH = 3


def least_ep(tracer, head, block):
    """Lowest EP of a capture over lags block - 1 .. block + 1 and every fraction."""
    start = tracer.find_start(*head)
    image, _ = tracer.image(start, LENGTH, LOOP_DELAY)
    best = None
    for lag in (block[0] - 1, block[0], block[0] + 1):
        for mu in range(-160, 161):
            found = align.align_at(image, lag, mu, ep_peak=tracer.ep_peak)
            if found.status != align.ALIGN_OK:
                continue
            ep = align.error_power(*align.stream(image, found), peak=tracer.ep_peak)
            if best is None or ep < best[0]:
                best = (ep, lag, mu)
    return best


def window_eps(source, amplifier, coefs, length=LENGTH, step=64):
    """Floating-point EP of a bank over every window of the periodic source, each at its best delay and
    gain, with the peaks left out as the block leaves them out."""
    n = len(source)
    y = amplifier.block(lsq.actuator(np.tile(source, 2), coefs, ORDER, DEPTH))[n:]
    spectrum = np.fft.fft(source)
    ramp = -2j * np.pi * np.fft.fftfreq(n)
    eps = []
    for first in range(0, n, step):
        rows = (first + np.arange(length)) % n

        def error(delay):
            reference = np.fft.ifft(spectrum * np.exp(ramp * delay))[rows]
            return lsq.error_power(reference, y[rows] * lsq.normalise(reference, y[rows]), lsq.EP_PEAK)

        eps.append(minimize_scalar(error, bounds=(-verify_stats.DELAY_SEARCH, verify_stats.DELAY_SEARCH),
                                   method="bounded").fun)
    return np.array(eps)


def spread(label, kept, candidate, margin, floor):
    """Window spread of a kept bank and the share of window pairs in which the rise test rolls back the
    candidate, the baseline taken on one window with the kept bank and the EP on another with the
    candidate."""
    pairs = kept[:, None] / kept[None, :]
    limit = kept * (1.0 + margin) + floor
    rolled = np.mean(candidate[None, :] > limit[:, None])
    print(f"  {label}: kept bank over {len(kept)} windows {kept.min():.2e} to {kept.max():.2e} (median "
          f"{np.median(kept):.2e}), ratio of two windows p95 {np.percentile(pairs, 95):.2f}, max {pairs.max():.2f}; "
          f"candidate {candidate.min():.2e} to {candidate.max():.2e}; rise test rolls the candidate back in "
          f"{100 * rolled:.1f}% of window pairs")


def active_bank(tracer, first_cycle, length):
    """Polynomial bank that best reproduces tx_out over the rows of a window, by least squares."""
    loop = tracer.loop
    n = len(tracer.source)
    columns = lsq.basis(np.tile(tracer.source, 2), ORDER, DEPTH)
    rows = (np.arange(length) + loop.input_index(first_cycle - LAT_TAP)) % n
    best = None
    for offset in TX_OFFSETS:
        first = first_cycle + LAT_TAP_TO_OUT + offset
        words = [w >> (32 * CHANNEL) & 0xFFFFFFFF for w in loop.tx_raw[first:first + length]]
        tx = np.array([((w & 0xFFFF) ^ 0x8000) - 0x8000 + 1j * (((w >> 16) ^ 0x8000) - 0x8000)
                       for w in words]) / 32768.0
        a = columns[n + rows]
        coefs = np.linalg.lstsq(a, tx, rcond=None)[0]
        residual = np.sqrt(np.mean(np.abs(a @ coefs - tx) ** 2) / np.mean(np.abs(tx) ** 2))
        if best is None or residual < best[1]:
            best = (coefs, residual, offset)
    return best


def replay(path, windows=False):
    with open(path, "rb") as file:
        saved = pickle.load(file)
    tracer = offline_tracer(saved, channel=CHANNEL, order=ORDER, depth=DEPTH)
    loop = tracer.loop
    x = tracer.source
    path_pa = loop.paths[CHANNEL].pa
    amplifier = pa.PowerAmplifier(path_pa.drive, path_pa.taps)
    reference = lsq.IlaLoop(pa.PowerAmplifier(path_pa.drive).block, ORDER, DEPTH)
    margin = control.bits_f32(control.GLOBAL["VERIFY_MARGIN"].reset)
    floor = control.bits_f32(control.GLOBAL["VERIFY_FLOOR"].reset)

    def long_run(coefs):
        return verify_stats.long_run_ep(x, amplifier, coefs, ORDER, DEPTH)

    heads = saved["heads"]
    print(f"{len(heads)} captures traced, {len(saved['rounds'])} attempts")
    model_kept = reference.coefs
    for number, entry in enumerate(saved["rounds"]):
        status = Status(entry["status"]).name
        solve_head, verify_head = heads[2 * number], heads[2 * number + 1]
        banks = {"model kept": model_kept}
        solve = tracer.trace(solve_head, entry["solve_block"], LENGTH, WINDOW, entry["solve_ep"], banks, LOOP_DELAY)

        # Model refit on the rows of the block's capture, from the model's last kept bank
        row = entry["row"]
        trial = lsq.IlaLoop(reference.pa_block, ORDER, DEPTH)
        trial.coefs = model_kept
        model_candidate = trial.round(np.roll(x, MODEL_MARGIN - row), start=MODEL_MARGIN)
        model_baseline = trial.eps[-1]

        verify = tracer.trace(verify_head, entry["verify_block"], LENGTH, WINDOW, entry["verify_ep"],
                              {"model kept": model_kept, "model candidate": model_candidate}, LOOP_DELAY)

        # Banks on air, recovered from tx_out over each capture window
        block_before, residual_before, _ = active_bank(tracer, solve.start + align.A0, LENGTH)
        block_candidate, residual_candidate, _ = active_bank(tracer, verify.start + align.A0, LENGTH)

        kept_ep = long_run(model_kept)
        candidate_ep = long_run(model_candidate)
        block_before_ep = long_run(block_before)
        block_candidate_ep = long_run(block_candidate)
        threshold = verify_stats.threshold_ratio(kept_ep, margin, floor) if number else float("nan")
        print(f"round {entry['round']} attempt {entry.get('attempt', 1)}: VERIFY {status}, "
              f"baseline {entry['solve_ep']:.4e}, EP {entry['verify_ep']:.4e}, "
              f"ratio {entry['verify_ep'] / entry['solve_ep']:.2f}, row {row}, analysis row of SOLVE capture "
              f"{solve.first_row}, of VERIFY capture {verify.first_row}")
        print(f"  SOLVE capture: {solve.text()}")
        print(f"  VERIFY capture: {verify.text()}")
        for label, head, record in (("SOLVE", solve_head, solve), ("VERIFY", verify_head, verify)):
            ep, lag, mu = least_ep(tracer, head, record.block)
            print(f"  {label} least EP {ep:.4e} at lag {lag} mu {mu}, block {record.block_ep:.4e} "
                  f"({record.block_ep / ep:.2f} times)")
        print(f"  model: baseline {model_baseline:.4e}, long-run EP kept {kept_ep:.4e}, refit {candidate_ep:.4e}, "
              f"ratio {candidate_ep / kept_ep:.2f} against threshold {threshold:.2f}")
        print(f"  model float EP by window: kept on SOLVE rows {tracer.window_ep(model_kept, solve):.4e}, "
              f"refit on VERIFY rows {tracer.window_ep(model_candidate, verify):.4e}, "
              f"kept on VERIFY rows {tracer.window_ep(model_kept, verify):.4e}")
        print(f"  block banks from tx_out (residual {residual_before:.1e}, {residual_candidate:.1e}): long-run EP "
              f"before {block_before_ep:.4e}, candidate {block_candidate_ep:.4e}, "
              f"ratio {block_candidate_ep / block_before_ep:.2f}; on the VERIFY rows candidate "
              f"{tracer.window_ep(block_candidate, verify):.4e}, before {tracer.window_ep(block_before, verify):.4e}; "
              f"on the SOLVE rows before {tracer.window_ep(block_before, solve):.4e}")
        print(f"  block candidate against model refit: relative difference "
              f"{np.linalg.norm(block_candidate - model_candidate) / np.linalg.norm(model_candidate):.3f}")
        if windows and number:
            before_windows = window_eps(x, amplifier, block_before)
            candidate_windows = window_eps(x, amplifier, block_candidate)
            spread("block banks", before_windows, candidate_windows, margin, floor)
            spread("model banks", window_eps(x, amplifier, model_kept), window_eps(x, amplifier, model_candidate),
                   margin, floor)
            below = np.mean(before_windows < tracer.window_ep(block_before, solve))
            above = np.mean(candidate_windows > tracer.window_ep(block_candidate, verify))
            print(f"  windows below the baseline window of the kept bank {100 * below:.1f}%, above the VERIFY "
                  f"window of the candidate {100 * above:.1f}%")
            spread(f"block banks, {control.CAP_LEN_MAX}-row windows",
                   window_eps(x, amplifier, block_before, control.CAP_LEN_MAX),
                   window_eps(x, amplifier, block_candidate, control.CAP_LEN_MAX), margin, floor)
        if entry["status"] != Status.ROLLED_BACK:
            model_kept = model_candidate


def main():
    parser = argparse.ArgumentParser(description="trace of the three-round test saved by its run")
    parser.add_argument("pickle", type=Path, help="three_rounds.pickle of the run folder")
    parser.add_argument("--windows", action="store_true",
                        help="also the spread of every 1,024-row window for the banks of each refit")
    args = parser.parse_args()
    replay(args.pickle, args.windows)


if __name__ == "__main__":
    main()
