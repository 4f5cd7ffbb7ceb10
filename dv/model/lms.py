import struct
from collections import deque
from dataclasses import dataclass

import numpy as np
import softfloatpy as sf

from .build import FRAC_ONE
from .fixed import binary32_to_coef, saturate
from .mag import envelope

LMS_UPDATE_DELAY = 6
LMS_BLOCK = 16
LMS_FRAME = 19

QNAN = 0x7FC00000
ONE = 0x3F800000
RANGE = 0x40800000  # 4.0, the first magnitude outside the 18-bit table


def _f32(word):
    return sf.Float32.from_bytes((word & 0xFFFFFFFF).to_bytes(4, "big"))


def _bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def _scaled(integer, exponent):
    """integer 2^-exponent as binary32, exact for the sample widths used here."""
    return sf.Float32.from_float(float(integer) * 2.0 ** -exponent)


ZERO = _f32(0)
NAN = _f32(QNAN)
UNITY = _f32(ONE)


# COMPLEX FMA


def fma(a, b, c):
    result = sf.f32_mul_add(a, b, c)
    # The solver returns one quiet NaN whatever the operands, so NaN payloads never propagate.
    return NAN if sf.f32_is_nan(result) else result


def cfma(a, b, c):
    """re = fma(-ai, bi, fma(ar, br, cr)), im = fma(ai, br, fma(ar, bi, ci))."""
    ar, ai = a
    br, bi = b
    cr, ci = c
    return fma(sf.f32_neg(ai), bi, fma(ar, br, cr)), fma(ai, br, fma(ar, bi, ci))


def neg(a):
    return sf.f32_neg(a[0]), sf.f32_neg(a[1])


def conj(a):
    return a[0], sf.f32_neg(a[1])


# STREAM OF ONE LMS JOB


@dataclass
class LmsSamples:
    """What hdp_corr pushes for every analysis sample n = 0 .. len-1."""

    x_i: np.ndarray  # x_al, 18-bit Q15
    x_q: np.ndarray
    e_i: np.ndarray  # x_al - y~, 19-bit
    e_q: np.ndarray
    node: np.ndarray
    frac: np.ndarray

    def __len__(self):
        return len(self.x_i)


def lms_samples(x_i, x_q, y_i, y_q, nodes):
    """Pushed fields from the aligned reference and observation; the envelope of x_al saturated to 16 bits."""
    x_i = np.asarray(x_i, dtype=np.int64)
    x_q = np.asarray(x_q, dtype=np.int64)
    node, frac = envelope(saturate(x_i, 16), saturate(x_q, 16), nodes)
    return LmsSamples(x_i, x_q, x_i - np.asarray(y_i, dtype=np.int64), x_q - np.asarray(y_q, dtype=np.int64),
                      node, frac)


# BIT-EXACT UPDATE


@dataclass
class LmsResult:
    table: list  # F, (re, im) binary32 words per node
    nodes: np.ndarray  # F in the 18-bit table format, [node][re, im]
    change: list  # D, (re, im) binary32 words per node
    updates: int  # node writes of the loop
    operations: int  # complex FMAs issued
    singular: bool = False  # a part of F is not finite or of magnitude 4 or more, so nothing is written


def identity_words(nodes):
    return [(ONE, 0)] * nodes


def in_range(words):
    """Every part finite and of magnitude below 4; NaN and infinity have the largest magnitude codes."""
    return all((re & 0x7FFFFFFF) < RANGE and (im & 0x7FFFFFFF) < RANGE for re, im in words)


def table_nodes(words):
    """Binary32 table words to the 18-bit gain-table format."""
    return np.array([[binary32_to_coef(re), binary32_to_coef(im)] for re, im in words], dtype=np.int64)


