import argparse
import sys
from pathlib import Path
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from model import align, control, lsq, pa, signals, verify_stats  # noqa: E402
from tb_loop import obs_memory_word, qam_loop  # noqa: E402

CHANNEL = 1
LENGTH = 1024
WINDOW = 64
BRING_UP_ROUNDS = 6
MARGIN = 0.875
FLOOR = 1e-7


class ClosedLoop:
    def __init__(self, lambda_exp):
        loop = qam_loop(SimpleNamespace(channels=4, dut=None))
        self.x = loop.source.x[:, CHANNEL]
        self.n = len(self.x)
        path = loop.paths[CHANNEL].pa
        self.drive, self.taps = path.drive, path.taps
        self.amplifier = pa.PowerAmplifier(path.drive, path.taps)
        self.ref_i, self.ref_q = signals.to_fixed(self.x)
        self.lam = 2.0 ** -lambda_exp
        self.peak = control.GLOBAL["EP_PEAK"].reset
        self.corr_len = control.GLOBAL["ALIGN_CORR_LEN"].reset
        self.min_peak = control.GLOBAL["ALIGN_MIN_PEAK"].reset

    def observation(self, coefs):
        """ADC words of a steady bank by source row, and the transmit samples."""
        u = lsq.actuator(np.tile(self.x, 3), coefs)
        u = signals.from_fixed(*signals.to_fixed(u))
        words, _ = pa.ObservationPath(self.drive, 0.0, 0.7, self.taps).stream(u)
        centre = pa.FractionalDelay.CENTRE
        return np.roll(words[self.n:2 * self.n], -centre), u[self.n:2 * self.n]

    def capture(self, words, start):
        rows = (start + np.arange(LENGTH + control.CAP_MARGIN)) % self.n
        ref = [(int(self.ref_q[r]) & 0xFFFF) << 16 | (int(self.ref_i[r]) & 0xFFFF) for r in rows]
        obs = [obs_memory_word(int(words[r])) for r in rows]
        image = align.CaptureImage.from_words(ref, obs, LENGTH)
        found = align.align(image, WINDOW, self.corr_len, self.min_peak, self.peak)
        return image, found

    def measure(self, coefs, start):
        words, u = self.observation(coefs)
        image, found = self.capture(words, start)
        ep = align.error_power(*align.stream(image, found), peak=self.peak)
        return ep, found, u

    def fit(self, coefs, start):
        """SOLVE on a capture: the baseline EP and the new bank, fitted in floating point on the aligned rows."""
        ep, found, u = self.measure(coefs, start)
        y = self.amplifier.block(np.tile(u, 2))[self.n:]
        rows = (start + align.A0 + np.arange(LENGTH)) % self.n
        xs, ys, us = self.x[rows], y[rows], u[rows]
        return lsq.fit(ys * lsq.normalise(xs, ys), us, self.lam), ep, found

    def long_run(self, coefs):
        return verify_stats.long_run_ep(self.x, self.amplifier, coefs, 5, 3)


def main():
    parser = argparse.ArgumentParser(description="VERIFY over its baseline for refits on the loop model")
    parser.add_argument("seed", type=int)
    parser.add_argument("refits", type=int)
    parser.add_argument("--lambda-exp", type=int, default=16)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    refits = args.refits
    model = ClosedLoop(args.lambda_exp)
    coefs = lsq.identity_coefs()
    for _ in range(BRING_UP_ROUNDS):
        coefs, _, _ = model.fit(coefs, int(rng.integers(model.n)))
    kept, kept_long = coefs, model.long_run(coefs)
    ratios = []
    for number in range(1, refits + 1):
        candidate, baseline, solve_found = model.fit(kept, int(rng.integers(model.n)))
        ep, verify_found, _ = model.measure(candidate, int(rng.integers(model.n)))
        long = model.long_run(candidate) / kept_long
        rolled = verify_stats.rolls_back(baseline, ep, MARGIN, FLOOR)
        ratios.append(ep / baseline)
        print(f"refit {number}: VERIFY {ep:.3e} over baseline {baseline:.3e} = {ep / baseline:.2f}, long run "
              f"{long:.2f}{', ROLLED_BACK' if rolled else ''}; SOLVE lag {solve_found.lag} coarse {solve_found.coarse} "
              f"mu {solve_found.mu}, VERIFY lag {verify_found.lag} coarse {verify_found.coarse} mu {verify_found.mu}",
              flush=True)
        if not rolled:
            kept, kept_long = candidate, model.long_run(candidate)
    print(f"{refits} refits: VERIFY over baseline {min(ratios):.2f} to {max(ratios):.2f}, median {np.median(ratios):.2f}")


if __name__ == "__main__":
    main()
