import struct

import numpy as np
import softfloatpy as sf

from model.mag import envelope

SIGN = 0x8000_0000
ZERO = 0x0000_0000
ONE = 0x3F80_0000
UPDATE_DELAY = 6  # LMS_UPDATE_DELAY


def bits(value):
    return struct.unpack("<I", struct.pack("<f", np.float32(value)))[0]


def value(word):
    return struct.unpack("<f", struct.pack("<I", word & 0xFFFF_FFFF))[0]


def fma(a, b, c):
    result = sf.f32_mul_add(sf.Float32.from_bytes(a.to_bytes(4, "big")),
                            sf.Float32.from_bytes(b.to_bytes(4, "big")),
                            sf.Float32.from_bytes(c.to_bytes(4, "big")))
    return int.from_bytes(result.to_bytes(), "big")


def cfma(a, b, c):
    """(re, im) bit pairs; re = fma(-ai, bi, fma(ar, br, cr)), im = fma(ai, br, fma(ar, bi, ci))."""
    ar, ai = a
    br, bi = b
    cr, ci = c
    return fma(ai ^ SIGN, bi, fma(ar, br, cr)), fma(ai, br, fma(ar, bi, ci))


def conj(a):
    return a[0], a[1] ^ SIGN


def negate(b):
    return b[0] ^ SIGN, b[1] ^ SIGN


def real(word):
    return word, ZERO


def table_update(stream, nodes, mu_exp, sweeps, start_table=None):
    """Table F = F0 + D after the per-entry LMS loop, as binary32 bit pairs per node.

    stream holds (x_al, y~) per analysis sample as integer (i, q) pairs in Q15. The reads of D by
    sample s see the updates of samples up to s - UPDATE_DELAY only, as the loop schedule does.
    """
    x_i = np.array([min(max(x[0], -32768), 32767) for x, _ in stream], dtype=np.int64)
    x_q = np.array([min(max(x[1], -32768), 32767) for x, _ in stream], dtype=np.int64)
    node, frac = envelope(x_i, x_q, nodes)

    samples = []
    step = 2.0 ** -mu_exp
    for n, (x, y) in enumerate(stream):
        big_x = (bits(x[0] / 32768.0), bits(x[1] / 32768.0))
        error = (bits((x[0] - y[0]) / 32768.0), bits((x[1] - y[1]) / 32768.0))
        scaled = (bits(x[0] / 32768.0 * step), bits(x[1] / 32768.0 * step))
        w1 = bits(int(frac[n]) / 4096.0)
        w0 = bits(1.0 - int(frac[n]) / 4096.0)
        samples.append((int(node[n]), big_x, error, scaled, w0, w1))

    change = [(ZERO, ZERO) for _ in range(nodes)]
    seen = list(change)
    writes = []
    for s in range(len(stream) * sweeps):
        if s >= UPDATE_DELAY:
            for index, word in writes[s - UPDATE_DELAY]:
                seen[index] = word
        left, big_x, error, scaled, w0, w1 = samples[s % len(stream)]

        t0 = cfma(seen[left], real(w0), (ZERO, ZERO))
        t1 = cfma(seen[left + 1], real(w1), (ZERO, ZERO))
        e1 = cfma(big_x, negate(t0), error)
        e = cfma(big_x, negate(t1), e1)
        g = cfma(conj(scaled), e, (ZERO, ZERO))
        change[left] = cfma(g, real(w0), change[left])
        change[left + 1] = cfma(g, real(w1), change[left + 1])
        writes.append(((left, change[left]), (left + 1, change[left + 1])))

    start = start_table or [(ONE, ZERO)] * nodes
    return [cfma(change[k], real(ONE), start[k]) for k in range(nodes)]
