"""Binary32 operand generators and the softfloat reference for the FMA benches."""

import random

import softfloatpy as sf

SIGN = 0x8000_0000
EXP_MASK = 0x7F80_0000
FRAC_MASK = 0x007F_FFFF
POS_INF = 0x7F80_0000
QNAN = 0x7FC0_0000


def to_sf(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(bits):
    return (bits & EXP_MASK) == EXP_MASK and (bits & FRAC_MASK) != 0


def ref_fma(a, b, c):
    return from_sf(sf.f32_mul_add(to_sf(a), to_sf(b), to_sf(c)))


def neg(bits):
    return bits ^ SIGN


def same_result(got, expected):
    """Bit-exact, except that every NaN matches every NaN."""
    if is_nan(expected):
        return is_nan(got)
    return got == expected


def make(sign, exponent, fraction):
    return (sign << 31) | ((exponent & 0xFF) << 23) | (fraction & FRAC_MASK)


class VectorSource:
    """Draws (a, b, c) triples from the classes the FMA must get right."""

    def __init__(self, seed):
        self.rng = random.Random(seed)

    # OPERAND SHAPES
    def bits(self):
        return self.rng.getrandbits(32)

    def normal(self, low=1, high=254):
        return make(self.rng.getrandbits(1), self.rng.randint(low, high), self.rng.getrandbits(23))

    def subnormal(self):
        return make(self.rng.getrandbits(1), 0, self.rng.randint(1, FRAC_MASK))

    def special(self):
        sign = self.rng.getrandbits(1)
        choice = self.rng.randrange(7)
        if choice == 0:
            return make(sign, 0, 0)
        if choice == 1:
            return make(sign, 0xFF, 0)
        if choice == 2:
            return make(sign, 0xFF, self.rng.randint(1, FRAC_MASK))
        if choice == 3:
            return make(sign, 0, self.rng.choice([1, FRAC_MASK]))
        if choice == 4:
            return make(sign, 1, 0)
        if choice == 5:
            return make(sign, 0xFE, FRAC_MASK)
        return make(sign, 127, 0)

    def any_operand(self):
        pick = self.rng.random()
        if pick < 0.55:
            return self.normal()
        if pick < 0.7:
            return self.subnormal()
        if pick < 0.85:
            return self.special()
        return self.bits()

    def short_mantissa(self, exponent, width):
        """A normal value with only the top width bits of the fraction set."""
        fraction = self.rng.getrandbits(width) << (23 - width)
        return make(self.rng.getrandbits(1), exponent, fraction)

    # VECTOR CLASSES
    def random_bits(self):
        return self.bits(), self.bits(), self.bits()

    def mixed(self):
        return self.any_operand(), self.any_operand(), self.any_operand()

    def near_exponents(self):
        """Product and addend of similar size, so the sum cancels partly."""
        a = self.normal(100, 150)
        b = self.normal(100, 150)
        product = ref_fma(a, b, 0)
        if (product & EXP_MASK) in (0, EXP_MASK):
            return a, b, self.normal()
        step = self.rng.randint(-40, 40)
        c = neg(product) + step
        if (c & EXP_MASK) == EXP_MASK:
            c = neg(product)
        return a, b, c

    def exact_cancel(self):
        """a * b fits in 24 bits, so c = -(a * b) cancels to exactly zero."""
        a = self.short_mantissa(self.rng.randint(60, 190), 11)
        b = self.short_mantissa(self.rng.randint(60, 190), 11)
        product = ref_fma(a, b, 0)
        if (product & EXP_MASK) in (0, EXP_MASK):
            return a, b, neg(a)
        return a, b, neg(product)

    def tie(self):
        """a * b is an odd multiple of half an ulp of c, so the sum is a tie."""
        exponent = self.rng.randint(30, 220)
        c = make(self.rng.getrandbits(1), exponent, self.rng.getrandbits(23))
        odd = 2 * self.rng.randint(0, 2047) + 1
        a = from_sf(sf.Float32.from_float(float(odd)))
        scale = exponent - 151
        b = make(self.rng.getrandbits(1), scale + 127, 0)
        return a, b, c

    def subnormal_tie(self):
        """A tie at the rounding position of the subnormal range."""
        c = make(self.rng.getrandbits(1), 0, self.rng.randint(0, FRAC_MASK))
        odd = 2 * self.rng.randint(0, 2047) + 1
        a = from_sf(sf.Float32.from_float(odd * 2.0**-30))
        b = make(self.rng.getrandbits(1), 127 - 120, 0)
        return a, b, c

    def subnormal_in(self):
        a = self.subnormal() if self.rng.random() < 0.7 else self.normal()
        b = self.subnormal() if self.rng.random() < 0.3 else self.normal(100, 254)
        c = self.subnormal() if self.rng.random() < 0.6 else self.normal(1, 40)
        return a, b, c

    def subnormal_out(self):
        """Product near the bottom of the normal range."""
        ea = self.rng.randint(1, 126)
        eb = self.rng.randint(max(1, 100 - ea), max(1, 128 - ea))
        a = self.normal(ea, ea)
        b = self.normal(eb, eb)
        c = self.subnormal() if self.rng.random() < 0.5 else make(self.rng.getrandbits(1), 0, 0)
        return a, b, c

    def overflow(self):
        a = self.normal(190, 254)
        b = self.normal(190, 254)
        c = self.normal(200, 254) if self.rng.random() < 0.5 else self.special()
        return a, b, c

    def large_addend(self):
        """Addend far above or far below the product."""
        a = self.normal(60, 190)
        b = self.normal(60, 190)
        if self.rng.random() < 0.5:
            c = self.normal(230, 254)
        else:
            c = self.normal(1, 20)
        return a, b, c

    def draw(self):
        classes = [
            (self.random_bits, 2),
            (self.mixed, 3),
            (self.near_exponents, 3),
            (self.exact_cancel, 2),
            (self.tie, 2),
            (self.subnormal_tie, 1),
            (self.subnormal_in, 2),
            (self.subnormal_out, 2),
            (self.overflow, 1),
            (self.large_addend, 2),
        ]
        total = sum(weight for _, weight in classes)
        pick = self.rng.uniform(0, total)
        for generator, weight in classes:
            if pick < weight:
                return generator()
            pick -= weight
        return self.mixed()


def directed_vectors():
    """Hand-picked corners, each worth checking on every run."""
    one = 0x3F80_0000
    two = 0x4000_0000
    half = 0x3F00_0000
    max_normal = 0x7F7F_FFFF
    min_normal = 0x0080_0000
    min_sub = 0x0000_0001
    max_sub = 0x007F_FFFF
    zero = 0
    vectors = []
    for a in (zero, neg(zero), one):
        for b in (zero, neg(zero), one):
            for c in (zero, neg(zero)):
                vectors.append((a, b, c))
    vectors += [
        (one, one, neg(one)),
        (two, half, neg(one)),
        (POS_INF, zero, one),
        (zero, neg(POS_INF), one),
        (POS_INF, one, neg(POS_INF)),
        (POS_INF, one, POS_INF),
        (neg(POS_INF), one, neg(POS_INF)),
        (one, one, POS_INF),
        (QNAN, one, one),
        (one, 0x7F80_0001, one),
        (one, one, 0xFFC0_0001),
        (max_normal, two, zero),
        (max_normal, one, max_normal),
        (max_normal, one, 0x7380_0000),
        (max_normal, one, 0x7300_0000),
        (min_normal, half, zero),
        (min_normal, 0x3F7F_FFFF, zero),
        (min_sub, half, zero),
        (min_sub, 0x3FC0_0000, zero),
        (max_sub, one, min_sub),
        (max_sub, two, zero),
        (min_sub, min_sub, zero),
        (min_sub, min_sub, neg(zero)),
        (neg(min_sub), min_sub, zero),
        (min_sub, min_sub, min_sub),
        (min_normal, neg(one), max_sub),
        (one, 0x3380_0000, one),
        (one, 0x3380_0000, 0x3F80_0001),
        (one, 0x3380_0001, one),
        (one, 0x3400_0000, neg(one)),
    ]
    return vectors
