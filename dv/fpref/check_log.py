#!/usr/bin/env python3
"""FP results of the top-level replays against softfloatpy and exact rationals."""

import argparse
import collections
import functools
import importlib.metadata
import multiprocessing
import pathlib
import re
import sys

try:
    import softfloatpy as sf
except ImportError:
    sys.exit("check_log: softfloatpy missing (make FPREF_PYTHON=<python with softfloatpy>)")

import exact_model
from check_softfloat import SOFT, check_build, soft_bits, soft_value
from odd_rounding import odd_round_narrow_add
from reference import (BF16, FADD, FMAX, FMAXNUM, FMIN, FMINNUM, FORMAT_NAMES, FP16, FP32, FP64,
                       MODE_NAMES, NV, NX, RNE, UF, flag_text)

FORMATS = {"FMT_FP64": FP64, "FMT_FP32": FP32, "FMT_FP16": FP16, "FMT_BF16": BF16}
MODES = {f"RM_{name}": rm for rm, name in MODE_NAMES.items()}
OPS = {"OP_FADD": FADD, "OP_FMIN": FMIN, "OP_FMAX": FMAX, "OP_FMINNUM": FMINNUM,
       "OP_FMAXNUM": FMAXNUM}
WIDE = {FP32: FP64, FP16: FP32, BF16: FP32}
REPORT_LIMIT = 10

# Log lines as the model writes them, values in hex without a prefix
HEX = r"([0-9a-f]+)"
HEADER = re.compile(r"^fplog (\S+) ([FI]) (\d+)$")
END = re.compile(r"^end (\d+)$")
OP_LINE = re.compile(rf"^(op|part|tree) (OP_\w+) (FMT_\w+) (RM_\w+) ([01]) {HEX} {HEX} {HEX} {HEX}$")
WIDEN_LINE = re.compile(rf"^widen (FMT_\w+) ([01]) {HEX} {HEX}$")
NARROW_LINE = re.compile(
    rf"^narrow (FMT_\w+) (FMT_\w+) (RM_\w+) ([01]) {HEX} ([01]) {HEX} ([01]) {HEX} {HEX}$")

COMPARE = {
    FP16: (sf.f16_is_nan, sf.f16_is_signaling_nan, sf.f16_lt_quiet, sf.f16_eq),
    FP32: (sf.f32_is_nan, sf.f32_is_signaling_nan, sf.f32_lt_quiet, sf.f32_eq),
    FP64: (sf.f64_is_nan, sf.f64_is_signaling_nan, sf.f64_lt_quiet, sf.f64_eq),
}
CONVERT = {(FP64, FP32): sf.f64_to_f32, (FP32, FP16): sf.f32_to_f16}


def is_subnormal(fmt, bits):
    layout = exact_model.FORMATS[fmt]
    return bits >> layout.frac_bits & layout.exp_ones == 0 and bits & (layout.inf_bits - 1) != 0


def flush_input(fmt, bits):
    layout = exact_model.FORMATS[fmt]
    return bits & layout.sign_bit(True) if is_subnormal(fmt, bits) else bits


# softfloatpy has no flush-to-zero. A result is tiny after rounding exactly when SoftFloat
# raised underflow (tiny and inexact) or returned a subnormal (tiny and exact).
def flush_result(fmt, bits, flags):
    if flags & UF or is_subnormal(fmt, bits):
        return bits & exact_model.FORMATS[fmt].sign_bit(True), UF | NX
    return bits, flags


def soft_call(rm, function, *values):
    sf.set_rounding_mode(sf.RoundingMode(rm))
    sf.set_exception_flags(0)
    result = soft_bits(function(*values))
    flags = int(sf.get_exception_flags())
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    return result, flags


def soft_add(fmt, rm, ftz, a, b):
    if ftz:
        a, b = flush_input(fmt, a), flush_input(fmt, b)
    result, flags = soft_call(rm, SOFT[fmt][1], soft_value(fmt, a), soft_value(fmt, b))
    return flush_result(fmt, result, flags) if ftz else (result, flags)


# IEEE 754-2019 minimum, maximum and the Number forms on softfloatpy's compares
def soft_min_max(fmt, op, ftz, a, b):
    if ftz:
        a, b = flush_input(fmt, a), flush_input(fmt, b)
    is_nan, is_signaling, less, equal = COMPARE[fmt]
    x, y = soft_value(fmt, a), soft_value(fmt, b)
    flags = NV if is_signaling(x) or is_signaling(y) else 0
    if is_nan(x) or is_nan(y):
        if op in (FMIN, FMAX) or (is_nan(x) and is_nan(y)):
            return exact_model.FORMATS[fmt].nan_bits, flags
        return (b if is_nan(x) else a), flags
    sign = exact_model.FORMATS[fmt].sign_bit(True)
    if equal(x, y):
        a_below = bool(a & sign) and not b & sign
    else:
        a_below = less(x, y)
    return (a if a_below == (op in (FMIN, FMINNUM)) else b), flags


