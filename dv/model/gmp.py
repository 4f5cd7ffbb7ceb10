from dataclasses import dataclass, field

import numpy as np

from . import lsq
from .build import POLY_NODES
from .fixed import saturate
from .mag import envelope

OFFSETS = (-1, 1, 2, 3)
RECIP_63 = 266305  # r15 = (4096 index + frac) * RECIP_63 / 2^21 gives 2^15 at full scale


# PAIRING


@dataclass(frozen=True)
class Term:
    enable: bool = False
    delay: int = 0
    offset: int = 0

    def byte(self):
        return int(self.enable) | (self.delay & 7) << 1 | (self.offset & 7) << 4

    @classmethod
    def from_byte(cls, value):
        offset = value >> 4 & 7
        return cls(bool(value & 1), value >> 1 & 7, offset - 8 if offset & 4 else offset)


def pairing_word(terms):
    word = 0
    for j, term in enumerate(terms):
        word |= term.byte() << (8 * j)
    return word


def word_terms(word, count):
    return [Term.from_byte(word >> (8 * j) & 0xFF) for j in range(count)]


def pairing_valid(terms, depth):
    """SOLVE accepts a pairing whose enabled terms are distinct and inside the ranges."""
    enabled = [(t.delay, t.offset) for t in terms if t.enable]
    if len(set(enabled)) != len(enabled):
        return False
    return all(0 <= d < depth and l in OFFSETS for d, l in enabled)


@dataclass(frozen=True)
class Structure:
    """Memory polynomial of order K and depth M plus the cross terms of one pairing."""

    order: int = 5
    depth: int = 3
    terms: tuple = field(default_factory=tuple)

    @property
    def enabled(self):
        return [j for j, t in enumerate(self.terms) if t.enable]

    @property
    def size(self):
        return self.order * self.depth + (self.order - 1) * len(self.enabled)

    @property
    def history(self):
        """Samples before n that a basis row reads."""
        reach = [self.terms[j].delay + self.terms[j].offset for j in self.enabled]
        return max([self.depth - 1] + reach)

    @property
    def lead(self):
        return int(any(self.terms[j].offset < 0 for j in self.enabled))

    def memory_only(self):
        return Structure(self.order, self.depth, ())


def shifted(s, m):
    """s(n - m) with zeros outside the record; m < 0 reads ahead."""
    out = np.zeros_like(s)
    if m >= 0:
        out[m:] = s[:len(s) - m]
    else:
        out[:m] = s[-m:]
    return out


# FLOATING-POINT STRUCTURE


def basis(s, structure):
    """Memory columns as model.lsq orders them, then (K-1) cross columns per enabled term, k = 2 .. K."""
    s = np.asarray(s, dtype=complex)
    columns = [lsq.basis(s, structure.order, structure.depth)]
    for j in structure.enabled:
        term = structure.terms[j]
        data = shifted(s, term.delay)
        q = lsq.envelope_polynomials(np.abs(shifted(s, term.delay + term.offset)), structure.order)
        columns.append(data[:, None] * q[:, 1:])
    return np.hstack(columns)


def identity_coefs(structure):
    coefs = np.zeros(structure.size, dtype=complex)
    coefs[0] = 1.0
    return coefs


def actuator(x, coefs, structure):
    return basis(x, structure) @ coefs


def fit_rows(source, target, rows, structure, lam):
    """Regularised equilibrated fit over the given rows of a record, as the solver forms it."""
    return lsq.fit_columns(basis(source, structure)[rows], np.asarray(target)[rows], lam)


def split(coefs, structure):
    """Memory coefficients j = (k-1) M + m and the cross array c[j, k-2] over every term of the build."""
    memory = coefs[:structure.order * structure.depth]
    cross = np.zeros((len(structure.terms), structure.order - 1), dtype=complex)
    rest = coefs[structure.order * structure.depth:]
    for position, j in enumerate(structure.enabled):
        cross[j] = rest[position * (structure.order - 1):(position + 1) * (structure.order - 1)]
    return memory, cross


def cross_tables(cross, order, nodes=POLY_NODES):
    """X_j at the table nodes, sum over k = 2 .. K of c(j, k) q_k."""
    q = lsq.envelope_polynomials(np.arange(nodes) / (nodes - 1), order)
    return cross @ q[:, 1:].T


