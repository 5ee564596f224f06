"""Operand pairs that lean towards the hard cases of an FP add."""

from exact_model import FORMATS


class Values:
    def __init__(self, fmt, rng):
        self.f = FORMATS[fmt]
        self.rng = rng

    # Single values
    def pack(self, negative, exponent, fraction):
        f = self.f
        return (f.sign_bit(negative) | (exponent << f.frac_bits)
                | (fraction & ((1 << f.frac_bits) - 1)))

    def sign(self):
        return self.rng.getrandbits(1) == 1

    def fraction(self):
        f = self.f
        kind = self.rng.randrange(6)
        if kind == 0:
            return 0
        if kind == 1:
            return (1 << f.frac_bits) - 1
        if kind == 2:
            # only a few high bits, so sums land on ties
            keep = self.rng.randrange(1, f.frac_bits + 1)
            return (self.rng.getrandbits(keep) << (f.frac_bits - keep))
        if kind == 3:
            return self.rng.getrandbits(3)
        return self.rng.getrandbits(f.frac_bits)

    def special(self):
        f = self.f
        rng = self.rng
        kind = rng.randrange(10)
        if kind == 0:
            return f.sign_bit(self.sign())
        if kind == 1:
            return f.sign_bit(self.sign()) | f.inf_bits
        if kind == 2:
            return f.sign_bit(self.sign()) | f.nan_bits | rng.getrandbits(f.frac_bits - 1)
        if kind == 3:
            payload = rng.getrandbits(f.frac_bits - 1) or 1
            return f.sign_bit(self.sign()) | f.inf_bits | payload
        if kind == 4:
            return f.sign_bit(self.sign()) | (f.inf_bits - 1)
        if kind == 5:
            return self.pack(self.sign(), 1, 0)
        if kind == 6:
            return self.pack(self.sign(), 0, 1)
        if kind == 7:
            return self.pack(self.sign(), 0, (1 << f.frac_bits) - 1)
        if kind == 8:
            return f.nan_bits
        return self.pack(self.sign(), f.bias, 0)

    def subnormal(self):
        return self.pack(self.sign(), 0, self.fraction() or 1)

    def normal(self, low=1, high=None):
        f = self.f
        high = f.exp_ones - 1 if high is None else high
        return self.pack(self.sign(), self.rng.randint(low, high), self.fraction())

    def uniform(self):
        return self.rng.getrandbits(self.f.width)

    def any(self):
        kind = self.rng.randrange(10)
        if kind < 2:
            return self.special()
        if kind < 4:
            return self.subnormal()
        if kind < 5:
            return self.uniform()
        if kind < 6:
            return self.normal(1, 3)
        if kind < 7:
            return self.normal(self.f.exp_ones - 3)
        return self.normal()

    # Pairs
    def exponent_of(self, bits):
        return bits >> self.f.frac_bits & self.f.exp_ones

    def near(self, a, negate):
        """A value a few exponents below a, so the add rounds, ties or cancels."""
        f = self.f
        rng = self.rng
        exponent = self.exponent_of(a)
        if exponent == f.exp_ones:
            return self.any()
        distance = rng.choice([0, 0, 1, 1, 2, f.precision - 1, f.precision, f.precision + 1,
                               f.precision + 2, rng.randrange(f.precision + 4)])
        below = max(exponent - distance, 0)
        negative = bool(a >> (f.width - 1)) != negate if rng.randrange(4) else self.sign()
        if distance == 0 and rng.randrange(2):
            fraction = (a + rng.randrange(-3, 4)) & ((1 << f.frac_bits) - 1)
        else:
            fraction = self.fraction()
        return self.pack(negative, below, fraction)

    def pair(self):
        rng = self.rng
        kind = rng.randrange(16)
        if kind < 3:
            return self.any(), self.any()
        if kind < 4:
            return self.uniform(), self.uniform()
        if kind < 7:
            a = self.any()
            return a, self.near(a, negate=True)
        if kind < 10:
            a = self.any()
            return a, self.near(a, negate=False)
        if kind < 11:
            return self.normal(self.f.exp_ones - 2), self.normal(self.f.exp_ones - 2)
        if kind < 13:
            return self.subnormal(), rng.choice([self.subnormal(), self.normal(1, 2)])
        if kind < 14:
            a = self.any()
            return a, a ^ self.f.sign_bit(True)
        if kind < 15:
            return self.special(), self.any()
        a = self.any()
        return self.near(a, negate=True), a


