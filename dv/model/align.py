import struct
from dataclasses import dataclass

import numpy as np

from .build import EP_PEAK_RESET, XTERM_LAG_MAX, simulated_build
from .fixed import saturate

A0_BASE = 68  # 65 search lags and three Farrow or memory taps ahead of n = 0


def analysis_start(cross_terms):
    """Capture address of analysis sample n = 0, three later in a build with cross terms."""
    return A0_BASE + (XTERM_LAG_MAX if cross_terms else 0)


A0 = analysis_start(simulated_build().cross_terms)
THIRD_Q16 = 10923
PROBE_STEP = 32
CENTRE_LIMIT = 128  # probes stay within -160 .. 160
PROBE_ROUNDS = 5
VERTEX_BITS = 58
GAIN_ONE_SHIFT = 10
GAIN_MAX = (1 << 17) - 1

ALIGN_OK = 0
ALIGN_RANGE = 9


def signed16(word):
    word = int(word) & 0xFFFF
    return word - (1 << 16) if word >> 15 else word


@dataclass
class CaptureImage:
    """Both capture memories as signed I and Q, address a = 0 .. W-1."""

    ref_i: np.ndarray
    ref_q: np.ndarray
    obs_i: np.ndarray
    obs_q: np.ndarray
    length: int

    @classmethod
    def from_words(cls, ref_words, obs_words, length):
        ref = np.array([(signed16(w), signed16(w >> 16)) for w in ref_words], dtype=np.int64)
        obs = np.array([(signed16(w), signed16(w >> 16)) for w in obs_words], dtype=np.int64)
        return cls(ref[:, 0], ref[:, 1], obs[:, 0], obs[:, 1], length)


@dataclass
class Alignment:
    status: int
    lag: int = 0
    coarse: int = 0
    mu: int = 0
    base_shift: int = 0
    weights: tuple = (0, 1 << 14, 0, 0)
    gain: tuple = (0, 0)
    centres: tuple = ()


# SHORT FLOAT FORM


def short_float(value):
    """(m, e) with 2^15 <= m < 2^16 and value truncated to m 2^e, for an integer value > 0."""
    e = value.bit_length() - 16
    return (value >> e if e >= 0 else value << -e), e


def square_mantissa(m):
    return (m * m) >> 16


def greater(left, left_exp, right, right_exp, or_equal=False):
    base = min(left_exp, right_exp)
    a = left << (left_exp - base)
    b = right << (right_exp - base)
    return a >= b if or_equal else a > b


# DELAY SEARCH


def correlation_length(register, length):
    return length if register == 0 or register > length else register


def covariances(image, nc, win):
    """V and, for every lag of the search, A(d) and B(d), as exact integers."""
    ex = (image.ref_i[A0:A0 + nc] ** 2 + image.ref_q[A0:A0 + nc] ** 2) >> 16
    ey_all = (image.obs_i ** 2 + image.obs_q ** 2) >> 12
    sx = int(ex.sum())
    sxx = int((ex * ex).sum())
    v = nc * sxx - sx * sx
    a_of, b_of = {}, {}
    for d in range(-(win + 1), win + 2):
        ey = ey_all[A0 + d:A0 + d + nc]
        sy = int(ey.sum())
        syy = int((ey * ey).sum())
        sxy = int((ex * ey).sum())
        a_of[d] = nc * sxy - sx * sy
        b_of[d] = nc * syy - sy * sy
    return v, a_of, b_of


def peak_passes(min_peak_bits, a_best, b_best, v):
    biased = min_peak_bits >> 23 & 0xFF
    if min_peak_bits >> 31 or min_peak_bits & 0x7FFFFFFF == 0 or biased < 64:
        return True
    mp = (1 << 15) + ((min_peak_bits & 0x7FFFFF) >> 8)
    ep = biased - 142
    ma, ea = short_float(a_best)
    mb, eb = short_float(b_best)
    mv, ev = short_float(v)
    return greater(square_mantissa(ma), 2 * ea + 16,
                   square_mantissa(mp) * ((mv * mb) >> 16), 2 * ep + ev + eb + 32, or_equal=True)