def condition(source, structure, rows):
    columns = basis(source, structure)[rows]
    r = columns.conj().T @ columns
    d = 1.0 / np.sqrt(np.real(np.diag(r)))
    return np.linalg.cond(r * np.outer(d, d))


# FIXED-POINT BASIS OF THE CORRELATOR


def orthogonal_integers(order):
    return np.rint(lsq.orthogonal_constants(order)).astype(np.int64)


def envelope_q15(s_i, s_q):
    index, frac = envelope(saturate(s_i, 16), saturate(s_q, 16), POLY_NODES)
    return ((index * 4096 + frac) * RECIP_63 + (1 << 20)) >> 21


def horner_q16(r15, order):
    """q_k in Q16 for k = 1 .. order, one column each."""
    c = orthogonal_integers(order)
    out = np.zeros((len(r15), order), dtype=np.int64)
    for k in range(1, order + 1):
        h = np.full(len(r15), c[k - 1, k - 1] << 16, dtype=np.int64)
        for l in range(k - 1, 0, -1):
            h = ((h * r15) >> 15) + (c[l - 1, k - 1] << 16)
        out[:, k - 1] = h
    return out


def psi(s_i, s_q, q, shift=0):
    half = 1 << (15 + shift)
    return (saturate((s_i * q + half) >> (16 + shift), 18), saturate((s_q * q + half) >> (16 + shift), 18))


def cross_shift(k):
    """Least t with 2^t >= k (k + 1) / 2, the bound of |q_k| at r = 0."""
    return (k * (k + 1) // 2 - 1).bit_length()


def fixed_basis(s_i, s_q, structure):
    """Integer basis columns (Q15, I and Q) in the column order of basis(). A cross column of order k is
    formed at 2^-t_k and scaled back, so it carries the rounding of the correlator."""
    s_i = np.asarray(s_i, dtype=np.int64)
    s_q = np.asarray(s_q, dtype=np.int64)
    q = horner_q16(envelope_q15(s_i, s_q), structure.order)
    columns_i, columns_q = [], []
    for k in range(structure.order):
        for m in range(structure.depth):
            part_i, part_q = psi(s_i, s_q, q[:, k])
            columns_i.append(shifted(part_i, m))
            columns_q.append(shifted(part_q, m))
    for j in structure.enabled:
        term = structure.terms[j]
        data_i, data_q = shifted(s_i, term.delay), shifted(s_q, term.delay)
        neighbour = shifted(q, term.delay + term.offset)
        for k in range(1, structure.order):
            shift = cross_shift(k + 1)
            part_i, part_q = psi(data_i, data_q, neighbour[:, k], shift)
            columns_i.append(part_i << shift)
            columns_q.append(part_q << shift)
    return np.column_stack(columns_i), np.column_stack(columns_q)


def lstsq_fixed(s_i, s_q, t_i, t_q, rows, structure, lam):
    """numpy.linalg.lstsq of the equilibrated, regularised problem on the correlator's integer basis,
    with the condition number of its equilibrated R."""
    b_i, b_q = fixed_basis(s_i, s_q, structure)
    columns = (b_i + 1j * b_q)[rows] / 32768.0
    target = (np.asarray(t_i) + 1j * np.asarray(t_q))[rows] / 32768.0
    r = columns.conj().T @ columns
    d = 1.0 / np.sqrt(np.real(np.diag(r)))
    return lsq.lstsq_reference(columns, target, lam), float(np.linalg.cond(r * np.outer(d, d)))


# CLOSED LOOP


class GmpLoop(lsq.JointLoop):
    """The closed loop of model.lsq on the structure: polynomial rounds by ILA with the table at unity, then
    LMS rounds of the table, each on the reference as ALIGN delays it unless fractional is cleared."""

    def __init__(self, pa_block, structure, lam=2.0 ** -20, capture=1024, nodes=32, ep_peak=lsq.EP_PEAK,
                 fractional=True):
        super().__init__(pa_block, structure.order, structure.depth, lam, capture, nodes, ep_peak, fractional)
        self.structure = structure
        self.coefs = identity_coefs(structure)

    def columns(self, s):
        return basis(s, self.structure)
