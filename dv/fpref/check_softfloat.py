#!/usr/bin/env python3
"""FP16, FP32 and FP64 add of the C reference against softfloatpy, bit for bit with flags."""

import argparse
import itertools
import multiprocessing
import random
import sys

import softfloatpy as sf

from reference import FADD, FORMAT_NAMES, FP16, FP32, FP64, MODE_NAMES, Reference, flag_text
from stimulus import Values, edge_values

SOFT = {
    FP16: (sf.Float16, sf.f16_add, 2),
    FP32: (sf.Float32, sf.f32_add, 4),
    FP64: (sf.Float64, sf.f64_add, 8),
}
REPORT_LIMIT = 5


def soft_value(fmt, bits):
    cls, _, size = SOFT[fmt]
    return cls.from_bytes(bits.to_bytes(size, "big"))


def soft_bits(value):
    return int.from_bytes(value.to_bytes(), "big")


# The build must match the one the specification records
def check_build():
    problems = []
    if sf.get_tininess_mode() != sf.TininessMode.AFTER_ROUNDING:
        problems.append("tininess is not detected after rounding")
    flag_bits = [sf.ExceptionFlag.INEXACT, sf.ExceptionFlag.UNDERFLOW, sf.ExceptionFlag.OVERFLOW,
                 sf.ExceptionFlag.INFINITE, sf.ExceptionFlag.INVALID]
    if [int(bit) for bit in flag_bits] != [1, 2, 4, 8, 16]:
        problems.append("flag bits differ from the reference's")
    if [int(mode) for mode in (sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG,
                               sf.RoundingMode.MIN, sf.RoundingMode.MAX,
                               sf.RoundingMode.NEAR_MAX_MAG)] != [0, 1, 2, 3, 4]:
        problems.append("rounding mode numbers differ from the reference's")

    probes = [
        (FP32, 0x7F800001, 0x3F800000, 0, 0x7FC00000, 16),
        (FP32, 0xFFC12345, 0x3F800000, 0, 0x7FC00000, 0),
        (FP32, 0x7FC00001, 0x7F800002, 0, 0x7FC00000, 16),
        (FP16, 0x7C01, 0x3C00, 0, 0x7E00, 16),
        (FP64, 0x7FF0000000000000, 0xFFF0000000000000, 0, 0x7FF8000000000000, 16),
        (FP32, 0x3F800000, 0xBF800000, 2, 0x80000000, 0),
        (FP32, 0x00800000, 0x80000001, 0, 0x007FFFFF, 0),
    ]
    for fmt, a, b, rm, expected, flags in probes:
        sf.set_rounding_mode(sf.RoundingMode(rm))
        sf.set_exception_flags(0)
        result = soft_bits(SOFT[fmt][1](soft_value(fmt, a), soft_value(fmt, b)))
        raised = int(sf.get_exception_flags())
        if (result, raised) != (expected, flags):
            problems.append(f"probe {FORMAT_NAMES[fmt]} {a:#x} + {b:#x}: {result:#x} {raised}")
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    return problems


def compare(job):
    fmt, seed, count, edges, library = job
    rng = random.Random(seed)
    ref = Reference(library)
    values = Values(fmt, rng)
    pairs = [values.pair() for _ in range(count)]
    if edges:
        pairs += list(itertools.product(edge_values(fmt), repeat=2))
    a_bits = [a for a, _ in pairs]
    b_bits = [b for _, b in pairs]
    a_soft = [soft_value(fmt, a) for a in a_bits]
    b_soft = [soft_value(fmt, b) for b in b_bits]
    soft_add = SOFT[fmt][1]
    set_flags = sf.set_exception_flags
    get_flags = sf.get_exception_flags
    from_bytes = int.from_bytes

    checked = 0
    reports = []
    mismatches = 0
    for rm in MODE_NAMES:
        results, flags = ref.op_array(FADD, fmt, rm, 0, a_bits, b_bits)
        sf.set_rounding_mode(sf.RoundingMode(rm))
        for i in range(len(pairs)):
            set_flags(0)
            value = soft_add(a_soft[i], b_soft[i])
            expected = from_bytes(value.to_bytes(), "big")
            raised = get_flags()
            if expected != results[i] or raised != flags[i]:
                mismatches += 1
                if len(reports) < REPORT_LIMIT:
                    reports.append(
                        f"{FORMAT_NAMES[fmt]} {MODE_NAMES[rm]} {a_bits[i]:#x} + {b_bits[i]:#x}: "
                        f"reference {results[i]:#x} {flag_text(flags[i])}, "
                        f"softfloat {expected:#x} {flag_text(raised)}"
                    )
        checked += len(pairs)
    return fmt, len(pairs), checked, mismatches, reports


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", default=None)
    parser.add_argument("--pairs", type=int, default=1_000_000)
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    problems = check_build()
    for problem in problems:
        print(f"softfloatpy build: {problem}")
    if problems:
        return 1

    # Each format's pairs are split into chunks so that every process stays busy
    chunks = 8
    jobs = []
    for fmt in (FP16, FP32, FP64):
        for chunk in range(chunks):
            share = args.pairs // chunks + (1 if chunk < args.pairs % chunks else 0)
            jobs.append((fmt, args.seed * 1000 + fmt * 100 + chunk, share, chunk == 0, args.lib))

    totals = {}
    failed = False
    with multiprocessing.Pool(args.processes) as pool:
        for fmt, pairs, checked, mismatches, reports in pool.imap_unordered(compare, jobs):
            total = totals.setdefault(fmt, [0, 0, 0])
            total[0] += pairs
            total[1] += checked
            total[2] += mismatches
            for line in reports:
                print(f"MISMATCH {line}")
    for fmt, (pairs, checked, mismatches) in sorted(totals.items()):
        print(f"softfloat add {FORMAT_NAMES[fmt]}: {pairs} pairs in 5 modes, {checked} results, "
              f"{mismatches} mismatches")
        failed |= mismatches != 0
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
