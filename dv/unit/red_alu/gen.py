#!/usr/bin/env python3
"""Reduction ALU vectors: FP32, BF16 and INT32 sum, min and max in rank order."""

import random
import sys
from fractions import Fraction
from pathlib import Path

import ml_dtypes
import numpy as np
import softfloatpy as sf

SEED = 20240611
FMT_FP32, FMT_BF16, FMT_INT32 = 0, 1, 2
OP_SUM, OP_MIN, OP_MAX = 0, 1, 2
FMT_NAMES = {FMT_FP32: "fp32", FMT_BF16: "bf16", FMT_INT32: "int32"}
OP_NAMES = {OP_SUM: "sum", OP_MIN: "min", OP_MAX: "max"}
LANES = {FMT_FP32: 32, FMT_BF16: 64, FMT_INT32: 32}
WIDTH = {FMT_FP32: 32, FMT_BF16: 16, FMT_INT32: 32}
NAN = {FMT_FP32: 0x7FC00000, FMT_BF16: 0x7FC0}
MAN_BITS = {FMT_FP32: 23, FMT_BF16: 7}
MAX_RANKS = 4

# Control word fields, shared with tb_red_alu.sv
CTRL_RANKS_LSB = 4
CTRL_INJECT = 8
CTRL_STAGE_LSB = 9
CTRL_LANE_LSB = 16
CTRL_EXPECT_ERROR = 24
CTRL_GAP = 28

sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)


# Format helpers
def is_nan(bits, fmt):
    man = MAN_BITS[fmt]
    return ((bits >> man) & 0xFF) == 0xFF and (bits & ((1 << man) - 1)) != 0


def fp_sign(bits, fmt):
    return bits >> (WIDTH[fmt] - 1)


def fp_value(bits, fmt):
    """Exact value of a finite or infinite float as a Fraction or +-inf."""
    man = MAN_BITS[fmt]
    sign = -1 if fp_sign(bits, fmt) else 1
    exp = (bits >> man) & 0xFF
    frac = bits & ((1 << man) - 1)
    if exp == 0xFF:
        return sign * float("inf")
    if exp == 0:
        return sign * Fraction(frac, 1 << man) * Fraction(2) ** (1 - 127)
    return sign * (1 + Fraction(frac, 1 << man)) * Fraction(2) ** (exp - 127)


def to_signed(bits):
    return bits - (1 << 32) if bits & 0x80000000 else bits


# NumPy sums, one rounding per add
def np_add(a, b, fmt):
    with np.errstate(all="ignore"):
        if fmt == FMT_FP32:
            x = np.array(a, dtype=np.uint32).view(np.float32)
            y = np.array(b, dtype=np.uint32).view(np.float32)
            r = (x + y).view(np.uint32)
        else:
            x = np.array(a, dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float32)
            y = np.array(b, dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float32)
            r = (x + y).astype(ml_dtypes.bfloat16).view(np.uint16)
    return [NAN[fmt] if is_nan(int(v), fmt) else int(v) for v in r]


# SoftFloat sums for the element-by-element cross-check
def sf_add(a, b, fmt):
    if fmt == FMT_FP32:
        r = sf.f32_add(sf.Float32.from_bytes(a.to_bytes(4, "big")),
                       sf.Float32.from_bytes(b.to_bytes(4, "big")))
        bits = int.from_bytes(r.to_bytes(), "big")
    else:
        x = sf.bf16_to_f32(sf.BFloat16.from_bytes(a.to_bytes(2, "big")))
        y = sf.bf16_to_f32(sf.BFloat16.from_bytes(b.to_bytes(2, "big")))
        bits = int.from_bytes(sf.f32_to_bf16(sf.f32_add(x, y)).to_bytes(), "big")
    return NAN[fmt] if is_nan(bits, fmt) else bits


