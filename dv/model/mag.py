import numpy as np

from .build import FRAC_ONE, FRAC_W

ITERATIONS = 12
GUARD = 8
CORDIC_GAIN_Q30 = 1768195293


def index_constants(nodes):
    """Shift S and multiplier C of the position P = (E * C) >> S, from the CORDIC gain."""
    shift = 0
    while True:
        numerator = (nodes - 1) << (shift + 30)
        denominator = 512 * CORDIC_GAIN_Q30
        c = (2 * numerator + denominator) // (2 * denominator)
        if c >= 1 << 21:
            return shift, c
        shift += 1


def envelope(i, q, nodes):
    """Left node index and fraction (one = 4096) of each sample on a table of the given nodes."""
    x = np.abs(np.asarray(i, dtype=np.int64)) << GUARD
    y = np.abs(np.asarray(q, dtype=np.int64)) << GUARD
    for k in range(ITERATIONS):
        up = y >= 0
        x, y = np.where(up, x + (y >> k), x - (y >> k)), np.where(up, y - (x >> k), y + (x >> k))
    e = x >> 2
    shift, c = index_constants(nodes)
    p = (e * c + (1 << (shift - 1))) >> shift
    top = (nodes - 1) << FRAC_W
    clamp = p >= top
    index = np.where(clamp, nodes - 2, p >> FRAC_W)
    frac = np.where(clamp, FRAC_ONE, p & (FRAC_ONE - 1))
    return index.astype(np.int64), frac.astype(np.int64)
