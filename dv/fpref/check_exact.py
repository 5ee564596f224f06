#!/usr/bin/env python3
"""BF16 add, flush-to-zero, min and max, widening and the narrowing add against exact rationals."""

import argparse
import itertools
import multiprocessing
import random
import sys

import exact_model
from reference import (BF16, FADD, FMAX, FMAXNUM, FMIN, FMINNUM, FORMAT_NAMES, FP16, FP32, FP64,
                       MODE_NAMES, OP_NAMES, Reference, flag_text)
from stimulus import NarrowValues, Values, edge_values

REPORT_LIMIT = 5
NARROW_PAIRS = ((FP64, FP32), (FP32, FP16), (FP32, BF16))


class Tally:
    def __init__(self, name):
        self.name = name
        self.checked = 0
        self.mismatches = 0
        self.reports = []

    def check(self, got, expected, describe):
        self.checked += 1
        if got != expected:
            self.mismatches += 1
            if len(self.reports) < REPORT_LIMIT:
                self.reports.append(
                    f"{describe()}: reference {got[0]:#x} {flag_text(got[1])}, "
                    f"expected {expected[0]:#x} {flag_text(expected[1])}"
                )


# Add in one format, ftz off and on
def check_add(job):
    fmt, ftz, seed, count, edges, library = job
    ref = Reference(library)
    rng = random.Random(seed)
    values = Values(fmt, rng)
    pairs = [values.pair() for _ in range(count)]
    if ftz:
        pairs = [(values.subnormal(), b) if i % 3 == 0 else (a, b) for i, (a, b) in enumerate(pairs)]
    if edges:
        pairs += list(itertools.product(edge_values(fmt), repeat=2))
    a_bits = [a for a, _ in pairs]
    b_bits = [b for _, b in pairs]
    tally = Tally(f"add {FORMAT_NAMES[fmt]} ftz {ftz}")
    for rm in MODE_NAMES:
        results, flags = ref.op_array(FADD, fmt, rm, ftz, a_bits, b_bits)
        for i, (a, b) in enumerate(pairs):
            tally.check((results[i], flags[i]), exact_model.add(fmt, rm, ftz, a, b),
                        lambda: f"{FORMAT_NAMES[fmt]} {MODE_NAMES[rm]} ftz {ftz} {a:#x} + {b:#x}")
    return tally


# Min and max, ftz off and on
def check_min_max(job):
    fmt, seed, count, library = job
    ref = Reference(library)
    rng = random.Random(seed)
    values = Values(fmt, rng)
    pairs = [values.pair() for _ in range(count)]
    pairs += list(itertools.product(edge_values(fmt), repeat=2))
    a_bits = [a for a, _ in pairs]
    b_bits = [b for _, b in pairs]
    tally = Tally(f"min and max {FORMAT_NAMES[fmt]}")
    for op, ftz in itertools.product((FMIN, FMAX, FMINNUM, FMAXNUM), (0, 1)):
        rm = rng.randrange(5)
        results, flags = ref.op_array(op, fmt, rm, ftz, a_bits, b_bits)
        for i, (a, b) in enumerate(pairs):
            tally.check((results[i], flags[i]), exact_model.min_max(fmt, op, ftz, a, b),
                        lambda: f"{OP_NAMES[op]} {FORMAT_NAMES[fmt]} ftz {ftz} {a:#x}, {b:#x}")
    return tally


# Widening of every FP16 and BF16 value and of FP32 samples
def check_widen(job):
    fmt, seed, count, library = job
    ref = Reference(library)
    wide = FP64 if fmt == FP32 else FP32
    if fmt == FP32:
        rng = random.Random(seed)
        values = Values(fmt, rng)
        inputs = edge_values(fmt) + [values.any() for _ in range(count)]
    else:
        inputs = list(range(1 << 16))
    tally = Tally(f"widen {FORMAT_NAMES[fmt]}")
    for ftz in (0, 1):
        results = ref.widen_array(fmt, ftz, inputs)
        for x, got in zip(inputs, results):
            narrow = exact_model.decode(fmt, x, ftz)
            widened = exact_model.decode(wide, got)
            tally.check((int(narrow == widened), 0), (1, 0),
                        lambda: f"widen {FORMAT_NAMES[fmt]} ftz {ftz} {x:#x} to {got:#x}")
    return tally