def adapt(samples, start_table, mu_exp, sweeps, delay=LMS_UPDATE_DELAY):
    """The table F = F0 + D of one LMS job, every FMA rounded as the solver rounds it."""
    count = len(samples)
    nodes = len(start_table)
    f0 = [(_f32(re), _f32(im)) for re, im in start_table]

    # per-sample operands
    x = [(_scaled(i, 15), _scaled(q, 15)) for i, q in zip(samples.x_i.tolist(), samples.x_q.tolist())]
    e0 = [(_scaled(i, 15), _scaled(q, 15)) for i, q in zip(samples.e_i.tolist(), samples.e_q.tolist())]
    xm_conj = [(_scaled(i, 15 + mu_exp), _scaled(-q, 15 + mu_exp))
               for i, q in zip(samples.x_i.tolist(), samples.x_q.tolist())]
    w1 = [(_scaled(f, 12), ZERO) for f in samples.frac.tolist()]
    w0 = [(_scaled(FRAC_ONE - f, 12), ZERO) for f in samples.frac.tolist()]
    left = samples.node.tolist()

    zero = (ZERO, ZERO)
    change = [zero] * nodes
    seen = [zero] * nodes  # D as the T0 and T1 reads of the current sample see it
    pending = deque()
    updates = operations = 0

    for s in range(count * sweeps):
        n = s % count
        while pending and pending[0][0] <= s - delay:
            _, node, value = pending.popleft()
            seen[node] = value
        i = left[n]
        t0 = cfma(seen[i], w0[n], zero)
        t1 = cfma(seen[i + 1], w1[n], zero)
        e1 = cfma(x[n], neg(t0), e0[n])
        e = cfma(x[n], neg(t1), e1)
        g = cfma(xm_conj[n], e, zero)
        change[i] = cfma(g, w0[n], change[i])
        pending.append((s, i, change[i]))
        change[i + 1] = cfma(g, w1[n], change[i + 1])
        pending.append((s, i + 1, change[i + 1]))
        updates += 2
        operations += 7

    unity = (UNITY, ZERO)
    table = []
    for k in range(nodes):
        re, im = cfma(change[k], unity, f0[k])
        table.append((_bits(re), _bits(im)))
        operations += 1
    words = [(_bits(re), _bits(im)) for re, im in change]
    return LmsResult(table, table_nodes(table), words, updates, operations, not in_range(table))


# FLOAT64 REFERENCE


def adapt_float(x, e0, node, frac, start_table, mu, sweeps, delay=LMS_UPDATE_DELAY):
    """The same loop in complex float64: x and e0 in full-scale units, frac with one = 4096."""
    x = np.asarray(x, dtype=complex)
    e0 = np.asarray(e0, dtype=complex)
    w1 = np.asarray(frac, dtype=float) / FRAC_ONE
    w0 = 1.0 - w1
    node = np.asarray(node)
    count = len(x)
    change = np.zeros(len(start_table), dtype=complex)
    seen = change.copy()
    pending = deque()
    for s in range(count * sweeps):
        n = s % count
        while pending and pending[0][0] <= s - delay:
            _, k, value = pending.popleft()
            seen[k] = value
        i = node[n]
        e = e0[n] - x[n] * (seen[i] * w0[n] + seen[i + 1] * w1[n])
        g = mu * np.conj(x[n]) * e
        change[i] += g * w0[n]
        pending.append((s, i, change[i]))
        change[i + 1] += g * w1[n]
        pending.append((s, i + 1, change[i + 1]))
    return np.asarray(start_table, dtype=complex) + change


def words_to_complex(words):
    def value(word):
        return struct.unpack("<f", struct.pack("<I", word & 0xFFFFFFFF))[0]

    return np.array([value(re) + 1j * value(im) for re, im in words])


# CYCLE COST


def job_cycles(length, sweeps, nodes, depth, verify=False, first_block=61, singular=False):
    """Cycles of one LMS job from the job request to done, with the EP pass taken as len + M + 33.

    A job that the range check ends with SINGULAR skips the table writes and the store."""
    ep_pass = length + depth + 33
    tail = 4 * nodes + 301 if singular else 6 * nodes + 305
    return ep_pass + LMS_FRAME * (length * sweeps + 3) + first_block + tail + (65 if verify else 0)
