import struct

import numpy as np


def wrap(value, bits):
    """Two's complement wrap of an integer array to the given width."""
    value = np.asarray(value, dtype=np.int64)
    half = 1 << (bits - 1)
    return ((value + half) & ((1 << bits) - 1)) - half


def saturate(value, bits):
    value = np.asarray(value, dtype=np.int64)
    top = (1 << (bits - 1)) - 1
    return np.clip(value, -top - 1, top)


def round_shift(value, shift):
    """Arithmetic right shift with round half up (add half an LSB, then floor)."""
    value = np.asarray(value, dtype=np.int64)
    if shift <= 0:
        return value << (-shift)
    return (value + (1 << (shift - 1))) >> shift


def pack_iq(i_row, q_row):
    """One {q, i} word per channel into the flat bus, channel c at bits 32c upwards."""
    word = 0
    for c, (i, q) in enumerate(zip(i_row, q_row)):
        word |= ((int(q) & 0xFFFF) << 16 | (int(i) & 0xFFFF)) << (32 * c)
    return word


def unpack_iq(word, channels):
    i = np.zeros(channels, dtype=np.int64)
    q = np.zeros(channels, dtype=np.int64)
    for c in range(channels):
        lane = (word >> (32 * c)) & 0xFFFFFFFF
        i[c] = wrap(lane & 0xFFFF, 16)
        q[c] = wrap(lane >> 16, 16)
    return i, q


# BINARY32 TO TABLE FORMAT

BINARY32_EXP = 0x7F800000
BINARY32_FRAC = 0x007FFFFF


def binary32_to_coef(word, width=18, scale=15):
    """Times 2^scale, nearest even, saturated to width bits; infinity saturates and NaN gives zero."""
    word &= 0xFFFFFFFF
    top = (1 << (width - 1)) - 1
    negative = bool(word >> 31)
    if (word & BINARY32_EXP) == BINARY32_EXP:
        if word & BINARY32_FRAC:
            return 0
        return -top - 1 if negative else top
    value = round(struct.unpack("<f", struct.pack("<I", word))[0] * (1 << scale))
    return max(-top - 1, min(top, value))