# IEEE 754-2019 minimum and maximum
def fp_minmax(a, b, fmt, want_max):
    if is_nan(a, fmt) or is_nan(b, fmt):
        return NAN[fmt]
    va, vb = fp_value(a, fmt), fp_value(b, fmt)
    if va != vb:
        return a if (va > vb) == want_max else b
    if va == 0:
        negative_a = fp_sign(a, fmt) == 1
        return b if negative_a == want_max else a
    return a


def int_op(a, b, op):
    if op == OP_SUM:
        r = (np.array([a], dtype=np.uint32) + np.array([b], dtype=np.uint32))[0]
        return int(r)
    sa, sb = np.int32(to_signed(a)), np.int32(to_signed(b))
    r = np.minimum(sa, sb) if op == OP_MIN else np.maximum(sa, sb)
    return int(np.array([r], dtype=np.int32).view(np.uint32)[0])


stats = {"crosschecked": 0, "ties": 0}


def reduce_lanes(fmt, op, ranks, operands):
    """Reduce lane lists in rank order, ((r0 op r1) op r2) op r3."""
    acc = list(operands[0])
    for k in range(1, ranks):
        rk = operands[k]
        if fmt == FMT_INT32:
            acc = [int_op(x, y, op) for x, y in zip(acc, rk)]
        elif op == OP_SUM:
            ref = np_add(acc, rk, fmt)
            for i, (x, y) in enumerate(zip(acc, rk)):
                check = sf_add(x, y, fmt)
                if check != ref[i]:
                    sys.exit(f"gen.py: numpy and softfloat differ: {FMT_NAMES[fmt]} "
                             f"{x:#x} + {y:#x}: numpy {ref[i]:#x} softfloat {check:#x}")
                stats["crosschecked"] += 1
            acc = ref
        else:
            acc = [fp_minmax(x, y, fmt, op == OP_MAX) for x, y in zip(acc, rk)]
    return acc


class Beats:
    def __init__(self, rng):
        self.rng = rng
        self.rows = []

    def add(self, fmt, op, ranks, lanes, inject=None, gap=False):
        """lanes: list of per-lane tuples of up to four operands; absent ranks get noise."""
        n = LANES[fmt]
        mask = (1 << WIDTH[fmt]) - 1
        operands = [[self.rng.getrandbits(WIDTH[fmt]) for _ in range(n)] for _ in range(MAX_RANKS)]
        for i, t in enumerate(lanes[:n]):
            for k, v in enumerate(t):
                operands[k][i] = v & mask
        expect = reduce_lanes(fmt, op, ranks, operands)
        ctrl = fmt | (op << 2) | (ranks << CTRL_RANKS_LSB)
        if inject is not None:
            stage, lane = inject
            ctrl |= (1 << CTRL_INJECT) | (stage << CTRL_STAGE_LSB) | (lane << CTRL_LANE_LSB)
            if stage < 3:
                ctrl |= 1 << CTRL_EXPECT_ERROR
        if gap:
            ctrl |= 1 << CTRL_GAP
        self.rows.append((ctrl, [pack(o, fmt) for o in operands], pack(expect, fmt)))

    def add_cases(self, fmt, op, ranks, cases):
        n = LANES[fmt]
        for start in range(0, len(cases), n):
            self.add(fmt, op, ranks, cases[start:start + n])


def pack(values, fmt):
    word = 0
    for i, v in enumerate(values):
        word |= v << (WIDTH[fmt] * i)
    return word


# Directed floating-point values
def specials(fmt):
    if fmt == FMT_FP32:
        return [0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF,
                0x00800000, 0x80800000, 0x00400000, 0x3F800000, 0xBF800000, 0x3F800001,
                0x33800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000,
                0xFFC00000, 0x7F800001, 0xFF800001, 0x7FBFFFFF, 0x7FFFFFFF, 0xFFFFFFFF]
    return [0x0000, 0x8000, 0x0001, 0x8001, 0x007F, 0x807F, 0x0080, 0x8080, 0x0040, 0x3F80,
            0xBF80, 0x3F81, 0x3B80, 0x7F7F, 0xFF7F, 0x7F80, 0xFF80, 0x7FC0, 0xFFC0, 0x7F81,
            0xFF81, 0x7FBF, 0x7FFF, 0xFFFF]