def search(image, corr_len, win, min_peak_bits):
    nc = correlation_length(corr_len, image.length)
    v, a_of, b_of = covariances(image, nc, win)
    best = None
    for d in range(-(win + 1), win + 2):
        if a_of[d] <= 0 or b_of[d] <= 0:
            continue
        if best is None:
            best = d
            continue
        ma_i, ea_i = short_float(a_of[d])
        mb_i, eb_i = short_float(b_of[d])
        ma_j, ea_j = short_float(a_of[best])
        mb_j, eb_j = short_float(b_of[best])
        if greater(square_mantissa(ma_i) * mb_j, 2 * ea_i + eb_j, square_mantissa(ma_j) * mb_i, 2 * ea_j + eb_i):
            best = d
    if v == 0 or best is None or abs(best) == win + 1:
        return None, a_of
    if not peak_passes(min_peak_bits, a_of[best], b_of[best], v):
        return None, a_of
    return best, a_of


# FRACTIONAL DELAY AND GAIN


def fraction(c_minus, c_zero, c_plus):
    num = c_plus - c_minus
    den = 2 * (2 * c_zero - c_minus - c_plus)
    if den <= 0:
        return 0
    magnitude = min(abs(num) * 256 // den, 128)
    return -magnitude if num < 0 else magnitude


def farrow_weights(mu):
    """Base shift (b = n + shift) and the Q14 weights of x(b+1), x(b), x(b-1), x(b-2)."""
    shift, u = (0, mu) if mu >= 0 else (1, mu + 256)
    t_m1 = u * (u - 256) * (u - 512)
    t_0 = (u + 256) * (u - 256) * (u - 512)
    t_1 = (u + 256) * u * (u - 512)
    t_2 = (u + 256) * u * (u - 256)
    return shift, ((-t_m1 * THIRD_Q16) >> 26, t_0 >> 11, (-t_1) >> 11, (t_2 * THIRD_Q16) >> 26)


def farrow(part, first, count, shift, weights):
    """x_al of n = first .. first + count - 1 from one memory component."""
    n = np.arange(first, first + count) + A0 + shift
    total = (weights[0] * part[n + 1] + weights[1] * part[n] + weights[2] * part[n - 1]
             + weights[3] * part[n - 2])
    return saturate((total + (1 << 13)) >> 14, 18)


def residual(image, nc, lag, probe):
    """J(p) = S(p) E - |C(p)|^2 of the probe pass with the weights of fraction p."""
    shift, weights = farrow_weights(probe)
    xi = farrow(image.ref_i, 0, nc, shift, weights)
    xq = farrow(image.ref_q, 0, nc, shift, weights)
    yi = image.obs_i[A0 + lag:A0 + lag + nc]
    yq = image.obs_q[A0 + lag:A0 + lag + nc]
    c_re = int((xi * yi + xq * yq).sum())
    c_im = int((xq * yi - xi * yq).sum())
    e = int((yi * yi + yq * yq).sum())
    s = int((xi * xi + xq * xq).sum())
    return s * e - c_re * c_re - c_im * c_im


def refine(centre, j_minus, j_centre, j_plus):
    """Fraction at the vertex of the parabola through the three probe residuals of a round."""
    num = j_minus - j_plus
    den = j_minus + j_plus - 2 * j_centre
    if den <= 0:
        least = min(j_centre, j_minus, j_plus)
        if j_centre == least:
            return centre
        return centre - PROBE_STEP if j_minus == least else centre + PROBE_STEP
    shift = max(0, (abs(num) | den).bit_length() - VERTEX_BITS)
    scaled_num = abs(num) >> shift
    scaled_den = den >> shift
    offset = PROBE_STEP if scaled_den == 0 else min((32 * scaled_num + scaled_den) // (2 * scaled_den), PROBE_STEP)
    return centre - offset if num < 0 else centre + offset


def probe_rounds(image, nc, lag, coarse):
    """Centres of the probe rounds and the fraction they end on. A round whose fraction lands on an
    outer probe is repeated around that fraction, clamped to the centre range, while that moves the
    centre and fewer than PROBE_ROUNDS rounds have run."""
    centres = [coarse]
    while True:
        centre = centres[-1]
        probes = [residual(image, nc, lag, centre + step) for step in (-PROBE_STEP, 0, PROBE_STEP)]
        mu = refine(centre, *probes)
        following = max(-CENTRE_LIMIT, min(CENTRE_LIMIT, mu))
        if abs(mu - centre) != PROBE_STEP or following == centre or len(centres) == PROBE_ROUNDS:
            return centres, mu
        centres.append(following)


def gain_part(c, e):
    """One part of the gain, the quotient rounded to nearest."""
    magnitude = min(((abs(c) << (GAIN_ONE_SHIFT + 1)) + e) // (2 * e), GAIN_MAX)
    return -magnitude if c < 0 else magnitude


def align(image, win, corr_len=256, min_peak_bits=0x3F000000, ep_peak=EP_PEAK_RESET):
    lag, a_of = search(image, corr_len, win, min_peak_bits)
    if lag is None:
        return Alignment(ALIGN_RANGE)
    nc = correlation_length(corr_len, image.length)
    coarse = fraction(a_of[lag - 1], a_of[lag], a_of[lag + 1])
    centres, mu = probe_rounds(image, nc, lag, coarse)
    found = align_at(image, lag, mu, coarse, ep_peak)
    found.centres = tuple(centres)
    return found


def align_at(image, lag, mu, coarse=None, ep_peak=EP_PEAK_RESET):
    """The gain pass for a given lag and fraction, over the samples of the capture that a LANE_EP sum
    of the whole capture keeps at this EP_PEAK."""
    coarse = mu if coarse is None else coarse
    shift, weights = farrow_weights(mu)
    count = image.length
    xi = farrow(image.ref_i, 0, count, shift, weights)
    xq = farrow(image.ref_q, 0, count, shift, weights)
    yi = image.obs_i[A0 + lag:A0 + lag + count]
    yq = image.obs_q[A0 + lag:A0 + lag + count]
    keep = ~near_peak(xi * xi + xq * xq, ep_peak)
    c_re = int((xi * yi + xq * yq)[keep].sum())
    c_im = int((xq * yi - xi * yq)[keep].sum())
    e = int((yi * yi + yq * yq)[keep].sum())
    if e == 0:
        return Alignment(ALIGN_RANGE, lag, coarse, mu, shift, weights)
    return Alignment(ALIGN_OK, lag, coarse, mu, shift, weights, (gain_part(c_re, e), gain_part(c_im, e)))


# ALIGNED STREAM


def stream(image, alignment, first=0, count=None):
    """x_al and y~ of the analysis samples n = first .. first + count - 1."""
    count = image.length if count is None else count
    x_i = farrow(image.ref_i, first, count, alignment.base_shift, alignment.weights)
    x_q = farrow(image.ref_q, first, count, alignment.base_shift, alignment.weights)
    start = A0 + first + alignment.lag
    yi = image.obs_i[start:start + count]
    yq = image.obs_q[start:start + count]
    g_re, g_im = alignment.gain
    half = 1 << (GAIN_ONE_SHIFT - 1)
    y_i = saturate((g_re * yi - g_im * yq + half) >> GAIN_ONE_SHIFT, 18)
    y_q = saturate((g_re * yq + g_im * yi + half) >> GAIN_ONE_SHIFT, 18)
    return x_i, x_q, y_i, y_q


# ERROR POWER


def nearest_binary32(value):
    return struct.unpack("<I", struct.pack("<f", np.float32(value)))[0]


PEAK_GUARD = 2  # samples left out on each side of a peak
FULL_SCALE = 1 << 15


def near_peak(power, peak):
    """Samples n whose neighbours n-2 .. n+2 inside the window include one with power above peak^2."""
    power = np.asarray(power, dtype=np.int64)
    if peak >= FULL_SCALE:
        return np.zeros(len(power), dtype=bool)
    above = (power > peak * peak).astype(np.int64)
    return np.convolve(above, np.ones(2 * PEAK_GUARD + 1, dtype=np.int64), mode="same") > 0


def ep_sums(x_i, x_q, y_i, y_q, peak=EP_PEAK_RESET):
    """The two sums of the EP lane as binary32 words: sum |x_al - y~|^2 and sum |x_al|^2 over the
    samples that are not near a peak of x_al."""
    x_i = np.asarray(x_i, dtype=np.int64)
    x_q = np.asarray(x_q, dtype=np.int64)
    e_i = x_i - np.asarray(y_i, dtype=np.int64)
    e_q = x_q - np.asarray(y_q, dtype=np.int64)
    power = x_i * x_i + x_q * x_q
    keep = ~near_peak(power, peak)
    numerator = int(((e_i * e_i + e_q * e_q) >> 2)[keep].sum())
    denominator = int(power[keep].sum())
    return nearest_binary32(numerator * 2.0 ** -28), nearest_binary32(denominator * 2.0 ** -30)


def error_power(x_i, x_q, y_i, y_q, peak=EP_PEAK_RESET):
    """EP as the exact quotient of the two binary32 sums; the solver reaches it to about one ulp."""
    numerator, denominator = ep_sums(x_i, x_q, y_i, y_q, peak)
    num = struct.unpack("<f", struct.pack("<I", numerator))[0]
    den = struct.unpack("<f", struct.pack("<I", denominator))[0]
    return num / den if den else 0.0