class NarrowValues:
    """Wide values whose bits below the narrow precision follow set patterns."""

    def __init__(self, wide, narrow, rng):
        self.wide = FORMATS[wide]
        self.narrow = FORMATS[narrow]
        self.rng = rng
        self.wide_values = Values(wide, rng)
        self.narrow_values = Values(narrow, rng)

    def tail(self, width):
        pattern = self.rng.randrange(7)
        if pattern == 0:
            return 0
        if pattern == 1:
            return 1 << (width - 1)
        if pattern == 2:
            return (1 << (width - 1)) | 1
        if pattern == 3:
            return (1 << (width - 1)) - 1
        if pattern == 4:
            return self.rng.randrange(1, 4)
        return self.rng.getrandbits(width)

    def value(self):
        w, n = self.wide, self.narrow
        rng = self.rng
        kind = rng.randrange(12)
        if kind == 0:
            return self.wide_values.special()
        if kind == 1:
            return self.wide_values.any()
        exponent = rng.choice([
            rng.randint(n.emin - n.frac_bits - 3, n.emax + 1),
            rng.randint(n.emin - n.frac_bits - 3, n.emin + 1),
            rng.randint(n.emax - 1, n.emax + 1),
            rng.randint(-3, 3),
        ])
        high = self.narrow_values.fraction()
        spare = w.frac_bits - n.frac_bits
        fraction = (high << spare) | self.tail(spare)
        if exponent < w.emin:
            return w.sign_bit(self.narrow_values.sign()) | (fraction >> (w.emin - exponent))
        return (w.sign_bit(self.narrow_values.sign()) | ((exponent + w.bias) << w.frac_bits)
                | fraction)

    def companion(self, a):
        """Something to add to a: a small tail, a near cancel or an unrelated value."""
        w = self.wide
        rng = self.rng
        kind = rng.randrange(6)
        if kind == 0:
            return self.value()
        if kind == 1:
            return self.wide_values.near(a, negate=True)
        if kind == 2:
            return self.wide_values.near(a, negate=False)
        exponent = (a >> w.frac_bits) & w.exp_ones
        if exponent in (0, w.exp_ones):
            return self.value()
        below = max(exponent - rng.randint(self.narrow.precision, w.precision + 8), 0)
        return self.wide_values.pack(self.narrow_values.sign(), below,
                                     self.wide_values.fraction())


def edge_values(fmt):
    f = FORMATS[fmt]
    one = f.bias << f.frac_bits
    top_frac = (1 << f.frac_bits) - 1
    positive = [
        0, 1, 2, 3, top_frac, top_frac - 1, 1 << (f.frac_bits - 1),
        1 << f.frac_bits, (1 << f.frac_bits) + 1, (2 << f.frac_bits) - 1,
        one, one + 1, one - 1, one + top_frac,
        (f.bias - f.precision) << f.frac_bits, (f.bias - f.precision + 1) << f.frac_bits,
        ((f.bias - f.precision) << f.frac_bits) | 1,
        f.inf_bits - 1, f.inf_bits - 2, (f.exp_ones - 1) << f.frac_bits,
        f.inf_bits, f.nan_bits, f.nan_bits | 1, f.inf_bits | 1,
        f.inf_bits | (1 << (f.frac_bits - 1)) - 1,
    ]
    return positive + [value | f.sign_bit(True) for value in positive]
