#!/usr/bin/env python3
"""Written min, max, flush-to-zero and narrowing cases against the C reference and the exact model."""

import argparse
import pathlib
import sys

import exact_model
from odd_rounding import odd_round_narrow_add
from reference import FORMAT_NAMES, MODE_NAMES, NV, NX, OF, OP_NAMES, UF, Reference, flag_text

ROOT = pathlib.Path(__file__).resolve().parents[2]
CASES = ROOT / "dv/tests/cases"
FORMATS = {name: fmt for fmt, name in FORMAT_NAMES.items()}
MODES = {name: rm for rm, name in MODE_NAMES.items()}
OPS = {name: op for op, name in OP_NAMES.items()}
FLAGS = {"NV": NV, "OF": OF, "UF": UF, "NX": NX}


def parse_flags(text):
    if text == "-":
        return 0
    return sum(FLAGS[name] for name in text.split("+"))


def rows(path):
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if line:
            yield number, line.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", default=None)
    args = parser.parse_args()
    ref = Reference(args.lib)
    checked = 0
    failures = []

    def expect(where, got, written, model):
        nonlocal checked
        checked += 1
        if got != written or model != written:
            failures.append(
                f"{where}: written {written[0]:#x} {flag_text(written[1])}, "
                f"reference {got[0]:#x} {flag_text(got[1])}, "
                f"exact model {model[0]:#x} {flag_text(model[1])}"
            )

    path = CASES / "fp_minmax_cases.txt"
    count = 0
    for number, (op, fmt, ftz, a, b, result, flags) in rows(path):
        op, fmt, ftz, a, b = OPS[op], FORMATS[fmt], int(ftz), int(a, 16), int(b, 16)
        written = (int(result, 16), parse_flags(flags))
        for rm in MODE_NAMES:
            got = ref.op(op, fmt, rm, ftz, a, b)
            expect(f"{path.name}:{number} {MODE_NAMES[rm]}", got, written,
                   exact_model.min_max(fmt, op, ftz, a, b))
        count += 1
    print(f"cases {path.name}: {count} rows in 5 modes")

    path = CASES / "fp_add_cases.txt"
    count = 0
    for number, fields in rows(path):
        where = f"{path.name}:{number}"
        if fields[0] == "FADD":
            _, fmt, rm, ftz, a, b, result, flags = fields
            fmt, rm, ftz, a, b = FORMATS[fmt], MODES[rm], int(ftz), int(a, 16), int(b, 16)
            written = (int(result, 16), parse_flags(flags))
            expect(where, ref.op(16, fmt, rm, ftz, a, b), written,
                   exact_model.add(fmt, rm, ftz, a, b))
        else:
            _, wide, narrow, rm, ftz, a, a_valid, b, b_valid, result, flags = fields
            wide, narrow, rm, ftz = FORMATS[wide], FORMATS[narrow], MODES[rm], int(ftz)
            a, a_valid, b, b_valid = int(a, 16), int(a_valid), int(b, 16), int(b_valid)
            written = (int(result, 16), parse_flags(flags))
            got = ref.narrow_add(wide, narrow, rm, ftz, a, a_valid, b, b_valid)
            expect(where, got, written,
                   exact_model.narrow_add(wide, narrow, rm, ftz, a, a_valid, b, b_valid))
            if not ftz and a_valid and b_valid:
                expect(where + " odd rounding", got, written,
                       odd_round_narrow_add(wide, narrow, rm, a, b))
        count += 1
    print(f"cases {path.name}: {count} rows")

    for line in failures:
        print(f"MISMATCH {line}")
    print(f"cases: {checked} results, {len(failures)} mismatches")
    return 1 if failures or checked == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
