#!/usr/bin/env python3
"""Median BF16 error of accumulate mode against direct adds, from an acc_bf16_accuracy dump."""

import argparse
import statistics
import sys
from fractions import Fraction

MASK32 = 0xFFFF_FFFF
TARGET_RATIO = 4.0
# Every BF16 value is an integer multiple of 2^-133
SCALE_BITS = 133


def xorshift(state):
    state ^= (state << 13) & MASK32
    state ^= state >> 17
    state ^= (state << 5) & MASK32
    return state


def bf16_scaled(bits):
    """BF16 value times 2^133 as an integer, or None for infinities and NaNs."""
    sign = -1 if bits & 0x8000 else 1
    exponent = (bits >> 7) & 0xFF
    fraction = bits & 0x7F
    if exponent == 0xFF:
        return None
    if exponent == 0:
        return sign * fraction
    return sign * ((0x80 | fraction) << (exponent - 1))


def exact_sum(seed, count, mixed):
    """Rebuilds the terms the testbench drew and sums them exactly."""
    state = seed
    xorshift_count = xorshift(state)
    state = xorshift(xorshift_count)
    if 64 + xorshift_count % 4033 != count or (state & 1) != mixed:
        raise ValueError(f"seed {seed:08x} does not give {count} terms")
    total = 0
    for _ in range(count):
        state = xorshift(state)
        exponent = 127 - (state >> 7) % 8
        sign = (state >> 10) & 1 if mixed else 0
        total += bf16_scaled((sign << 15) | (exponent << 7) | (state & 0x7F))
    return Fraction(total, 1 << SCALE_BITS)


def bf16_ulp(value):
    """Spacing of BF16 values at the magnitude of value."""
    magnitude = abs(value)
    if magnitude < Fraction(1, 1 << 126):
        return Fraction(1, 1 << SCALE_BITS)
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    return Fraction(2) ** (exponent - 7)


def error_ulps(bits, exact):
    scaled = bf16_scaled(bits)
    if scaled is None:
        return float("inf")
    return float(abs(Fraction(scaled, 1 << SCALE_BITS) - exact) / bf16_ulp(exact))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump")
    parser.add_argument("--expect", type=int, required=True, help="reductions the run must hold")
    args = parser.parse_args()

    direct_errors = []
    acc_errors = []
    seen = set()
    with open(args.dump) as dump:
        for row in dump:
            index, seed, count, mixed, direct, acc = row.split()
            exact = exact_sum(int(seed, 16), int(count), int(mixed))
            direct_errors.append(error_ulps(int(direct, 16), exact))
            acc_errors.append(error_ulps(int(acc, 16), exact))
            seen.add(int(index))

    # A short or repeated dump must not pass
    if len(seen) != args.expect or len(acc_errors) != args.expect:
        print(f"TARGET bf16_acc_error_ratio 0.000 {TARGET_RATIO:.3f} FAIL")
        print(f"FAIL: {len(seen)} distinct reductions in the dump, expected {args.expect}")
        return 1

    direct_median = statistics.median(direct_errors)
    acc_median = statistics.median(acc_errors)
    ratio = direct_median / acc_median if acc_median > 0 else float("inf")
    passed = ratio >= TARGET_RATIO
    print(f"{args.expect} reductions: median error {direct_median:.3f} ulp direct, "
          f"{acc_median:.3f} ulp accumulated, worst {max(direct_errors):.1f} and "
          f"{max(acc_errors):.3f} ulp")
    print(f"TARGET bf16_acc_error_ratio {ratio:.3f} {TARGET_RATIO:.3f} "
          f"{'PASS' if passed else 'FAIL'}")
    if not passed:
        print(f"FAIL: accumulate mode is {ratio:.2f} times better, needs {TARGET_RATIO:.0f}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
