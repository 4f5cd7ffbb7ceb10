"""Bit-exact model of hdp_cfr, written from doc/units/cfr.rst."""

import math

import numpy as np

STAGE_LATENCY = 44
TAPS = 63
CENTRE = 31
GENERATORS = 4
WIN_MAX = 8
THRESHOLD_OFF = 1 << 15
PULSE_ONE = 1 << 14
SKIP_MAX = (1 << 32) - 1


def rsqrt_rom():
    """Seed ROM entries (a, b) for indices 64 to 255."""
    rom = {}
    for j in range(64, 256):
        u = (j + 0.5) / 256.0
        a = math.floor(1.5 * 65536.0 / math.sqrt(u) + 0.5)
        b = math.floor(0.5 * 65536.0 / (u * math.sqrt(u)) + 0.5)
        rom[j] = (a, b)
    return rom


ROM = rsqrt_rom()


def identity_pulse():
    pulse = [(0, 0)] * TAPS
    pulse[CENTRE] = (PULSE_ONE, 0)
    return pulse


def excess(i, q, threshold):
    """Excess c = x (1 - T/|x|) for one sample with p >= 1."""
    p = i * i + q * q
    s = 0
    while s < 15 and (p << (2 * (s + 1))) < (1 << 32):
        s += 1
    pn = p << (2 * s)
    j = pn >> 24
    m = pn >> 14
    a, b = ROM[j]
    mt = (m * threshold) >> 15
    r = 8 * threshold * a - mt * b
    g = min((r << s) >> 20, 1 << 15)
    k = (1 << 15) - g
    return ((i * k + (1 << 14)) >> 15, (q * k + (1 << 14)) >> 15)


def pulse_term(c, h):
    ci, cq = c
    hi, hq = h
    re = ci * hi - cq * hq
    im = ci * hq + cq * hi
    return ((re + (1 << 13)) >> 14, (im + (1 << 13)) >> 14)


def saturate(v):
    return max(-32768, min(32767, v))


class CfrStage:
    """One stage over a whole block of samples (sample-indexed)."""

    def __init__(self, threshold, window, pulse=None):
        self.threshold = threshold
        self.window = min(max(window, 1), WIN_MAX)
        self.pulse = pulse if pulse is not None else identity_pulse()

    def run(self, xi, xq, valid):
        xi = np.where(valid, xi, 0).astype(np.int64)
        xq = np.where(valid, xq, 0).astype(np.int64)
        n = len(xi)
        p = xi * xi + xq * xq
        enabled = self.threshold < THRESHOLD_OFF
        peak = np.zeros(n, dtype=bool)
        if enabled:
            pad = np.concatenate([np.zeros(WIN_MAX, np.int64), p, np.zeros(WIN_MAX, np.int64)])
            peak = p > self.threshold * self.threshold
            for k in range(1, self.window + 1):
                before = pad[WIN_MAX - k:WIN_MAX - k + n]
                after = pad[WIN_MAX + k:WIN_MAX + k + n]
                peak &= (p > before) & (p >= after)
        free_from = [0] * GENERATORS
        accepted = []
        skipped = []
        for q in np.flatnonzero(peak):
            q = int(q)
            for g in range(GENERATORS):
                if free_from[g] <= q:
                    free_from[g] = q + TAPS
                    accepted.append(q)
                    break
            else:
                skipped.append(q)
        acc_i = xi.copy()
        acc_q = xq.copy()
        for q in accepted:
            c = excess(int(xi[q]), int(xq[q]), self.threshold)
            for k in range(TAPS):
                m = q - CENTRE + k
                if 0 <= m < n:
                    ti, tq = pulse_term(c, self.pulse[k])
                    acc_i[m] -= ti
                    acc_q[m] -= tq
        yi = np.clip(acc_i, -32768, 32767)
        yq = np.clip(acc_q, -32768, 32767)
        yi = np.where(valid, yi, 0)
        yq = np.where(valid, yq, 0)
        return yi, yq, accepted, skipped


def cfr(xi, xq, valid, stages):
    """Two stages in series; returns the output and the skipped peaks of each stage."""
    skipped = []
    for stage in stages:
        xi, xq, _, skip = stage.run(xi, xq, valid)
        skipped.append(skip)
    return xi, xq, skipped