def spec_narrow_cases():
    return [
        (FP64, FP32, 0x3FF0000010000000, 0x0370000000000000),
        (FP64, FP32, 0x380FFFFFFFFFFFFF, 0),
        (FP32, FP16, 0x387FF000, 0),
        (FP32, BF16, 0x7F800001, 0),
    ]


def check_narrow(job):
    wide, narrow, seed, count, library = job
    import softfloatpy  # noqa: F401 (fails early if the package is missing)
    from odd_rounding import odd_round_narrow_add

    ref = Reference(library)
    rng = random.Random(seed)
    stimulus = NarrowValues(wide, narrow, rng)
    rows = []
    for _ in range(count):
        a = stimulus.value()
        b = stimulus.companion(a)
        if rng.randrange(2):
            a, b = b, a
        valid = rng.choice([(1, 1)] * 6 + [(1, 0), (0, 1), (0, 0)])
        rows.append((a, valid[0], b, valid[1]))
    for w, n, a, b in spec_narrow_cases():
        if (w, n) == (wide, narrow):
            rows += [(a, 1, b, 1), (a, 1, 0, 0), (0, 0, a, 1), (b, 1, a, 1)]
    for a, b in itertools.product(edge_values(wide)[::3], repeat=2):
        rows.append((a, 1, b, 1))

    tally = Tally(f"narrow {FORMAT_NAMES[wide]} to {FORMAT_NAMES[narrow]}")
    a_bits = [r[0] for r in rows]
    a_valid = [r[1] for r in rows]
    b_bits = [r[2] for r in rows]
    b_valid = [r[3] for r in rows]
    for rm, ftz in itertools.product(MODE_NAMES, (0, 1)):
        results, flags = ref.narrow_add_array(wide, narrow, rm, ftz, a_bits, a_valid, b_bits,
                                              b_valid)
        for i, (a, av, b, bv) in enumerate(rows):
            def describe():
                return (f"narrow {FORMAT_NAMES[wide]}->{FORMAT_NAMES[narrow]} {MODE_NAMES[rm]} "
                        f"ftz {ftz} {a:#x}/{av} + {b:#x}/{bv}")

            got = (results[i], flags[i])
            tally.check(got, exact_model.narrow_add(wide, narrow, rm, ftz, a, av, b, bv),
                        describe)
            if not ftz and av and bv:
                tally.check(got, odd_round_narrow_add(wide, narrow, rm, a, b),
                            lambda: describe() + " (odd rounding)")
    return tally


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", default=None)
    parser.add_argument("--pairs", type=int, default=60_000)
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    count = args.pairs
    seed = args.seed * 1000

    jobs = []
    for chunk in range(4):
        jobs.append((check_add, (BF16, 0, seed + chunk, count // 4, chunk == 0, args.lib)))
        jobs.append((check_add, (BF16, 1, seed + 10 + chunk, count // 4, chunk == 0, args.lib)))
    for fmt in (FP64, FP32, FP16):
        jobs.append((check_add, (fmt, 1, seed + 20 + fmt, count // 6, True, args.lib)))
    for fmt in (FP64, FP32, FP16, BF16):
        jobs.append((check_min_max, (fmt, seed + 30 + fmt, count // 4, args.lib)))
    for fmt in (FP32, FP16, BF16):
        jobs.append((check_widen, (fmt, seed + 40 + fmt, count, args.lib)))
    for index, (wide, narrow) in enumerate(NARROW_PAIRS):
        for chunk in range(2):
            jobs.append((check_narrow, (wide, narrow, seed + 50 + 2 * index + chunk, count // 4,
                                        args.lib)))

    merged = {}
    with multiprocessing.Pool(args.processes) as pool:
        for tally in pool.imap_unordered(run_job, jobs):
            total = merged.setdefault(tally.name, Tally(tally.name))
            total.checked += tally.checked
            total.mismatches += tally.mismatches
            total.reports += tally.reports
    failed = False
    for name, tally in sorted(merged.items()):
        for line in tally.reports[:REPORT_LIMIT]:
            print(f"MISMATCH {line}")
        print(f"exact {name}: {tally.checked} results, {tally.mismatches} mismatches")
        failed |= tally.mismatches != 0 or tally.checked == 0
    return 1 if failed else 0


def run_job(job):
    function, arguments = job
    return function(arguments)


if __name__ == "__main__":
    sys.exit(main())