def soft_narrow(wide, narrow, rm, ftz, a, a_valid, b, b_valid):
    if a_valid and b_valid:
        result, flags = odd_round_narrow_add(wide, narrow, rm, a, b)
    elif a_valid or b_valid:
        value = soft_value(wide, a if a_valid else b)
        result, flags = soft_call(rm, CONVERT[(wide, narrow)], value)
    else:
        return 0, 0
    return flush_result(narrow, result, flags) if ftz else (result, flags)


# Expected values of one record, as (check, format, mode, expected) rows
@functools.lru_cache(maxsize=200_000)
def expectations(record):
    kind = record[0]
    if kind == "widen":
        _, fmt, ftz, x = record
        return [("exact", fmt, None, exact_model.decode(fmt, x, ftz))]
    if kind == "narrow":
        _, wide, narrow, rm, ftz, a, av, b, bv = record
        rows = [("exact", narrow, rm, exact_model.narrow_add(wide, narrow, rm, ftz, a, av, b, bv))]
        if narrow != BF16:
            rows.append(("softfloat", narrow, rm, soft_narrow(wide, narrow, rm, ftz, a, av, b, bv)))
        return rows
    _, op, fmt, rm, ftz, a, b = record
    if op == FADD and fmt == BF16:
        return [("exact", fmt, rm, exact_model.add(fmt, rm, ftz, a, b))]
    if op == FADD:
        return [("softfloat", fmt, rm, soft_add(fmt, rm, ftz, a, b))]
    if fmt == BF16:
        return [("exact", fmt, None, exact_model.min_max(fmt, op, ftz, a, b))]
    return [("softfloat", fmt, None, soft_min_max(fmt, op, ftz, a, b))]


def parse(line):
    """One record and its logged result, or None for a line that does not parse."""
    match = OP_LINE.match(line)
    if match:
        kind, op, fmt, rm, ftz, a, b, result, flags = match.groups()
        if op not in OPS or fmt not in FORMATS or rm not in MODES:
            return None
        record = ("op", OPS[op], FORMATS[fmt], MODES[rm], int(ftz), int(a, 16), int(b, 16))
        # Partial and tree adds are always wide, round to nearest even and never flush
        if kind != "op" and not (record[1] == FADD and record[2] in (FP32, FP64)
                                 and record[3:5] == (RNE, 0)):
            return None
        return kind, record, (int(result, 16), int(flags, 16))
    match = WIDEN_LINE.match(line)
    if match:
        fmt, ftz, x, result = match.groups()
        if fmt not in FORMATS or FORMATS[fmt] == FP64:
            return None
        fmt = FORMATS[fmt]
        record = ("widen", fmt, int(ftz), int(x, 16))
        return "widen", record, exact_model.decode(WIDE[fmt], int(result, 16))
    match = NARROW_LINE.match(line)
    if match:
        wide, narrow, rm, ftz, a, av, b, bv, result, flags = match.groups()
        if wide not in FORMATS or narrow not in FORMATS or rm not in MODES:
            return None
        wide, narrow = FORMATS[wide], FORMATS[narrow]
        if WIDE.get(narrow) != wide:
            return None
        record = ("narrow", wide, narrow, MODES[rm], int(ftz), int(a, 16), int(av), int(b, 16),
                  int(bv))
        return "narrow", record, (int(result, 16), int(flags, 16))
    return None


def fits(record):
    width = exact_model.FORMATS
    if record[0] == "op":
        return all(value < 1 << width[record[2]].width for value in record[5:7])
    if record[0] == "widen":
        return record[3] < 1 << width[record[1]].width
    return all(value < 1 << width[record[1]].width for value in (record[5], record[7]))


