#!/usr/bin/env python3
"""Writes the FP datapath unit vectors, with expected lines from the C FP reference."""

import argparse
import itertools
import pathlib
import random
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv/fpref"))

from reference import (BF16, FADD, FMAX, FMAXNUM, FMIN, FMINNUM, FP16, FP32,  # noqa: E402
                       FP64, WIDTH, Reference)
from stimulus import NarrowValues, Values, edge_values  # noqa: E402

LINE_BYTES = 64
LANES = {fmt: 512 // WIDTH[fmt] for fmt in WIDTH}
OPS = (FADD, FMIN, FMAX, FMINNUM, FMAXNUM)
MIN_MAX = (FMIN, FMAX, FMINNUM, FMAXNUM)
NARROW_PAIRS = ((FP64, FP32), (FP32, FP16), (FP32, BF16))
FTZ_PAIRS = ((0, 0), (1, 1), (0, 1), (1, 0))


class Pass:
    def __init__(self, group, op, fmt, rm, ftz_in=0, ftz_out=0, narrow=0, narrow_fmt=0):
        self.group = group
        self.op = op
        self.fmt = fmt
        self.rm = rm
        self.ftz_in = ftz_in
        self.ftz_out = ftz_out
        self.narrow = narrow
        self.narrow_fmt = narrow_fmt
        lanes = LANES[fmt]
        self.a = [0] * lanes
        self.b = [0] * lanes
        self.a_valid = [1] * lanes
        self.b_valid = [1] * lanes
        self.a_mask = None
        self.b_mask = None


class Generator:
    def __init__(self, ref, rng):
        self.ref = ref
        self.rng = rng
        self.values = {fmt: Values(fmt, rng) for fmt in WIDTH}
        self.narrow_values = {pair: NarrowValues(pair[0], pair[1], rng) for pair in NARROW_PAIRS}
        self.lines = []

    # Operands
    def fill(self, p, kind="pairs"):
        rng = self.rng
        values = self.values[p.fmt]
        for lane in range(LANES[p.fmt]):
            if p.narrow:
                source = self.narrow_values[(p.fmt, p.narrow_fmt)]
                a = source.value()
                b = source.companion(a)
                if rng.randrange(2):
                    a, b = b, a
            elif kind == "garbage":
                a, b = values.uniform(), values.uniform()
            else:
                a, b = values.pair()
            p.a[lane], p.b[lane] = a, b

    def random_valid(self, p, density=None):
        rng = self.rng
        lanes = LANES[p.fmt]
        density = rng.choice([0.2, 0.5, 0.8]) if density is None else density
        p.a_valid = [int(rng.random() < density) for _ in range(lanes)]
        if rng.randrange(3):
            p.b_valid = [int(rng.random() < density) for _ in range(lanes)]
        else:
            p.b_valid = list(p.a_valid)

    # Encoding
    def byte_mask(self, p, valid, lowest_only):
        size = WIDTH[p.fmt] // 8
        mask = 0
        for lane, on in enumerate(valid):
            for byte in range(size):
                if byte == 0 or not lowest_only:
                    bit = on
                else:
                    bit = self.rng.getrandbits(1)
                mask |= bit << (lane * size + byte)
        return mask

    def emit(self, p, lowest_only=False, gaps=True):
        width = WIDTH[p.fmt]
        out_width = WIDTH[p.narrow_fmt] if p.narrow else width
        result = 0
        flags = 0
        for lane in range(LANES[p.fmt]):
            value, raised = self.ref.element(
                p.op, p.fmt, p.narrow, p.narrow_fmt, p.rm, p.ftz_in, p.ftz_out,
                p.a[lane], p.a_valid[lane], p.b[lane], p.b_valid[lane],
            )
            result |= value << (out_width * lane)
            flags |= raised
        a_line = sum(value << (width * lane) for lane, value in enumerate(p.a))
        b_line = sum(value << (width * lane) for lane, value in enumerate(p.b))
        a_mask = self.byte_mask(p, p.a_valid, lowest_only)
        b_mask = self.byte_mask(p, p.b_valid, lowest_only)
        self.lines.append(
            f"{p.group} 1 {p.op} {p.fmt} {p.narrow} {p.narrow_fmt} {p.rm} {p.ftz_in} {p.ftz_out} "
            f"{a_line:0128x} {b_line:0128x} {a_mask:016x} {b_mask:016x} {result:0128x} "
            f"{flags:02x}"
        )
        if gaps and self.rng.randrange(8) == 0:
            self.idle(p.group, self.rng.randint(1, 3))

    def idle(self, group, count=1):
        rng = self.rng
        for _ in range(count):
            junk = [rng.getrandbits(512), rng.getrandbits(512), rng.getrandbits(64),
                    rng.getrandbits(64)]
            self.lines.append(
                f"{group} 0 {rng.choice(OPS)} {rng.randrange(4)} {rng.randrange(2)} "
                f"{rng.randrange(4)} {rng.randrange(5)} {rng.randrange(2)} {rng.randrange(2)} "
                f"{junk[0]:0128x} {junk[1]:0128x} {junk[2]:016x} {junk[3]:016x} {0:0128x} 00"
            )

    def direct_ftz(self, op):
        """Input and result flushing differ only for adds."""
        if op == FADD:
            return self.rng.choice(FTZ_PAIRS)
        ftz = self.rng.randrange(2)
        return ftz, ftz

    # Groups
    def add_modes(self, repeats):
        for fmt, rm, (ftz_in, ftz_out) in itertools.product(WIDTH, range(5), FTZ_PAIRS):
            for _ in range(repeats):
                p = Pass("add_modes", FADD, fmt, rm, ftz_in, ftz_out)
                self.fill(p)
                self.emit(p)

    def min_max(self, repeats):
        for op, fmt, rm, ftz in itertools.product(MIN_MAX, WIDTH, range(5), (0, 1)):
            for _ in range(repeats):
                p = Pass("min_max", op, fmt, rm, ftz, ftz)
                self.fill(p)
                self.emit(p)

    def edge_pairs(self):
        for op, fmt in itertools.product(OPS, WIDTH):
            pairs = list(itertools.product(edge_values(fmt), repeat=2))
            self.rng.shuffle(pairs)
            lanes = LANES[fmt]
            for start in range(0, len(pairs), lanes):
                ftz_in, ftz_out = self.direct_ftz(op)
                p = Pass("edge_pairs", op, fmt, self.rng.randrange(5), ftz_in, ftz_out)
                self.fill(p)
                for lane, (a, b) in enumerate(pairs[start:start + lanes]):
                    p.a[lane], p.b[lane] = a, b
                self.emit(p)

    def narrow(self, repeats):
        for (wide, narrow), rm, (ftz_in, ftz_out) in itertools.product(
                NARROW_PAIRS, range(5), FTZ_PAIRS):
            for index in range(repeats):
                p = Pass("narrow", FADD, wide, rm, ftz_in, ftz_out, 1, narrow)
                self.fill(p)
                if index % 2:
                    self.random_valid(p, density=0.7)
                self.emit(p)

    def tininess(self, repeats):
        """Sums just below the narrow format's smallest normal, where tininess after
        rounding and flushing decide the result."""
        rng = self.rng
        for (wide, narrow), rm, (ftz_in, ftz_out) in itertools.product(
                NARROW_PAIRS, range(5), FTZ_PAIRS):
            source = self.narrow_values[(wide, narrow)]
            w, n = source.wide, source.narrow
            spare = w.frac_bits - n.frac_bits
            for _ in range(repeats):
                p = Pass("tininess", FADD, wide, rm, ftz_in, ftz_out, 1, narrow)
                for lane in range(LANES[wide]):
                    high = (1 << n.frac_bits) - 1 - rng.randrange(2)
                    fraction = (high << spare) | source.tail(spare)
                    exponent = n.emin - 1 + w.bias
                    a = w.sign_bit(rng.getrandbits(1)) | (exponent << w.frac_bits) | fraction
                    b_exponent = rng.randrange(exponent - 30, exponent) if exponent > 30 else 0
                    b = (w.sign_bit(rng.getrandbits(1)) | (b_exponent << w.frac_bits)
                         | rng.getrandbits(3))
                    p.a[lane], p.b[lane] = a, b
                    p.b_valid[lane] = rng.randrange(2)
                self.emit(p)

    def lanes(self):
        """One element at a time, in every position, with junk in the others."""
        configs = [(fmt, 0, 0) for fmt in WIDTH] + [(w, 1, n) for w, n in NARROW_PAIRS]
        for fmt, narrow, narrow_fmt in configs:
            for lane in range(LANES[fmt]):
                for a_on, b_on in ((1, 1), (1, 0), (0, 1)):
                    op = FADD if narrow else self.rng.choice(OPS)
                    ftz_in, ftz_out = self.direct_ftz(op)
                    p = Pass("lanes", op, fmt, self.rng.randrange(5), ftz_in, ftz_out, narrow,
                             narrow_fmt)
                    self.fill(p, "garbage")
                    single = Pass("lanes", op, fmt, p.rm, ftz_in, ftz_out, narrow, narrow_fmt)
                    self.fill(single)
                    p.a[lane], p.b[lane] = single.a[lane], single.b[lane]
                    p.a_valid = [int(i == lane and a_on) for i in range(LANES[fmt])]
                    p.b_valid = [int(i == lane and b_on) for i in range(LANES[fmt])]
                    self.emit(p)

    def masks(self, count):
        for _ in range(count):
            p = self.random_pass("masks")
            self.random_valid(p)
            self.emit(p)

    def pass_through(self, count):
        """Elements with one valid input or none."""
        for index in range(count):
            p = self.random_pass("pass_through")
            lanes = LANES[p.fmt]
            shape = index % 4
            if shape == 0:
                p.a_valid = [0] * lanes
                p.b_valid = [0] * lanes
            elif shape == 1:
                p.a_valid = [0] * lanes
                p.b_valid = [1] * lanes
            elif shape == 2:
                p.a_valid = [1] * lanes
                p.b_valid = [0] * lanes
            else:
                p.a_valid = [self.rng.randrange(2) for _ in range(lanes)]
                p.b_valid = [1 - on for on in p.a_valid]
            self.emit(p)

    def mask_lowest_byte(self, count):
        """Only the lowest byte of an element decides, whatever the others hold."""
        for _ in range(count):
            p = self.random_pass("mask_lowest_byte")
            self.random_valid(p)
            self.emit(p, lowest_only=True)

    def back_to_back(self, count):
        """Passes in consecutive cycles, no idle cycle between them."""
        for _ in range(count):
            p = self.random_pass("back_to_back")
            if self.rng.randrange(2):
                self.random_valid(p)
            self.emit(p, gaps=False)

    def random_pass(self, group):
        rng = self.rng
        if rng.randrange(4) == 0:
            wide, narrow_fmt = rng.choice(NARROW_PAIRS)
            ftz_in, ftz_out = rng.choice(FTZ_PAIRS)
            p = Pass(group, FADD, wide, rng.randrange(5), ftz_in, ftz_out, 1, narrow_fmt)
        else:
            op = rng.choice(OPS)
            ftz_in, ftz_out = self.direct_ftz(op)
            p = Pass(group, op, rng.choice(list(WIDTH)), rng.randrange(5), ftz_in, ftz_out)
        self.fill(p)
        return p

    def random(self, count):
        for _ in range(count):
            p = self.random_pass("random")
            if self.rng.randrange(3):
                self.random_valid(p)
            self.emit(p)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", default=None)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--scale", type=int, default=1)
    args = parser.parse_args()

    gen = Generator(Reference(args.lib), random.Random(args.seed))
    gen.idle("reset", 4)
    gen.add_modes(4 * args.scale)
    gen.min_max(2 * args.scale)
    gen.edge_pairs()
    gen.narrow(6 * args.scale)
    gen.tininess(2 * args.scale)
    gen.lanes()
    gen.masks(400 * args.scale)
    gen.pass_through(200 * args.scale)
    gen.mask_lowest_byte(100 * args.scale)
    gen.back_to_back(400 * args.scale)
    gen.random(2000 * args.scale)
    gen.idle("drain", 4)

    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text("\n".join(gen.lines) + "\n")
    print(f"{out}: {len(gen.lines)} cycles")
    return 0


if __name__ == "__main__":
    sys.exit(main())
