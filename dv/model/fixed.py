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
