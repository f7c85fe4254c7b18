#!/usr/bin/env python3
"""binary32 test vectors for the reference model, computed with softfloatpy."""

import argparse
import math
import pathlib
import random
import struct
import sys

import softfloatpy as sf

VECTORS_PER_MODE = 1000
SEED = 2

# FLAGS register bits
INVALID, OVERFLOW, UNDERFLOW, INEXACT = 1, 2, 4, 8
QUIET_NAN = 0x7FC00000

ROUNDING = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
            sf.RoundingMode.MAX]
NAMES = ["vfadd", "vfsub", "vfmul", "vfma", "vfms", "vfnma", "vfmin", "vfmax", "vfeq", "vflt",
         "vfle", "vfabs", "vfneg", "vfcvtq", "vqcvtf"]

SPECIALS = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001,
            0x7F800001, 0xFFA00000, 0x00000001, 0x80000001, 0x007FFFFF, 0x00800000,
            0x80800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000, 0xBF800000, 0x00400000]


def f32(bits):
    return sf.Float32.from_bytes(struct.pack(">I", bits & 0xFFFFFFFF))


def bits_of(value):
    return struct.unpack(">I", value.to_bytes())[0]


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and bits & 0x7FFFFF


def is_signalling(bits):
    return is_nan(bits) and not bits & 0x400000


def is_subnormal(bits):
    return (bits & 0x7F800000) == 0 and bits & 0x7FFFFF


def flush(bits):
    return bits & 0x80000000 if is_subnormal(bits) else bits


def value_of(bits):
    return struct.unpack(">f", struct.pack(">I", bits))[0]


def flags_now():
    raw = int(sf.get_exception_flags())
    flags = 0
    if raw & int(sf.ExceptionFlag.INVALID):
        flags |= INVALID
    if raw & int(sf.ExceptionFlag.OVERFLOW):
        flags |= OVERFLOW
    if raw & int(sf.ExceptionFlag.UNDERFLOW):
        flags |= UNDERFLOW
    if raw & int(sf.ExceptionFlag.INEXACT):
        flags |= INEXACT
    return flags


def arithmetic(func, a, b, c, rounding):
    sf.set_rounding_mode(rounding)
    x, y, z = f32(a), f32(b), f32(c)
    if func == 0:
        result = sf.f32_add(x, y)
    elif func == 1:
        result = sf.f32_sub(x, y)
    elif func == 2:
        result = sf.f32_mul(x, y)
    elif func == 3:
        result = sf.f32_mul_add(x, y, z)
    elif func == 4:
        result = sf.f32_mul_add(x, y, f32(c ^ 0x80000000))
    else:
        result = sf.f32_mul_add(f32(a ^ 0x80000000), y, z)
    return bits_of(result)


def min_max(a, b, maximum):
    if is_signalling(a) or is_signalling(b):
        return QUIET_NAN, INVALID
    if is_nan(a) and is_nan(b):
        return QUIET_NAN, 0
    if is_nan(a):
        return b, 0
    if is_nan(b):
        return a, 0
    key_a = (value_of(a), -1 if a >> 31 else 0)
    key_b = (value_of(b), -1 if b >> 31 else 0)
    take_a = key_a >= key_b if maximum else key_a <= key_b
    return (a if take_a else b), 0


def expected(func, a, b, c, rounding, ftz):
    """Result and flags of one element, as the specification defines them."""
    if ftz and func != 13:
        a, b, c = flush(a), flush(b), flush(c)
    sf.set_exception_flags(0)

    if func <= 5:
        result = arithmetic(func, a, b, c, ROUNDING[rounding])
        flags = flags_now()
        if is_nan(result):
            result = QUIET_NAN
        if ftz and is_subnormal(result):
            result &= 0x80000000
            flags |= UNDERFLOW | INEXACT
    elif func in (6, 7):
        result, flags = min_max(a, b, func == 7)
    elif func in (8, 9, 10):
        compare = [sf.f32_eq, sf.f32_lt, sf.f32_le][func - 8]
        result = 0xFFFFFFFF if compare(f32(a), f32(b)) else 0
        flags = flags_now()
    elif func in (11, 12):
        if is_nan(a):
            result = QUIET_NAN
        else:
            result = a & 0x7FFFFFFF if func == 11 else a ^ 0x80000000
        flags = 0
    elif func == 13:
        sf.set_rounding_mode(ROUNDING[rounding])
        converted = sf.i32_to_f32(sf.Int32.from_int(a - (1 << 32) if a >> 31 else a))
        flags = flags_now()
        result = bits_of(sf.f32_mul(converted, f32(0x30000000)))
    else:
        if is_nan(a):
            return 0x7FFFFFFF, INVALID
        scaled = sf.f32_mul(f32(a), f32(0x4F000000))
        sf.set_exception_flags(0)
        integer = sf.f32_to_i32(scaled, ROUNDING[rounding], True)
        flags = flags_now()
        if flags & INVALID:
            return (0x80000000 if a >> 31 else 0x7FFFFFFF), INVALID
        result = integer.to_int() & 0xFFFFFFFF
    return result, flags


def operand(rng, func):
    kind = rng.randrange(8)
    sign = rng.getrandbits(1) << 31
    if kind == 0:
        return rng.choice(SPECIALS)
    if kind == 1:
        return rng.getrandbits(32)
    if kind == 2:
        return sign | rng.randrange(0x3E000000, 0x41000000)
    if kind == 3:
        return sign | rng.randrange(0x00000001, 0x02000000)
    if kind == 4:
        return sign | rng.randrange(0x1E000000, 0x21000000)
    if kind == 5:
        return sign | rng.randrange(0x5E000000, 0x61000000)
    if kind == 6:
        return sign | rng.randrange(0x7E000000, 0x7F800000)
    return sign | rng.randrange(0x00000001, 0x00800000)


def cancelling_addend(a, b, rng):
    """An addend that cancels most of a * b, so the FMA result depends on its low bits."""
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    product = bits_of(sf.f32_mul(f32(a), f32(b)))
    return (product ^ 0x80000000) + rng.randrange(-3, 4)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("output", help="vector file to write")
    path = pathlib.Path(parser.parse_args().output)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    rng = random.Random(SEED)

    lines = []
    for func in range(len(NAMES)):
        for rounding in range(4):
            for ftz in (0, 1):
                for index in range(VECTORS_PER_MODE):
                    a, b, c = (operand(rng, func) for _ in range(3))
                    if func == 13:
                        a = rng.choice([0, 1, 0xFFFFFFFF, 0x7FFFFFFF, 0x80000000,
                                        rng.getrandbits(32), rng.getrandbits(32) >> 8])
                    if func in (3, 4, 5) and index % 3 == 0 and not is_nan(a) and not is_nan(b):
                        c = cancelling_addend(a, b, rng) & 0xFFFFFFFF
                        if func == 4:
                            c ^= 0x80000000
                        if func == 5:
                            c ^= 0x80000000
                    if func == 14 and index % 2 == 0:
                        a = (rng.getrandbits(1) << 31) | rng.randrange(0x2F000000, 0x3F800001)
                    result, flags = expected(func, a, b, c, rounding, ftz)
                    lines.append(f"{func} {rounding} {ftz} {a:08x} {b:08x} {c:08x} "
                                 f"{result:08x} {flags:x}\n")

    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("".join(lines))
    print(f"{len(lines)} binary32 vectors written to {path}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
