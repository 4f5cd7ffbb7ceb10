from dataclasses import dataclass, field

import numpy as np

from .build import CFR_CENTRE, CFR_GENERATORS, CFR_TAPS, SAMPLE_ONE

PULSE_ONE = 1 << 14
WINDOW_MAX = 8
GENERATOR_BUSY = CFR_TAPS - 1


def _seed_tables():
    j = np.arange(256)
    u = (j + 0.5) / 256.0
    a = np.floor(1.5 * 65536.0 / np.sqrt(u) + 0.5).astype(np.int64)
    b = np.floor(0.5 * 65536.0 / u**1.5 + 0.5).astype(np.int64)
    a[:64] = 0
    b[:64] = 0
    return a, b


SEED_A, SEED_B = _seed_tables()


def identity_pulse():
    taps = np.zeros((CFR_TAPS, 2), dtype=np.int64)
    taps[CFR_CENTRE, 0] = PULSE_ONE
    return taps


def effective_window(window):
    return min(max(int(window), 1), WINDOW_MAX)


def excess_gain(p, threshold):
    """Excess gain K = 1 - T/|x| (one = 2^15) for squared envelopes p >= 1."""
    p = np.asarray(p, dtype=np.int64)
    threshold = np.asarray(threshold, dtype=np.int64)
    shift = np.zeros_like(p)
    found = np.zeros(p.shape, dtype=bool)
    for s in range(15, -1, -1):
        fits = ~found & ((p << (2 * s)) < (1 << 32))
        shift = np.where(fits, s, shift)
        found |= fits
    normal = p << (2 * shift)
    j = normal >> 24
    m = normal >> 14
    a = SEED_A[j]
    b = SEED_B[j]
    mt = (m * threshold) >> 15
    r = 8 * threshold * a - mt * b
    g = np.minimum((r << shift) >> 20, SAMPLE_ONE)
    return SAMPLE_ONE - g


@dataclass
class CfrStageState:
    """Pulse store with its record of written taps; the detector and generators restart at every reset.

    The pulse reads as the unit impulse until every tap has been written since the last reset.
    """

    taps: np.ndarray = field(default_factory=lambda: np.zeros((CFR_TAPS, 2), dtype=np.int64))
    written: np.ndarray = field(default_factory=lambda: np.zeros(CFR_TAPS, dtype=bool))

    @property
    def identity(self):
        return not self.written.all()

    @identity.setter
    def identity(self, value):
        # Only a reset sets the flag, and it empties the record.
        if not value:
            raise ValueError("the pulse leaves identity only through tap writes")
        self.reset()

    def reset(self):
        self.written[:] = False

    def write_tap(self, tap, value):
        if 0 <= tap < CFR_TAPS:
            self.taps[tap] = value
            self.written[tap] = True

    def write(self, taps):
        for tap, value in enumerate(np.array(taps, dtype=np.int64).reshape(CFR_TAPS, 2)):
            self.write_tap(tap, value)

    def pulse(self):
        return identity_pulse() if self.identity else self.taps.copy()


def cfr_stage(i, q, valid, threshold, window, pulse):
    """One peak-cancellation stage over a run of samples that starts right after a reset.

    threshold and window are per-sample arrays (the setting seen when the sample is decided).
    Returns the output I and Q and the number of skipped peaks.
    """
    n = len(i)
    x_i = np.where(valid, i, 0).astype(np.int64)
    x_q = np.where(valid, q, 0).astype(np.int64)
    p = x_i * x_i + x_q * x_q
    threshold = np.asarray(threshold, dtype=np.int64)
    window = np.array([effective_window(w) for w in window], dtype=np.int64)

    # PEAK DETECTION
    padded = np.concatenate([np.zeros(WINDOW_MAX, dtype=np.int64), p, np.zeros(WINDOW_MAX, dtype=np.int64)])
    peak = (threshold < SAMPLE_ONE) & (p > threshold * threshold)
    for k in range(1, WINDOW_MAX + 1):
        earlier = padded[WINDOW_MAX - k:WINDOW_MAX - k + n]
        later = padded[WINDOW_MAX + k:WINDOW_MAX + k + n]
        inside = window >= k
        peak &= ~inside | ((p > earlier) & (p >= later))

    # ALLOCATION
    free_from = [0] * CFR_GENERATORS
    taken = []
    skipped = 0
    for q_peak in np.nonzero(peak)[0]:
        for gen in range(CFR_GENERATORS):
            if free_from[gen] <= q_peak:
                free_from[gen] = q_peak + GENERATOR_BUSY + 1
                taken.append(q_peak)
                break
        else:
            skipped += 1

    # EXCESS AND PULSE TERMS
    acc_i = x_i.copy()
    acc_q = x_q.copy()
    if taken:
        taken = np.array(taken, dtype=np.int64)
        k_gain = excess_gain(p[taken], threshold[taken])
        c_i = (x_i[taken] * k_gain + (1 << 14)) >> 15
        c_q = (x_q[taken] * k_gain + (1 << 14)) >> 15
        h_i = pulse[:, 0]
        h_q = pulse[:, 1]
        for peak_at, ci, cq in zip(taken, c_i, c_q):
            t_i = (ci * h_i - cq * h_q + (1 << 13)) >> 14
            t_q = (ci * h_q + cq * h_i + (1 << 13)) >> 14
            first = peak_at - CFR_CENTRE
            lo = max(first, 0)
            hi = min(first + CFR_TAPS, n)
            acc_i[lo:hi] -= t_i[lo - first:hi - first]
            acc_q[lo:hi] -= t_q[lo - first:hi - first]

    y_i = np.where(valid, np.clip(acc_i, -32768, 32767), 0)
    y_q = np.where(valid, np.clip(acc_q, -32768, 32767), 0)
    return y_i, y_q, skipped
