"""Observation path arithmetic as the observation note defines it: search, fraction, Farrow, gain,
stream, basis, lanes and the binary32 results."""

import math
import os
import struct

import numpy as np

from model.mag import envelope
from model.lut import interpolate, round_saturate

# A build with cross terms keeps three more samples ahead of n = 0 and one after the last
CROSS_TERMS = int(os.environ.get("OBS_CROSS_TERMS", "0"))
BACK = 3 if CROSS_TERMS else 0
LEAD = 1 if CROSS_TERMS else 0
A0 = 68 + BACK
STREAM_LEAD = 3 + BACK
CAP_MARGIN = 136 + BACK + LEAD
POLY_NODES = 64
RECIP_63 = 266305
THIRD_Q16 = 10923
GAIN_LIMIT = (1 << 17) - 1
PROBE_STEP = 32
CENTRE_LIMIT = 128
PROBE_ROUNDS = 5
VERTEX_KEEP = 58
FULL_SCALE = 1 << 15
EP_PEAK_RESET = 0x2E00
PEAK_REACH = 2

ST_OK = 0
ST_NO_CAPTURE = 6
ST_ALIGN_RANGE = 9

LANE_OFF, LANE_R, LANE_P, LANE_EP = range(4)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def unpack_word(word):
    """{q, i} of a 32-bit memory word."""
    return signed(word, 16), signed(word >> 16, 16)


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


# SHORT FLOAT FORM


def nf(value):
    """(m, e) with 2^15 <= m < 2^16 and m 2^e the value truncated."""
    e = value.bit_length() - 16
    m = value >> e if e >= 0 else value << -e
    return m, e


def sq(m):
    """Square of a mantissa, with its exponent raised by 16 (the caller adds 16)."""
    return (m * m) >> 16


def scaled_ge(left, left_exp, right, right_exp):
    """left 2^left_exp >= right 2^right_exp for non-negative integers."""
    shift = min(left_exp, right_exp)
    return (left << (left_exp - shift)) >= (right << (right_exp - shift))


def scaled_gt(left, left_exp, right, right_exp):
    shift = min(left_exp, right_exp)
    return (left << (left_exp - shift)) > (right << (right_exp - shift))


# CAPTURE


def capture_memories(ref_words, obs_words):
    """Memory images from the words of the window, a = 0 .. W-1."""
    ref = [unpack_word(w) for w in ref_words]
    obs = [unpack_word(w) for w in obs_words]
    return ref, obs


# DELAY SEARCH


class Alignment:
    def __init__(self):
        self.status = None
        self.lag = None
        self.mu = None
        self.weights = None
        self.base_shift = None
        self.gain = None
        self.correlation = {}


def correlation_length(corr_len_register, length):
    if corr_len_register == 0 or corr_len_register > length:
        return length
    return corr_len_register


def peak_passes(min_peak_bits, a_best, v, b_best):
    sign = min_peak_bits >> 31
    biased = (min_peak_bits >> 23) & 0xFF
    fraction = min_peak_bits & 0x7FFFFF
    if sign or min_peak_bits & 0x7FFFFFFF == 0 or biased < 64:
        return True
    mp = (1 << 15) + (fraction >> 8)
    ep = biased - 142
    ma, ea = nf(a_best)
    mv, ev = nf(v)
    mb, eb = nf(b_best)
    left = sq(ma)
    right = sq(mp) * ((mv * mb) >> 16)
    return scaled_ge(left, 2 * ea + 16, right, 2 * ep + ev + eb + 32)


def search(ref, obs, length, corr_len_register, win, min_peak_bits):
    """Integer lag and the three covariances around it; status OK or ALIGN_RANGE."""
    result = Alignment()
    nc = correlation_length(corr_len_register, length)
    ex = [((ref[A0 + n][0] ** 2 + ref[A0 + n][1] ** 2) >> 16) for n in range(nc)]

    def ey(index):
        i, q = obs[A0 + index]
        return (i * i + q * q) >> 12

    sx = sum(ex)
    sxx = sum(e * e for e in ex)
    v = nc * sxx - sx * sx
    lags = list(range(-(win + 1), win + 2))
    a_values = {}
    b_values = {}
    for d in lags:
        eys = [ey(n + d) for n in range(nc)]
        sy = sum(eys)
        syy = sum(e * e for e in eys)
        sxy = sum(p * q for p, q in zip(ex, eys))
        a_values[d] = nc * sxy - sx * sy
        b_values[d] = nc * syy - sy * sy
    result.correlation = a_values

    best = None
    for d in lags:
        a, b = a_values[d], b_values[d]
        if a <= 0 or b <= 0:
            continue
        if best is None:
            best = d
            continue
        ma_i, ea_i = nf(a)
        mb_i, eb_i = nf(b)
        ma_j, ea_j = nf(a_values[best])
        mb_j, eb_j = nf(b_values[best])
        if scaled_gt(sq(ma_i) * mb_j, 2 * ea_i + eb_j, sq(ma_j) * mb_i, 2 * ea_j + eb_i):
            best = d
    result.lag = best
    if v == 0 or best is None or abs(best) == win + 1:
        result.status = ST_ALIGN_RANGE
        return result
    if not peak_passes(min_peak_bits, a_values[best], v, b_values[best]):
        result.status = ST_ALIGN_RANGE
        return result
    result.status = ST_OK
    return result


