from math import factorial

import numpy as np

from .build import EP_PEAK_RESET, FRAC_ONE, SAMPLE_ONE
from .lms import adapt_float

# ORTHOGONAL BASIS


def orthogonal_constants(order):
    """U[l, k] of psi_k(s) = sum_l U[l, k] s |s|^l, orthogonal for an envelope uniform on [0, 1]."""
    table = np.zeros((order, order))
    for k in range(1, order + 1):
        for l in range(1, k + 1):
            table[l - 1, k - 1] = (-1) ** (l + k) * factorial(k + l) / (
                factorial(l - 1) * factorial(l + 1) * factorial(k - l))
    return table


def envelope_polynomials(r, order):
    """q_k(r) for k = 0 .. order-1, one column each."""
    powers = np.stack([r ** l for l in range(order)], axis=-1)
    return powers @ orthogonal_constants(order)


def delayed(s, m):
    out = np.zeros_like(s)
    out[m:] = s[:len(s) - m]
    return out


def basis(s, order=5, depth=3):
    """Columns psi_km(n) = s(n-m) q_k(|s(n-m)|), column j = k * depth + m."""
    s = np.asarray(s, dtype=complex)
    columns = np.zeros((len(s), order * depth), dtype=complex)
    for m in range(depth):
        sm = delayed(s, m)
        q = envelope_polynomials(np.abs(sm), order)
        for k in range(order):
            columns[:, k * depth + m] = sm * q[:, k]
    return columns


def actuator(x, coefs, order=5, depth=3):
    return basis(x, order, depth) @ coefs


def identity_coefs(order=5, depth=3):
    coefs = np.zeros(order * depth, dtype=complex)
    coefs[0] = 1.0
    return coefs


def tap_gains(coefs, envelope, order=5, depth=3):
    """Gain of tap m at the given envelopes, G_m(r) = sum_k c_km q_k(r)."""
    q = envelope_polynomials(np.asarray(envelope, dtype=float), order)
    c = np.asarray(coefs).reshape(order, depth)
    return q @ c


# SOLVER


def normal_equations(columns, target, edge=0):
    """R and p over the rows that have a full memory history."""
    a = columns[edge:]
    return a.conj().T @ a, a.conj().T @ np.asarray(target)[edge:]


def solve_equilibrated(r, p, lam):
    """Diagonal equilibration, then (Rn + lambda I) z = D p; returns c = D z and the pivots."""
    d = np.real(np.diag(r))
    if np.any(d <= 0.0):
        return None, None
    scale = 1.0 / np.sqrt(d)
    rn = r * np.outer(scale, scale) + lam * np.eye(len(d))
    chol = np.linalg.cholesky(rn)
    z = np.linalg.solve(rn, p * scale)
    return z * scale, np.real(np.diag(chol)) ** 2


def lstsq_reference(columns, target, lam, edge=0):
    """The same regularised problem through numpy.linalg.lstsq on the equilibrated columns."""
    a = columns[edge:]
    b = np.asarray(target)[edge:]
    scale = 1.0 / np.sqrt(np.real(np.sum(np.abs(a) ** 2, axis=0)))
    stacked = np.vstack([a * scale, np.sqrt(lam) * np.eye(a.shape[1])])
    rhs = np.concatenate([b, np.zeros(a.shape[1])])
    z = np.linalg.lstsq(stacked, rhs, rcond=None)[0]
    return z * scale


def fit_columns(columns, target, lam):
    r, p = normal_equations(columns, target)
    coefs, _ = solve_equilibrated(r, p, lam)
    return coefs


def fit(source, target, lam=2.0 ** -20, order=5, depth=3):
    edge = depth - 1
    return fit_columns(basis(source, order, depth)[edge:], np.asarray(target)[edge:], lam)


def condition(source, order=5, depth=3):
    r, _ = normal_equations(basis(source, order, depth), np.zeros(len(source)), depth - 1)
    d = 1.0 / np.sqrt(np.real(np.diag(r)))
    return np.linalg.cond(r * np.outer(d, d))


# ALIGNMENT AND ERROR POWER


def normalise(x, y):
    """Complex gain that maps y onto x in the least-squares sense."""
    return np.vdot(y, x) / np.vdot(y, y)


EP_PEAK = EP_PEAK_RESET / SAMPLE_ONE


def error_power(x_al, y_tilde, peak=None):
    """EP over every sample, or, with peak in full-scale units below one, without the samples within
    two of a sample of x_al above it, as the block measures EP."""
    x_al = np.asarray(x_al)
    keep = slice(None)
    if peak is not None and peak < 1.0:
        above = (np.abs(x_al) > peak).astype(int)
        keep = np.convolve(above, np.ones(5, dtype=int), mode="same") == 0
    error = np.abs(x_al - y_tilde)[keep]
    return float(np.sum(error ** 2) / np.sum(np.abs(x_al[keep]) ** 2))


def delayed_record(x, fraction):
    """A periodic record delayed by a fraction of a sample."""
    frequency = np.fft.fftfreq(len(x))
    return np.fft.ifft(np.fft.fft(x) * np.exp(-2j * np.pi * frequency * fraction))


