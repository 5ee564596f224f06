"""The narrowing add done in softfloatpy by rounding to odd in a wider format, then converting."""

import softfloatpy as sf

from reference import BF16, FP16, FP32, FP64, NV

BYTES = {FP64: 8, FP32: 4}


def _value(cls, bits, size):
    return cls.from_bytes(bits.to_bytes(size, "big"))


def _bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def _odd(value, cls):
    """Sets the lowest bit when the last operation was inexact."""
    if sf.get_exception_flags() & sf.ExceptionFlag.INEXACT:
        raw = value.to_bytes()
        return cls.from_bytes(raw[:-1] + bytes([raw[-1] | 1]))
    return value


def odd_round_narrow_add(wide, narrow, rm, a, b):
    # Widening an sNaN raises invalid, as the add would
    sf.set_exception_flags(0)
    if wide == FP64:
        x = sf.f64_to_f128(_value(sf.Float64, a, 8))
        y = sf.f64_to_f128(_value(sf.Float64, b, 8))
        add, big = sf.f128_add, sf.Float128
    else:
        x = sf.f32_to_f64(_value(sf.Float32, a, 4))
        y = sf.f32_to_f64(_value(sf.Float32, b, 4))
        add, big = sf.f64_add, sf.Float64
    sf.set_rounding_mode(sf.RoundingMode.MIN_MAG)
    total = add(x, y)
    invalid = int(sf.get_exception_flags()) & NV
    is_zero = _bits(total) & ~(1 << (8 * len(total.to_bytes()) - 1)) == 0
    if is_zero:
        # An exact zero takes its sign from the line's rounding mode
        sf.set_rounding_mode(sf.RoundingMode(rm))
        total = add(x, y)
    else:
        total = _odd(total, big)

    if narrow == BF16:
        # Rounding to odd twice equals rounding to odd once at the narrower width
        sf.set_exception_flags(0)
        total = _odd(sf.f64_to_f32(total), sf.Float32)
        if sf.get_exception_flags() & sf.ExceptionFlag.OVERFLOW:
            # FP32 saturates here at 2^128, which BF16 cannot reach either, so we
            # give the BF16 overflow result directly
            flags = int(sf.ExceptionFlag.OVERFLOW | sf.ExceptionFlag.INEXACT) | invalid
            return _bf16_overflow(_bits(total) >> 31, rm), flags

    sf.set_rounding_mode(sf.RoundingMode(rm))
    sf.set_exception_flags(0)
    if narrow == FP32:
        result = sf.f128_to_f32(total)
    elif narrow == FP16:
        result = sf.f64_to_f16(total)
    else:
        result = sf.f32_to_bf16(total)
    flags = int(sf.get_exception_flags()) | invalid
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    return _bits(result), flags


def _bf16_overflow(negative, rm):
    to_infinity = rm in (0, 4) or (rm == 2 and negative) or (rm == 3 and not negative)
    return (negative << 15) | (0x7F80 if to_infinity else 0x7F7F)