# FRACTIONAL DELAY


def fraction(c_minus, c_zero, c_plus):
    num = c_plus - c_minus
    den = 2 * (2 * c_zero - c_minus - c_plus)
    if den <= 0:
        return 0
    magnitude = min((abs(num) * 256) // den, 128)
    return -magnitude if num < 0 else magnitude


def farrow_weights(mu):
    if mu >= 0:
        base_shift, u = 0, mu
    else:
        base_shift, u = 1, mu + 256
    t_m1 = u * (u - 256) * (u - 512)
    t_0 = (u + 256) * (u - 256) * (u - 512)
    t_1 = (u + 256) * u * (u - 512)
    t_2 = (u + 256) * u * (u - 256)
    weights = (
        (-t_m1 * THIRD_Q16) >> 26,
        t_0 >> 11,
        (-t_1) >> 11,
        (t_2 * THIRD_Q16) >> 26,
    )
    return base_shift, weights


def farrow(samples, k, base_shift, weights):
    """Filtered sample n = k from samples(index) -> (i, q), index relative to n = 0."""
    b = k + base_shift
    taps = (samples(b + 1), samples(b), samples(b - 1), samples(b - 2))
    out = []
    for part in range(2):
        total = sum(w * t[part] for w, t in zip(weights, taps))
        out.append(sat((total + (1 << 13)) >> 14, 18))
    return tuple(out)


# REPLICA


def replica_output(ref, tables, depth):
    """Replica output r(a) for every memory word a, or the reference itself when tables is None."""
    if tables is None:
        return list(ref)
    x_i = np.array([s[0] for s in ref], dtype=np.int64)
    x_q = np.array([s[1] for s in ref], dtype=np.int64)
    index, frac = envelope(x_i, x_q, POLY_NODES)
    acc_i = np.zeros(len(ref), dtype=np.int64)
    acc_q = np.zeros(len(ref), dtype=np.int64)
    for tap in range(depth):
        g_i, g_q = interpolate(np.asarray(tables[tap], dtype=np.int64), index, frac)
        d_i = np.concatenate([np.zeros(tap, dtype=np.int64), x_i[:len(ref) - tap]])
        d_q = np.concatenate([np.zeros(tap, dtype=np.int64), x_q[:len(ref) - tap]])
        dg_i = np.concatenate([np.zeros(tap, dtype=np.int64), g_i[:len(ref) - tap]])
        dg_q = np.concatenate([np.zeros(tap, dtype=np.int64), g_q[:len(ref) - tap]])
        acc_i += d_i * dg_i - d_q * dg_q
        acc_q += d_i * dg_q + d_q * dg_i
    u_i, u_q, _ = round_saturate(acc_i, acc_q)
    return list(zip(u_i.tolist(), u_q.tolist()))


# FRACTION REFINEMENT


def fraction_sums(ref, obs, count, lag, mu):
    """C, E and S of one pass over n = 0 .. count-1 with the weights of fraction mu."""
    base_shift, weights = farrow_weights(mu)
    c_re = c_im = e = s = 0
    for n in range(count):
        xi, xq = farrow(lambda k: ref[A0 + k], n, base_shift, weights)
        yi, yq = obs[A0 + n + lag]
        c_re += xi * yi + xq * yq
        c_im += xq * yi - xi * yq
        e += yi * yi + yq * yq
        s += xi * xi + xq * xq
    return c_re, c_im, e, s


def residual(sums):
    c_re, c_im, e, s = sums
    return s * e - c_re * c_re - c_im * c_im


def refine(centre, residuals):
    """Vertex of the parabola through the residuals at centre - 32, centre and centre + 32."""
    j_minus, j_centre, j_plus = residuals
    num = j_minus - j_plus
    den = j_minus + j_plus - 2 * j_centre
    if den <= 0:
        if j_centre <= j_minus and j_centre <= j_plus:
            return centre
        return centre - PROBE_STEP if j_minus <= j_plus else centre + PROBE_STEP
    shift = max(0, (abs(num) | den).bit_length() - VERTEX_KEEP)
    scaled_num = abs(num) >> shift
    scaled_den = den >> shift
    if scaled_den == 0:
        offset = PROBE_STEP
    else:
        offset = min((32 * scaled_num + scaled_den) // (2 * scaled_den), PROBE_STEP)
    return centre - offset if num < 0 else centre + offset


def next_centre(centre, mu, rounds):
    """Centre of the repeated round, or None when the round is not repeated."""
    following = max(-CENTRE_LIMIT, min(CENTRE_LIMIT, mu))
    if abs(mu - centre) != PROBE_STEP or following == centre or rounds == PROBE_ROUNDS:
        return None
    return following


# GAIN


def gain_sums(ref, obs, count, lag, base_shift, weights, ep_peak=FULL_SCALE):
    """C and E over the samples n = 0 .. count-1 that a LANE_EP sum of the same window keeps."""
    xs = [farrow(lambda k: ref[A0 + k], n, base_shift, weights) for n in range(count)]
    left_out = ep_left_out(xs, ep_peak)
    c_re = c_im = e = 0
    for n, (xi, xq) in enumerate(xs):
        if left_out[n]:
            continue
        yi, yq = obs[A0 + n + lag]
        c_re += xi * yi + xq * yq
        c_im += xq * yi - xi * yq
        e += yi * yi + yq * yq
    return c_re, c_im, e


def gain_part(c, e):
    magnitude = min(((abs(c) << 11) + e) // (2 * e), GAIN_LIMIT)
    return -magnitude if c < 0 else magnitude


def align(ref, obs, length, corr_len_register, win, min_peak_bits, ep_peak=FULL_SCALE):
    result = search(ref, obs, length, corr_len_register, win, min_peak_bits)
    if result.status != ST_OK:
        return result
    d = result.lag
    c = result.correlation
    nc = correlation_length(corr_len_register, length)
    result.coarse = fraction(c[d - 1], c[d], c[d + 1])
    result.centres = []
    result.rounds = []
    centre = result.coarse
    while centre is not None:
        result.centres.append(centre)
        residuals = [residual(fraction_sums(ref, obs, nc, d, centre + step))
                     for step in (-PROBE_STEP, 0, PROBE_STEP)]
        result.rounds.append(residuals)
        result.mu = refine(centre, residuals)
        centre = next_centre(centre, result.mu, len(result.centres))
    result.residuals = result.rounds[0]
    result.base_shift, result.weights = farrow_weights(result.mu)
    c_re, c_im, e = gain_sums(ref, obs, length, d, result.base_shift, result.weights, ep_peak)
    result.gain_sums = (c_re, c_im, e)
    if e == 0:
        result.status = ST_ALIGN_RANGE
        return result
    result.gain = (gain_part(c_re, e), gain_part(c_im, e))
    return result


# STREAM


def stream(ref, obs, replica, alignment, start, count):
    """(x_al, r_al, y~) of n = start - 3 .. start - 3 + count - 1."""
    d = alignment.lag
    g_re, g_im = alignment.gain
    out = []
    for position in range(count):
        n = start - STREAM_LEAD + position
        x = farrow(lambda k: ref[A0 + k], n, alignment.base_shift, alignment.weights)
        r = farrow(lambda k: replica[A0 + k], n, alignment.base_shift, alignment.weights)
        yi, yq = obs[A0 + n + d]
        y_re = sat((g_re * yi - g_im * yq + (1 << 9)) >> 10, 18)
        y_im = sat((g_re * yq + g_im * yi + (1 << 9)) >> 10, 18)
        out.append((x, r, (y_re, y_im)))
    return out


# BASIS


def coefficient(k, l):
    magnitude = math.factorial(k + l) // (
        math.factorial(l - 1) * math.factorial(l + 1) * math.factorial(k - l))
    return -magnitude if (l + k) % 2 else magnitude


def envelope_q15(s_i, s_q):
    index, frac = envelope(np.array([sat(s_i, 16)]), np.array([sat(s_q, 16)]), POLY_NODES)
    position = 4096 * int(index[0]) + int(frac[0])
    return (position * RECIP_63 + (1 << 20)) >> 21


def horner(k, r15):
    h = coefficient(k, k) << 16
    for l in range(k - 1, 0, -1):
        h = ((h * r15) >> 15) + (coefficient(k, l) << 16)
        assert -(1 << 31) <= h < (1 << 31), "Horner value leaves 32 bits"
    return h


def basis_row(s, order):
    """psi_k of one sample for k = 1 .. order."""
    r15 = envelope_q15(*s)
    row = []
    for k in range(1, order + 1):
        q = horner(k, r15)
        row.append(tuple(sat((part * q + (1 << 15)) >> 16, 18) for part in s))
    return row


# LANES


def ep_left_out(xs, ep_peak):
    """For each of the summed samples x_al(0 .. count-1), whether the EP sums leave it out."""
    if ep_peak >= FULL_SCALE:
        return [False] * len(xs)
    peaks = [x[0] * x[0] + x[1] * x[1] > ep_peak * ep_peak for x in xs]
    return [any(peaks[max(0, n - PEAK_REACH):n + PEAK_REACH + 1]) for n in range(len(xs))]


def enabled_terms(pairing):
    """(d, l) of every enabled term of a PAIRING word, term 0 first."""
    terms = []
    for term in range(CROSS_TERMS):
        field = (pairing >> (8 * term)) & 0x7F
        if field & 1:
            terms.append(((field >> 1) & 7, signed(field >> 4, 3)))
    return terms


def order_shift(k):
    """Shift of the cross columns of order k, the least s with 2^s >= |q_k(0)| = k (k + 1) / 2."""
    shift = 0
    while (1 << shift) < k * (k + 1) // 2:
        shift += 1
    return shift


def cross_column(order, j, memory_columns):
    """(e, k) of basis column j >= K M: order k of the e-th enabled term."""
    e, k = divmod(j - memory_columns, order - 1)
    return e, k + 2


def column_shift(order, depth, j):
    return 0 if j < order * depth else order_shift(cross_column(order, j, order * depth)[1])


def pass_sums(samples, count, depth, order, lanes, basis_on_x, ep_peak=FULL_SCALE, terms=()):
    """Exact 48-bit sums of the four lanes over n = 0 .. count-1, with the binary32 shift of each part.

    samples holds n = 1 - depth - BACK .. count - 1 + LEAD, each (x_al, r_al, y~). terms lists the
    (d, l) of the enabled cross terms in term order."""
    first = depth - 1 + BACK  # list index of n = 0
    left_out = ep_left_out([samples[n + first][0] for n in range(count)], ep_peak)
    signal = [sample[0] if basis_on_x else sample[2] for sample in samples]
    rows = [basis_row(s, order) for s in signal]
    r15 = [envelope_q15(*s) for s in signal]
    memory_columns = order * depth

    def psi(j, n):
        if j < memory_columns:
            k, m = divmod(j, depth)
            return rows[n - m + first][k]
        e, k = cross_column(order, j, memory_columns)
        d, l = terms[e]
        q = horner(k, r15[n - d - l + first])
        shift = 16 + order_shift(k)
        return tuple(sat((part * q + (1 << (shift - 1))) >> shift, 18) for part in signal[n - d + first])

    sums = []
    for op, a, b in lanes:
        re = im = 0
        if op == LANE_OFF:
            sums.append((0, 0, 0, 0))
            continue
        for n in range(count):
            x, r, y = samples[n + first]
            if op == LANE_R:
                ar, ai = psi(a, n)
                br, bi = psi(b, n)
                re += ar * br + ai * bi
                im += ar * bi - ai * br
            elif op == LANE_P:
                ar, ai = psi(a, n)
                ti, tq = r
                re += ar * ti + ai * tq
                im += ar * tq - ai * ti
            elif not left_out[n]:
                ei, eq = x[0] - y[0], x[1] - y[1]
                re += (ei * ei + eq * eq) >> 2
                im += x[0] * x[0] + x[1] * x[1]
        assert abs(re) < 1 << 47 and abs(im) < 1 << 47
        if op == LANE_EP:
            sums.append((re, im, 2, 0))
        else:
            scale = column_shift(order, depth, a) + (column_shift(order, depth, b) if op == LANE_R else 0)
            sums.append((re, im, scale, scale))
    return sums


def to_binary32(accumulator, shift):
    value = np.float32(float(accumulator) * 2.0 ** (shift - 30))
    return struct.unpack("<I", struct.pack("<f", value))[0]


def pass_results(samples, count, depth, order, lanes, basis_on_x, ep_peak=FULL_SCALE, terms=()):
    return [(to_binary32(re, shift_re), to_binary32(im, shift_im))
            for re, im, shift_re, shift_im in pass_sums(samples, count, depth, order, lanes, basis_on_x,
                                                         ep_peak, terms)]


def binary32_value(bits):
    return struct.unpack("<f", struct.pack("<I", bits))[0]
