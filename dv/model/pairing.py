from dataclasses import dataclass

from .build import XTERM_OFFSETS

TERM_BITS = 8
DELAY_MASK = 0x7
OFFSET_BITS = 3


@dataclass(frozen=True)
class Term:
    enable: bool = False
    delay: int = 0  # d, data delay of the multiplied sample
    offset: int = 0  # l, signed; the envelope sample is v(n - d - l)


def term_byte(term):
    return int(term.enable) | (term.delay & DELAY_MASK) << 1 | (term.offset & 0x7) << 4


def byte_term(byte):
    offset = byte >> 4 & 0x7
    if offset >= 1 << (OFFSET_BITS - 1):
        offset -= 1 << OFFSET_BITS
    return Term(bool(byte & 1), byte >> 1 & DELAY_MASK, offset)


def pack(terms):
    """PAIRING word of a list of terms, term j in byte j."""
    word = 0
    for j, term in enumerate(terms):
        word |= term_byte(term) << (TERM_BITS * j)
    return word


def unpack(word, cross_terms):
    return [byte_term(word >> (TERM_BITS * j) & 0xFF) for j in range(cross_terms)]


def register_value(word, cross_terms):
    """What the PAIRING register keeps of a write: the bytes of built terms, bit 7 of each reading zero."""
    mask = 0
    for j in range(cross_terms):
        mask |= 0x7F << (TERM_BITS * j)
    return word & mask


def legal(word, cross_terms, depth):
    """SOLVE accepts the pairing unless an enabled term is out of range or equals another enabled term.

    Fields of disabled terms are not checked."""
    seen = set()
    for term in unpack(word, cross_terms):
        if not term.enable:
            continue
        if term.delay >= depth or term.offset not in XTERM_OFFSETS:
            return False
        if (term.delay, term.offset) in seen:
            return False
        seen.add((term.delay, term.offset))
    return True


def enabled(word, cross_terms):
    """Enabled terms as (j, d, l)."""
    return [(j, t.delay, t.offset) for j, t in enumerate(unpack(word, cross_terms)) if t.enable]


def every_term(depth):
    """Every legal (d, l) of a build of the given memory depth."""
    return [(d, l) for d in range(depth) for l in XTERM_OFFSETS]