def describe(record):
    if record[0] == "widen":
        return f"widen {FORMAT_NAMES[record[1]]} ftz {record[2]} {record[3]:#x}"
    if record[0] == "narrow":
        _, wide, narrow, rm, ftz, a, av, b, bv = record
        return (f"narrow {FORMAT_NAMES[wide]} to {FORMAT_NAMES[narrow]} {MODE_NAMES[rm]} ftz {ftz} "
                f"{a:#x}/{av} + {b:#x}/{bv}")
    _, op, fmt, rm, ftz, a, b = record
    name = {FADD: "add", FMIN: "min", FMAX: "max", FMINNUM: "minnum", FMAXNUM: "maxnum"}[op]
    return f"{name} {FORMAT_NAMES[fmt]} {MODE_NAMES[rm]} ftz {ftz} {a:#x}, {b:#x}"


def show(value):
    if isinstance(value[0], str):
        return "(" + ", ".join(str(part) for part in value) + ")"
    return f"{value[0]:#x} {flag_text(value[1])}"


def check_file(path):
    counts = collections.Counter()
    reports = []
    problems = []
    flushing = 0
    lines = path.read_text().splitlines()
    if not lines or not HEADER.match(lines[0]):
        return counts, reports, [f"{path.name}: no header line"]
    if len(lines) < 2 or not END.match(lines[-1]):
        return counts, reports, [f"{path.name}: no end line (run cut short)"]
    body = lines[1:-1]
    if int(END.match(lines[-1]).group(1)) != len(body):
        problems.append(f"{path.name}: end line counts {END.match(lines[-1]).group(1)} lines, "
                        f"file has {len(body)}")

    for number, line in enumerate(body, 2):
        parsed = parse(line)
        if parsed is None or not fits(parsed[1]):
            problems.append(f"{path.name}:{number}: unparsed line: {line}")
            continue
        kind, record, logged = parsed
        if record[0] != "widen" and record[4] or record[0] == "widen" and record[2]:
            flushing += 1
        if kind == "op":
            kind = "add" if record[1] == FADD else "minmax"
        for check, fmt, rm, expected in expectations(record):
            mode = MODE_NAMES[rm] if rm is not None else "-"
            key = (check, kind, FORMAT_NAMES[fmt], mode)
            counts[key + ("checked",)] += 1
            if logged != expected:
                counts[key + ("mismatch",)] += 1
                if len(reports) < REPORT_LIMIT:
                    reports.append(f"{path.name}:{number} {describe(record)}: logged "
                                   f"{show(logged)}, {check} {show(expected)}")
    counts[("ftz",)] = flushing
    return counts, reports, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("logs", nargs="+", type=pathlib.Path,
                        help="log files or folders of them (*.txt)")
    parser.add_argument("--processes", type=int, default=2)
    args = parser.parse_args()

    problems = check_build()
    for problem in problems:
        print(f"check_log: softfloatpy build: {problem}")
    if problems:
        return 1
    print(f"check_log: softfloatpy {importlib.metadata.version('softfloatpy')}, RISC-V "
          "specialization (canonical NaN, no payloads), tininess after rounding")

    files = []
    for path in args.logs:
        if not path.exists():
            print(f"check_log: FAIL {path} missing")
            return 1
        files += sorted(path.glob("*.txt")) if path.is_dir() else [path]
    if not files:
        print("check_log: FAIL no log files")
        return 1

    counts = collections.Counter()
    reports = []
    problems = []
    with multiprocessing.Pool(args.processes) as pool:
        for file_counts, file_reports, file_problems in pool.imap_unordered(check_file, files):
            counts += file_counts
            reports += file_reports
            problems += file_problems

    for line in reports[:REPORT_LIMIT]:
        print(f"MISMATCH {line}")
    for line in problems[:REPORT_LIMIT]:
        print(f"ERROR {line}")

    # One line per check, source and format, with the count of each rounding mode
    rows = collections.defaultdict(dict)
    wrong = collections.Counter()
    for key, value in counts.items():
        if len(key) == 1:
            continue
        if key[4] == "checked":
            rows[key[:3]][key[3]] = value
        else:
            wrong[key[:3]] += value
    for row in sorted(rows):
        modes = " ".join(f"{mode} {rows[row][mode]}" for mode in ["-", *MODE_NAMES.values()]
                         if mode in rows[row])
        print(f"check_log: {row[0]:9} {row[1]:6} {row[2]}  {modes}  ({wrong[row]} mismatches)")
    total = sum(sum(modes.values()) for modes in rows.values())
    mismatches = sum(wrong.values())

    failed = mismatches != 0 or problems != [] or total == 0
    print(f"check_log: {'FAIL' if failed else 'PASS'} {len(files)} logs, {total} checks "
          f"({counts[('ftz',)]} lines with FTZ), {mismatches} mismatches, "
          f"{len(problems)} bad lines or files")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
