"""Per-entry LMS of the gain table in binary32, step by step as doc/units/lms.rst defines it."""

import math
import struct

import softfloatpy as sf

SIGN = 0x8000_0000
ONE = 0x3F80_0000
UPDATE_DELAY = 6
UPDATES_PER_SAMPLE = 2
COEF_MAX = 2**17 - 1


def to_sf(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


def fma(a, b, c):
    return from_sf(sf.f32_mul_add(to_sf(a), to_sf(b), to_sf(c)))


def add(a, b):
    return from_sf(sf.f32_add(to_sf(a), to_sf(b)))


def cfma(a, b, c):
    """Complex FMA on (re, im) bit pairs: re = fma(-ai, bi, fma(ar, br, cr)),
    im = fma(ai, br, fma(ar, bi, ci))."""
    (ar, ai), (br, bi), (cr, ci) = a, b, c
    re = fma(ai ^ SIGN, bi, fma(ar, br, cr))
    im = fma(ai, br, fma(ar, bi, ci))
    return re, im


def conj(a):
    return a[0], a[1] ^ SIGN


def negate(b):
    return b[0] ^ SIGN, b[1] ^ SIGN


ZERO = (0, 0)


def real(bits):
    return bits, 0


def int_to_f32(value, scale_exp):
    """value * 2^scale_exp as binary32, exact for the integer widths of the sample."""
    if value == 0:
        return 0
    sign = SIGN if value < 0 else 0
    magnitude = abs(value)
    top = magnitude.bit_length() - 1
    fraction = (magnitude << (23 - top)) & 0x7F_FFFF
    return sign | ((127 + top + scale_exp) << 23) | fraction


def scale_f32(bits, exponent):
    """bits * 2^-exponent, for normal results."""
    if bits & 0x7FFF_FFFF == 0:
        return bits
    return bits - (exponent << 23)


def sample_floats(sample, mu_exp):
    x = (int_to_f32(sample["x_i"], -15), int_to_f32(sample["x_q"], -15))
    e0 = (int_to_f32(sample["e_i"], -15), int_to_f32(sample["e_q"], -15))
    xm = (scale_f32(x[0], mu_exp), scale_f32(x[1], mu_exp))
    w1 = int_to_f32(sample["frac"], -12)
    w0 = int_to_f32(4096 - sample["frac"], -12)
    return x, xm, e0, w0, w1


def update_loop(samples, sweeps, mu_exp, nodes):
    """Returns D after len * sweeps samples; D[k] is a (re, im) bit pair."""
    table = [ZERO] * nodes
    history = []  # (node, value before U) of every update, in order
    sequence = [samples[index] for _ in range(sweeps) for index in range(len(samples))]
    for sample in sequence:
        x, xm, e0, w0, w1 = sample_floats(sample, mu_exp)
        left = sample["node"]

        # the table reads see every update but those of the last UPDATE_DELAY - 1 samples
        seen = list(table)
        recent = history[-UPDATES_PER_SAMPLE * (UPDATE_DELAY - 1):]
        for node, old in reversed(recent):
            seen[node] = old

        t0 = cfma(seen[left], real(w0), ZERO)
        t1 = cfma(seen[left + 1], real(w1), ZERO)
        e1 = cfma(x, negate(t0), e0)
        error = cfma(x, negate(t1), e1)
        gradient = cfma(conj(xm), error, ZERO)
        for node, weight in ((left, w0), (left + 1, w1)):
            history.append((node, table[node]))
            table[node] = cfma(gradient, real(weight), table[node])
    return table


def final_table(delta, start):
    """F = cfma(D, 1, F0) for every node."""
    return [cfma(d, real(ONE), f0) for d, f0 in zip(delta, start)]


def to_fixed(bits):
    """Binary32 times 2^15, rounded to nearest even and saturated to 18 bits; NaN gives 0."""
    exponent = (bits >> 23) & 0xFF
    fraction = bits & 0x7F_FFFF
    negative = bool(bits & SIGN)
    if exponent == 0xFF:
        if fraction:
            return 0
        return -COEF_MAX - 1 if negative else COEF_MAX
    mantissa = fraction | (0x80_0000 if exponent else 0)
    shift = max(exponent, 1) - 127 - 23 + 15  # value * 2^15 = mantissa * 2^shift
    if shift >= 0:
        magnitude = mantissa << min(shift, 40)
    else:
        kept = mantissa >> -shift
        rest = mantissa - (kept << -shift)
        half = 1 << (-shift - 1)
        if rest > half or (rest == half and kept & 1):
            kept += 1
        magnitude = kept
    value = -magnitude if negative else magnitude
    return max(-COEF_MAX - 1, min(COEF_MAX, value))


def rise_limit(base, margin, floor):
    """limit = fma(base, margin, base) + floor, in binary32 bits."""
    return add(fma(base, margin, base), floor)


def f32_greater(a, b):
    return bool(sf.f32_lt(to_sf(b), to_sf(a)))


TABLE_LIMIT = 4.0


def in_table_range(table):
    """Every part of F is finite and of magnitude below 4, the 18-bit table range."""
    def part_ok(bits):
        value = struct.unpack("<f", struct.pack("<I", bits))[0]
        return math.isfinite(value) and abs(value) < TABLE_LIMIT
    return all(part_ok(part) for pair in table for part in pair)
