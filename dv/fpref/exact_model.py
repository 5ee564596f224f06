"""FP add, conversion and rounding on exact rationals, independent of the C reference."""

from fractions import Fraction

from reference import BF16, FP16, FP32, FP64, NX, NV, OF, RDN, RMM, RNE, RTZ, RUP, UF

# exponent bits, fraction bits
LAYOUT = {FP64: (11, 52), FP32: (8, 23), FP16: (5, 10), BF16: (8, 7)}


def pow2(k):
    return Fraction(1 << k) if k >= 0 else Fraction(1, 1 << -k)


class Format:
    def __init__(self, fmt):
        self.exp_bits, self.frac_bits = LAYOUT[fmt]
        self.width = 1 + self.exp_bits + self.frac_bits
        self.bias = (1 << (self.exp_bits - 1)) - 1
        self.emin = 1 - self.bias
        self.emax = self.bias
        self.precision = self.frac_bits + 1
        self.exp_ones = (1 << self.exp_bits) - 1
        self.inf_bits = self.exp_ones << self.frac_bits
        self.nan_bits = self.inf_bits | (1 << (self.frac_bits - 1))
        self.max_finite = (2 - pow2(1 - self.precision)) * pow2(self.emax)

    def sign_bit(self, negative):
        return (1 << (self.width - 1)) if negative else 0


FORMATS = {fmt: Format(fmt) for fmt in LAYOUT}


def floor_log2(value):
    """The e with 2^e <= value < 2^(e+1), for value > 0."""
    e = value.numerator.bit_length() - value.denominator.bit_length()
    if pow2(e) > value:
        e -= 1
    elif pow2(e + 1) <= value:
        e += 1
    return e


# Decoded values: ("nan", signaling), ("inf", negative) or ("num", negative, magnitude)
def decode(fmt, bits, ftz=False):
    f = FORMATS[fmt]
    negative = bool(bits >> (f.width - 1) & 1)
    exponent = bits >> f.frac_bits & f.exp_ones
    fraction = bits & ((1 << f.frac_bits) - 1)
    if exponent == f.exp_ones:
        if fraction == 0:
            return ("inf", negative)
        return ("nan", not fraction >> (f.frac_bits - 1))
    if exponent == 0:
        if ftz:
            return ("num", negative, Fraction(0))
        return ("num", negative, fraction * pow2(f.emin - f.frac_bits))
    return ("num", negative, ((1 << f.frac_bits) + fraction) * pow2(exponent - f.bias - f.frac_bits))


def _round_integer(scaled, negative, rm):
    """scaled >= 0 rounded to an integer in rm, and whether it was exact."""
    whole = scaled.numerator // scaled.denominator
    rest = scaled - whole
    if rest == 0:
        return whole, True
    half = Fraction(1, 2)
    if rm == RNE:
        up = rest > half or (rest == half and whole % 2 == 1)
    elif rm == RTZ:
        up = False
    elif rm == RDN:
        up = negative
    elif rm == RUP:
        up = not negative
    elif rm == RMM:
        up = rest >= half
    else:
        raise ValueError(f"rounding mode {rm}")
    return whole + (1 if up else 0), False


def round_value(fmt, negative, magnitude, rm, ftz=False):
    """Rounds a nonzero exact magnitude. Returns (bits, flags)."""
    f = FORMATS[fmt]
    e = floor_log2(magnitude)
    flags = 0

    # Tiny when the result rounded to full precision with no exponent limit is below 2^emin
    tiny = False
    if e < f.emin:
        step = pow2(e - f.precision + 1)
        units, _ = _round_integer(magnitude / step, negative, rm)
        tiny = units * step < pow2(f.emin)

    step = pow2(max(e, f.emin) - f.precision + 1)
    units, exact = _round_integer(magnitude / step, negative, rm)
    rounded = units * step

    if tiny and ftz:
        return f.sign_bit(negative), UF | NX
    if tiny and not exact:
        flags |= UF
    if not exact:
        flags |= NX

    if rounded > f.max_finite:
        flags |= OF | NX
        to_infinity = rm in (RNE, RMM) or (rm == RDN and negative) or (rm == RUP and not negative)
        if to_infinity:
            return f.sign_bit(negative) | f.inf_bits, flags
        return f.sign_bit(negative) | (f.inf_bits - 1), flags
    return f.sign_bit(negative) | encode_magnitude(fmt, rounded), flags