def nans(fmt):
    if fmt == FMT_FP32:
        return [0x7FC00000, 0xFFC00000, 0x7F800001, 0xFF800001, 0x7FA5A5A5, 0xFFFFFFFF]
    return [0x7FC0, 0xFFC0, 0x7F81, 0xFF81, 0x7FA5, 0xFFFF]


def random_normal(rng, fmt, exp_lo=1, exp_hi=254):
    man = MAN_BITS[fmt]
    return ((rng.getrandbits(1) << (WIDTH[fmt] - 1)) | (rng.randint(exp_lo, exp_hi) << man)
            | rng.getrandbits(man))


def random_subnormal(rng, fmt):
    man = MAN_BITS[fmt]
    return (rng.getrandbits(1) << (WIDTH[fmt] - 1)) | rng.randint(1, (1 << man) - 1)


def floor_log2(x):
    n = x.numerator.bit_length() - x.denominator.bit_length()
    while Fraction(2) ** n > x:
        n -= 1
    while Fraction(2) ** (n + 1) <= x:
        n += 1
    return n


def is_tie(a, b, fmt):
    total = abs(fp_value(a, fmt) + fp_value(b, fmt))
    if total == 0:
        return False
    ulp = Fraction(2) ** max(floor_log2(total) - MAN_BITS[fmt], -126 - MAN_BITS[fmt])
    return (total / ulp - Fraction(1, 2)).denominator == 1


def tie_cases(rng, fmt, count):
    """Pairs whose exact sum lies halfway between two neighbours, both parities."""
    man = MAN_BITS[fmt]
    sign_bit = 1 << (WIDTH[fmt] - 1)
    cases = []
    while len(cases) < count:
        exp = rng.randint(man + 4, 250)
        frac = (rng.getrandbits(man) & ~1) | (len(cases) & 1)
        frac = max(frac, 8 + (len(cases) & 1))
        a = (exp << man) | frac
        # b is an odd number of half units in the last place of a
        multiple = rng.choice([1, 1, 3, 5, 11])
        power = multiple.bit_length() - 1
        b = ((exp - 1 - man + power) << man) | ((multiple - (1 << power)) << (man - power))
        if rng.getrandbits(1):
            a |= sign_bit
            b |= sign_bit
        if rng.getrandbits(1):
            b ^= sign_bit
        if is_tie(a, b, fmt):
            stats["ties"] += 1
        cases.append((a, b) if rng.getrandbits(1) else (b, a))
    return cases


def cancel_cases(rng, fmt, count):
    man = MAN_BITS[fmt]
    sign_bit = 1 << (WIDTH[fmt] - 1)
    cases = []
    for i in range(count):
        a = random_normal(rng, fmt, 1, 254)
        mag = a & (sign_bit - 1)
        if i % 3 == 0:
            # Neighbour one binade down, exponents differ by one
            mag_b = ((mag >> man) << man) - rng.randint(1, 4)
        else:
            mag_b = mag + rng.randint(-16, 16)
        mag_b = max(0, min(mag_b, (0xFF << man) - 1))
        b = mag_b | ((a & sign_bit) ^ sign_bit)
        cases.append((a, b) if i % 2 else (b, a))
    return cases


def subnormal_cases(rng, fmt, count):
    man = MAN_BITS[fmt]
    sign_bit = 1 << (WIDTH[fmt] - 1)
    cases = []
    for i in range(count):
        kind = i % 4
        if kind == 0:
            cases.append((random_subnormal(rng, fmt), random_subnormal(rng, fmt)))
        elif kind == 1:
            # Two halves of the normal range meet at the first normal
            cases.append((rng.randint(1 << (man - 1), (1 << man) - 1),
                          rng.randint(1 << (man - 1), (1 << man) - 1)))
        elif kind == 2:
            a = random_normal(rng, fmt, 1, 2) & (sign_bit - 1)
            b = (a - rng.randint(1, 1 << man)) | sign_bit
            cases.append((a, max(b, sign_bit)))
        else:
            cases.append((random_normal(rng, fmt, 1, 3), random_subnormal(rng, fmt)))
    return cases