def best_fraction(x, y, window, steps=256):
    """Delay of x, in steps of 1/steps of a sample within half a sample, that leaves the least error after
    the gain normalization."""
    def residual(fraction):
        reference = delayed_record(x, fraction)[window]
        return np.sum(np.abs(reference - y[window] * normalise(reference, y[window])) ** 2)

    coarse = min(np.arange(-steps // 2, steps // 2 + 1, 16), key=lambda step: residual(step / steps))
    fine = min(np.arange(coarse - 15, coarse + 16), key=lambda step: residual(step / steps))
    return fine / steps


def integer_lag(x, y, max_lag, length=256):
    """Lag of y behind x by correlation of squared envelopes, searched over +-max_lag."""
    ex = np.abs(x) ** 2
    ey = np.abs(y) ** 2
    best, best_lag = -np.inf, 0
    for lag in range(-max_lag, max_lag + 1):
        a = ex[max_lag:max_lag + length]
        b = ey[max_lag + lag:max_lag + lag + length]
        value = np.dot(a, b) / np.sqrt(np.dot(a, a) * np.dot(b, b))
        if value > best:
            best, best_lag = value, lag
    return best_lag, best


# CLOSED LOOP


class IlaLoop:
    """Floating-point indirect learning of a memory-polynomial predistorter against a PA function.

    The basis of a round is built on the whole record and taken over the capture window, so every row
    reads real samples on both sides, as the correlator does. With fractional set, the record is taken as
    periodic and the reference of every round is delayed by the fraction of a sample that best maps the PA
    output onto it, as ALIGN does before SOLVE and LMS."""

    def __init__(self, pa_block, order=5, depth=3, lam=2.0 ** -20, capture=1024, ep_peak=EP_PEAK, fractional=True):
        self.pa_block = pa_block
        self.order = order
        self.depth = depth
        self.lam = lam
        self.capture = capture
        self.ep_peak = ep_peak
        self.fractional = fractional
        self.coefs = identity_coefs(order, depth)
        self.eps = []
        self.fractions = []

    def columns(self, s):
        return basis(s, self.order, self.depth)

    def apply(self, x, coefs):
        return self.columns(x) @ coefs

    def actuate(self, x):
        return self.apply(x, self.coefs)

    def fit_rows(self, source, target, window):
        return fit_columns(self.columns(source)[window], np.asarray(target)[window], self.lam)

    def aligned(self, x, window):
        """The reference as ALIGN hands it on and the PA output normalised onto it over the window."""
        y = self.pa_block(self.actuate(x))
        if self.fractional:
            self.fractions.append(best_fraction(x, y, window))
            x = delayed_record(x, self.fractions[-1])
        return x, y * normalise(x[window], y[window])

    def round(self, x, start=0, two_pass=False):
        window = slice(start, start + self.capture)
        x, y_tilde = self.aligned(x, window)
        self.eps.append(error_power(x[window], y_tilde[window], self.ep_peak))
        post = self.fit_rows(y_tilde, self.actuate(x), window)
        if two_pass:
            post = self.fit_rows(x, self.apply(x, post), window)
        self.coefs = post
        return post

    def output(self, x):
        """PA output of a record repeated without a seam, as the loop plays it. The middle of three copies
        is taken, because the actuator and PA start from a zero history, whose transient would lower the
        ACLR of any window holding the first samples."""
        n = len(x)
        return self.pa_block(self.actuate(np.tile(x, 3)))[n:2 * n]


# GAIN TABLE AHEAD OF THE POLYNOMIAL


def table_position(x, nodes):
    """Left node and fraction (one = 1.0) of every sample on a table of the given nodes."""
    r = np.minimum(np.abs(x), 1.0) * (nodes - 1)
    index = np.minimum(np.floor(r).astype(int), nodes - 2)
    return index, r - index


def gain_table(x, table):
    index, frac = table_position(x, len(table))
    return x * (table[index] * (1.0 - frac) + table[index + 1] * frac)


class JointLoop(IlaLoop):
    """Polynomial rounds by ILA with the table at unity, then LMS rounds of the table with the polynomial frozen."""

    def __init__(self, pa_block, order=5, depth=3, lam=2.0 ** -20, capture=1024, nodes=32, ep_peak=EP_PEAK,
                 fractional=True):
        super().__init__(pa_block, order, depth, lam, capture, ep_peak, fractional)
        self.table = np.ones(nodes, dtype=complex)
        self.table_eps = []

    def actuate(self, x):
        return self.apply(gain_table(x, self.table), self.coefs)

    def table_round(self, x, mu, sweeps, start=0):
        window = slice(start, start + self.capture)
        x, y_tilde = self.aligned(x, window)
        xs, y_tilde = x[window], y_tilde[window]
        self.table_eps.append(error_power(xs, y_tilde, self.ep_peak))
        index, frac = table_position(xs, len(self.table))
        self.table = adapt_float(xs, xs - y_tilde, index, frac * FRAC_ONE, self.table, mu, sweeps)
        return self.table
