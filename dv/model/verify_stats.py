from dataclasses import dataclass

import numpy as np
import softfloatpy as sf
from scipy.optimize import minimize_scalar

from . import lsq

DELAY_SEARCH = 2.0  # samples either side of the loop delay
AGREEMENT_BAND = 0.25  # relative distance from the threshold within which either decision agrees


# RISE TEST


def rise_limit(baseline, margin, floor):
    """fma(baseline, margin, baseline) + floor, in binary32 as the rise test computes it."""
    b = sf.Float32.from_float(float(baseline))
    limit = sf.f32_mul_add(b, sf.Float32.from_float(float(margin)), b)
    return sf.f32_add(limit, sf.Float32.from_float(float(floor))).to_float()


def rolls_back(baseline, ep, margin, floor):
    return sf.Float32.from_float(float(ep)).to_float() > rise_limit(baseline, margin, floor)


def threshold_ratio(reference_ep, margin, floor):
    """Long-run EP ratio at which the rise test turns, for a bank replacing one of reference_ep."""
    return rise_limit(reference_ep, margin, floor) / reference_ep


# LONG-RUN EP


def long_run_ep(source, amplifier, coefs, order, depth, peak=lsq.EP_PEAK):
    """EP of a polynomial bank over the whole periodic source on the floating-point PA.

    The reference is delayed by the fraction of a sample that fits best, as ALIGN does, because a bank
    fitted in the loop carries the fraction its alignment left."""
    return window_ep(source, amplifier, coefs, order, depth, None, peak)


def window_ep(source, amplifier, coefs, order, depth, rows=None, peak=lsq.EP_PEAK):
    """As long_run_ep, over the given source rows only, with the gain fitted on those rows."""
    n = len(source)
    twice = np.tile(source, 2)
    u = lsq.actuator(twice, coefs, order, depth)
    y = amplifier.block(u)[n:]
    spectrum = np.fft.fft(source)
    ramp = -2j * np.pi * np.fft.fftfreq(n)
    rows = slice(None) if rows is None else np.asarray(rows) % n

    def error(delay):
        reference = np.fft.ifft(spectrum * np.exp(ramp * delay))[rows]
        return lsq.error_power(reference, y[rows] * lsq.normalise(reference, y[rows]), peak)

    return minimize_scalar(error, bounds=(-DELAY_SEARCH, DELAY_SEARCH), method="bounded").fun


# DECISION AGAINST THE LONG RUN


@dataclass
class Decision:
    rolled_back: bool
    baseline: float  # EP that the rise test took as baseline
    ep: float  # EP that the rise test compared with it
    model_ratio: float  # long-run EP of the candidate over the bank it replaced
    threshold: float  # long-run ratio at which the rule turns

    @property
    def borderline(self):
        return abs(self.model_ratio / self.threshold - 1.0) <= AGREEMENT_BAND

    @property
    def worse(self):
        return self.model_ratio > self.threshold

    @property
    def agrees(self):
        return self.borderline or self.rolled_back == self.worse

    def text(self):
        verdict = "ROLLED_BACK" if self.rolled_back else "kept"
        band = ", borderline" if self.borderline else ""
        return (f"{verdict}, EP {self.ep:.3e} over baseline {self.baseline:.3e} = {self.ep / self.baseline:.2f}, "
                f"long run {self.model_ratio:.2f} against {self.threshold:.2f}{band}, "
                f"{'agrees' if self.agrees else 'DISAGREES'}")


def expected_outcome(model_ratio, threshold):
    """True for a rollback, False for a keep, None where either agrees."""
    if abs(model_ratio / threshold - 1.0) <= AGREEMENT_BAND:
        return None
    return model_ratio > threshold