def encode_magnitude(fmt, value):
    """Bits of a representable magnitude, sign excluded."""
    f = FORMATS[fmt]
    if value == 0:
        return 0
    if value < pow2(f.emin):
        fraction = value / pow2(f.emin - f.frac_bits)
        assert fraction.denominator == 1
        return int(fraction)
    e = floor_log2(value)
    significand = value / pow2(e - f.frac_bits)
    assert significand.denominator == 1
    return ((e + f.bias) << f.frac_bits) | (int(significand) - (1 << f.frac_bits))


def add_decoded(out_fmt, x, y, rm, ftz_out=False):
    f = FORMATS[out_fmt]
    if x[0] == "nan" or y[0] == "nan":
        signaling = (x[0] == "nan" and x[1]) or (y[0] == "nan" and y[1])
        return f.nan_bits, NV if signaling else 0
    if x[0] == "inf" and y[0] == "inf":
        if x[1] != y[1]:
            return f.nan_bits, NV
        return f.sign_bit(x[1]) | f.inf_bits, 0
    if x[0] == "inf" or y[0] == "inf":
        negative = x[1] if x[0] == "inf" else y[1]
        return f.sign_bit(negative) | f.inf_bits, 0

    total = (-x[2] if x[1] else x[2]) + (-y[2] if y[1] else y[2])
    if total == 0:
        if x[2] == 0 and y[2] == 0 and x[1] == y[1]:
            return f.sign_bit(x[1]), 0
        return f.sign_bit(rm == RDN), 0
    return round_value(out_fmt, total < 0, abs(total), rm, ftz_out)


def convert_decoded(out_fmt, x, rm, ftz_out=False):
    f = FORMATS[out_fmt]
    if x[0] == "nan":
        return f.nan_bits, NV if x[1] else 0
    if x[0] == "inf":
        return f.sign_bit(x[1]) | f.inf_bits, 0
    if x[2] == 0:
        return f.sign_bit(x[1]), 0
    return round_value(out_fmt, x[1], x[2], rm, ftz_out)


def add(fmt, rm, ftz, a, b):
    return add_decoded(fmt, decode(fmt, a, ftz), decode(fmt, b, ftz), rm, ftz)


def narrow_add(wide_fmt, narrow_fmt, rm, ftz, a, a_valid, b, b_valid):
    x = decode(wide_fmt, a)
    y = decode(wide_fmt, b)
    if a_valid and b_valid:
        return add_decoded(narrow_fmt, x, y, rm, ftz)
    if a_valid or b_valid:
        return convert_decoded(narrow_fmt, x if a_valid else y, rm, ftz)
    return 0, 0


def min_max(fmt, op, ftz, a, b):
    """minimum, maximum, minimumNumber and maximumNumber (ops 17 to 20)."""
    f = FORMATS[fmt]
    x = decode(fmt, a, ftz)
    y = decode(fmt, b, ftz)
    flags = NV if any(v[0] == "nan" and v[1] for v in (x, y)) else 0
    if x[0] == "nan" or y[0] == "nan":
        if op in (17, 18) or (x[0] == "nan" and y[0] == "nan"):
            return f.nan_bits, flags
        return (flush(fmt, b, ftz) if x[0] == "nan" else flush(fmt, a, ftz)), flags

    def key(v):
        if v[0] == "inf":
            return (Fraction(-1) if v[1] else Fraction(1)) * pow2(f.emax + 2), 0
        value = -v[2] if v[1] else v[2]
        return value, (0 if v[1] else 1)

    pick_x = key(x) <= key(y) if op in (17, 19) else key(x) >= key(y)
    return (flush(fmt, a, ftz) if pick_x else flush(fmt, b, ftz)), flags


def flush(fmt, bits, ftz):
    f = FORMATS[fmt]
    if ftz and (bits >> f.frac_bits & f.exp_ones) == 0:
        return bits & f.sign_bit(True)
    return bits