def overflow_cases(fmt):
    man = MAN_BITS[fmt]
    top = (0xFE << man) | ((1 << man) - 1)
    half_ulp = (0xFE - man - 1) << man
    just_below = half_ulp - 1
    sign_bit = 1 << (WIDTH[fmt] - 1)
    cases = [(top, top), (top | sign_bit, top | sign_bit), (top, half_ulp),
             (top | sign_bit, half_ulp | sign_bit), (top, just_below), (top, top | sign_bit),
             ((0xFE << man), (0xFE << man)), ((0xFD << man) | 1, (0xFE << man))]
    inf = 0xFF << man
    cases += [(inf, inf | sign_bit), (inf | sign_bit, inf), (inf, inf), (inf | sign_bit, inf | sign_bit),
              (inf, top), (inf | sign_bit, top), (top, inf | sign_bit), (inf, 0), (0, inf | sign_bit)]
    return cases


def build(rng):
    beats = Beats(rng)

    # Directed floating point
    for fmt in (FMT_FP32, FMT_BF16):
        man = MAN_BITS[fmt]
        sign_bit = 1 << (WIDTH[fmt] - 1)
        values = specials(fmt)
        pairs = [(a, b) for a in values for b in values]
        for op in (OP_SUM, OP_MIN, OP_MAX):
            beats.add_cases(fmt, op, 2, pairs)

        # Signed zeros, every combination for each rank count
        for op in (OP_SUM, OP_MIN, OP_MAX):
            for ranks in (2, 3, 4):
                zeros = []
                for combo in range(1 << ranks):
                    zeros.append(tuple(sign_bit if (combo >> k) & 1 else 0 for k in range(ranks)))
                beats.add_cases(fmt, op, ranks, zeros * 2)

        # NaN in every rank position, next to finite values and infinities
        for op in (OP_SUM, OP_MIN, OP_MAX):
            for ranks in (2, 3, 4):
                cases = []
                for pos in range(ranks):
                    for nan in nans(fmt):
                        for filler in range(3):
                            t = [random_normal(rng, fmt) for _ in range(ranks)]
                            if filler == 1:
                                t = [(0xFF << man) | (rng.getrandbits(1) << (WIDTH[fmt] - 1))
                                     for _ in range(ranks)]
                            t[pos] = nan
                            cases.append(tuple(t))
                beats.add_cases(fmt, op, ranks, cases)

        # Rounding, cancellation, subnormals and overflow
        beats.add_cases(fmt, OP_SUM, 2, tie_cases(rng, fmt, 4 * LANES[fmt]))
        beats.add_cases(fmt, OP_SUM, 2, cancel_cases(rng, fmt, 4 * LANES[fmt]))
        beats.add_cases(fmt, OP_SUM, 2, subnormal_cases(rng, fmt, 4 * LANES[fmt]))
        beats.add_cases(fmt, OP_SUM, 2, overflow_cases(fmt))
        for ranks in (3, 4):
            chain = [tuple(random_subnormal(rng, fmt) for _ in range(ranks)) for _ in range(64)]
            beats.add_cases(fmt, OP_SUM, ranks, chain)
            chain = [tuple(random_normal(rng, fmt, 250, 254) for _ in range(ranks)) for _ in range(64)]
            beats.add_cases(fmt, OP_SUM, ranks, chain)
            for op in (OP_MIN, OP_MAX):
                beats.add_cases(fmt, op, ranks, [tuple(rng.choice(values) for _ in range(ranks))
                                                 for _ in range(128)])

    # Directed INT32
    int_values = [0, 1, 0xFFFFFFFF, 0x7FFFFFFF, 0x80000000, 0x80000001, 0x7FFFFFFE, 0x55555555,
                  0xAAAAAAAA, 0x00010000, 0x0000FFFF, 0xFFFF0000]
    int_pairs = [(a, b) for a in int_values for b in int_values]
    for op in (OP_SUM, OP_MIN, OP_MAX):
        beats.add_cases(FMT_INT32, op, 2, int_pairs)
        for ranks in (3, 4):
            beats.add_cases(FMT_INT32, op, ranks,
                            [tuple(rng.choice(int_values) for _ in range(ranks)) for _ in range(64)])

    directed = len(beats.rows)

    # Random beats
    for i in range(3000):
        fmt = rng.choice((FMT_FP32, FMT_BF16, FMT_INT32))
        op = rng.choice((OP_SUM, OP_SUM, OP_MIN, OP_MAX))
        ranks = rng.choice((2, 3, 4))
        n = LANES[fmt]
        style = rng.randrange(4)
        lanes = []
        for _ in range(n):
            if fmt == FMT_INT32 or style == 0:
                t = tuple(rng.getrandbits(WIDTH[fmt]) for _ in range(MAX_RANKS))
            elif style == 1:
                base = rng.randint(1, 254)
                t = tuple(random_normal(rng, fmt, max(1, base - 3), min(254, base + 3))
                          for _ in range(MAX_RANKS))
            elif style == 2:
                base = rng.randint(1, 40)
                t = tuple(random_normal(rng, fmt, 1, base) if rng.getrandbits(1)
                          else random_subnormal(rng, fmt) for _ in range(MAX_RANKS))
            else:
                t = tuple(random_normal(rng, fmt, 100, 154) for _ in range(MAX_RANKS))
            lanes.append(t)
        beats.add(fmt, op, ranks, lanes, gap=(i % 97 == 96))

    random_count = len(beats.rows) - directed

    # Injected check errors, each followed by a clean beat
    inject_lanes = [0, 1, 17, 31, 32, 45, 63]
    for stage in range(3):
        for lane in inject_lanes:
            fmt = rng.choice((FMT_FP32, FMT_BF16, FMT_INT32))
            op = rng.choice((OP_SUM, OP_MIN, OP_MAX))
            ranks = rng.choice((2, 3, 4))
            lanes = [tuple(random_normal(rng, fmt, 120, 134) if fmt != FMT_INT32
                           else rng.getrandbits(32) for _ in range(MAX_RANKS))
                     for _ in range(LANES[fmt])]
            beats.add(fmt, op, ranks, lanes, inject=(stage, lane))
            beats.add(fmt, op, ranks, lanes)
    # Stage code 3 names no stage
    beats.add(FMT_FP32, OP_SUM, 4, [], inject=(3, 5))
    inject_count = len(beats.rows) - directed - random_count
    return beats, directed, random_count, inject_count


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: gen.py OUTDIR")
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)
    print("gen.py: building vectors", flush=True)
    beats, directed, random_count, inject_count = build(rng)

    with open(out / "ctrl.hex", "w") as f:
        for ctrl, _, _ in beats.rows:
            f.write(f"{ctrl:08x}\n")
    for k in range(MAX_RANKS):
        with open(out / f"rank{k}.hex", "w") as f:
            for _, operands, _ in beats.rows:
                f.write(f"{operands[k]:0256x}\n")
    with open(out / "expect.hex", "w") as f:
        for _, _, expect in beats.rows:
            f.write(f"{expect:0256x}\n")
    with open(out / "count.hex", "w") as f:
        f.write(f"{len(beats.rows):08x}\n")

    print(f"gen.py: {len(beats.rows)} beats ({directed} directed, {random_count} random, "
          f"{inject_count} injection), {stats['crosschecked']} sums cross-checked with SoftFloat, "
          f"{stats['ties']} exact ties", flush=True)


if __name__ == "__main__":
    main()
