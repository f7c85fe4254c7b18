#!/usr/bin/env python3
"""Writes the binary32 test vectors of the nvp_fma unit testbench, with expected values from SoftFloat."""
import random
import sys

import softfloatpy as sf

VFADD, VFSUB, VFMUL, VFMA, VFMS, VFNMA, VFMIN, VFMAX = range(8)
VFEQ, VFLT, VFLE, VFABS, VFNEG, VFCVTQ, VQCVTF = range(8, 15)
FUNCS = range(15)
THREE_OPERAND = (VFMA, VFMS, VFNMA)
TWO_OPERAND = (VFADD, VFSUB, VFMUL, VFMIN, VFMAX, VFEQ, VFLT, VFLE)
ONE_OPERAND = (VFABS, VFNEG, VFCVTQ, VQCVTF)

QNAN = 0x7FC00000
INVALID, OVERFLOW, UNDERFLOW, INEXACT = 1, 2, 4, 8

MODES = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
         sf.RoundingMode.MAX]

SPECIALS = [
    0x00000000, 0x80000000,  # zeros
    0x00000001, 0x80000001,  # smallest subnormals
    0x007FFFFF, 0x807FFFFF,  # largest subnormals
    0x00400000, 0x00000002,
    0x00800000, 0x80800000,  # smallest normals
    0x00800001, 0x00FFFFFF,
    0x7F7FFFFF, 0xFF7FFFFF,  # largest normals
    0x7F7FFFFE, 0x7F000000,
    0x3F800000, 0xBF800000,  # one
    0x3F800001, 0x3F7FFFFF, 0x40000000, 0x3F000000,
    0x7F800000, 0xFF800000,  # infinities
    0x7FC00000, 0xFFC00001,  # quiet NaNs
    0x7F800001, 0xFFA00000,  # signalling NaNs
    0x4F000000, 0xCF000000, 0x3F7FFFFF, 0xBF7FFFFF,  # conversion edges
    0x4EFFFFFF, 0xCF000001, 0x30000000, 0x2F800000,
]
# A smaller set for three-operand products of the special values
TRIPLE_SPECIALS = [0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00800000, 0x7F7FFFFF,
                   0xFF7FFFFF, 0x3F800000, 0xBF800000, 0x7F800000, 0xFF800000, 0x7FC00000,
                   0x7F800001, 0x1F800000]
# Q31 operands of VFCVTQ: clamp edges and values that need rounding
Q31_SPECIALS = [0x00000000, 0x00000001, 0xFFFFFFFF, 0x7FFFFFFF, 0x80000000, 0x80000001,
                0x00FFFFFF, 0x01000001, 0x01000003, 0x7FFFFFC0, 0x7FFFFF80, 0xFF000001,
                0x40000000, 0xC0000000]


def to_float(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def to_bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) != 0


def is_snan(bits):
    return is_nan(bits) and not bits & 0x400000


def is_zero(bits):
    return bits & 0x7FFFFFFF == 0


def flush(bits, ftz):
    return bits & 0x80000000 if ftz and bits & 0x7F800000 == 0 else bits


def flags_now():
    raw = sf.get_exception_flags()
    flags = 0
    if raw & sf.ExceptionFlag.INVALID:
        flags |= INVALID
    if raw & sf.ExceptionFlag.OVERFLOW:
        flags |= OVERFLOW
    if raw & sf.ExceptionFlag.UNDERFLOW:
        flags |= UNDERFLOW
    if raw & sf.ExceptionFlag.INEXACT:
        flags |= INEXACT
    return flags


def reference(func, frm, ftz, a, b, c):
    """Expected element and flags of one binary32 instruction."""
    sf.set_rounding_mode(MODES[frm])
    sf.set_exception_flags(0)
    if func == VFCVTQ:
        signed = a - (1 << 32) if a & 0x80000000 else a
        value = sf.i32_to_f32(sf.Int32.from_int(signed))
        flags = flags_now()
        result = to_bits(sf.f32_mul(value, to_float(0x30000000)))
        return result, flags
    a, b, c = flush(a, ftz), flush(b, ftz), flush(c, ftz)
    if func in (VFADD, VFSUB, VFMUL, VFMA, VFMS, VFNMA):
        x, y, z = to_float(a), to_float(b), to_float(c)
        if func == VFADD:
            value = sf.f32_add(x, y)
        elif func == VFSUB:
            value = sf.f32_sub(x, y)
        elif func == VFMUL:
            value = sf.f32_mul(x, y)
        elif func == VFMA:
            value = sf.f32_mul_add(x, y, z)
        elif func == VFMS:
            value = sf.f32_mul_add(x, y, to_float(c ^ 0x80000000))
        else:
            value = sf.f32_mul_add(to_float(a ^ 0x80000000), y, z)
        flags = flags_now()
        result = to_bits(value)
        if is_nan(result):
            result = QNAN
        if ftz and result & 0x7F800000 == 0 and result & 0x7FFFFF:
            result &= 0x80000000
            flags |= UNDERFLOW | INEXACT
        return result, flags
    if func in (VFMIN, VFMAX):
        if is_snan(a) or is_snan(b):
            return QNAN, INVALID
        if is_nan(a) and is_nan(b):
            return QNAN, 0
        if is_nan(a):
            return b, 0
        if is_nan(b):
            return a, 0
        if is_zero(a) and is_zero(b):
            a_below = bool(a & 0x80000000)
        else:
            a_below = sf.f32_lt_quiet(to_float(a), to_float(b))
        if func == VFMIN:
            return (a if a_below else b), 0
        return (b if a_below else a), 0
    if func in (VFEQ, VFLT, VFLE):
        compare = {VFEQ: sf.f32_eq, VFLT: sf.f32_lt, VFLE: sf.f32_le}[func]
        outcome = compare(to_float(a), to_float(b))
        return (0xFFFFFFFF if outcome else 0), flags_now()
    if func in (VFABS, VFNEG):
        if is_nan(a):
            return QNAN, 0
        return (a & 0x7FFFFFFF if func == VFABS else a ^ 0x80000000), 0
    # VQCVTF
    if is_nan(a):
        return 0x7FFFFFFF, INVALID
    scaled = sf.f32_mul(to_float(a), to_float(0x4F000000))
    sf.set_exception_flags(0)
    integer = sf.f32_to_i32(scaled, MODES[frm], True)
    flags = flags_now()
    if flags & INVALID:
        return (0x80000000 if a & 0x80000000 else 0x7FFFFFFF), INVALID
    return integer.to_int() & 0xFFFFFFFF, flags


class Generator:
    def __init__(self, seed):
        self.rng = random.Random(seed)

    def operand(self):
        """A binary32 value, mostly near the ends of the exponent range."""
        rng = self.rng
        pick = rng.random()
        if pick < 0.15:
            return rng.choice(SPECIALS)
        sign = rng.getrandbits(1) << 31
        if pick < 0.55:
            exponent = rng.choice([0, 0, 1, 2, 3, 22, 23, 24, 25, 26, 100, 101, 126, 127, 128,
                                   150, 151, 152, 153, 154, 157, 158, 159, 200, 252, 253, 254,
                                   254, 255])
        else:
            exponent = rng.randrange(256)
        kind = rng.random()
        if kind < 0.2:
            fraction = rng.choice([0, 1, 0x7FFFFF, 0x400000, 0x3FFFFF, 0x7FFFFE])
        elif kind < 0.3:
            fraction = (1 << rng.randrange(23)) | rng.choice([0, 1])
        else:
            fraction = rng.getrandbits(23)
        return sign | (exponent << 23) | fraction

    def q31(self):
        rng = self.rng
        pick = rng.random()
        if pick < 0.2:
            return rng.choice(Q31_SPECIALS)
        if pick < 0.5:
            width = rng.randrange(1, 33)
            return rng.getrandbits(width) ^ (0xFFFFFFFF if rng.random() < 0.5 else 0)
        return rng.getrandbits(32)

    def triple(self, func, frm, ftz):
        """Operands, sometimes set up for cancellation or a tiny product."""
        rng = self.rng
        if func == VFCVTQ:
            return self.q31(), self.operand(), self.operand()
        a, b, c = self.operand(), self.operand(), self.operand()
        shape = rng.random()
        if func in THREE_OPERAND and shape < 0.15:
            # c close to the product, for cancellation and its sign
            sf.set_rounding_mode(MODES[rng.randrange(4)])
            product = to_bits(sf.f32_mul(to_float(a), to_float(b)))
            c = product ^ (0x80000000 if func != VFMS else 0)
            c = (c + rng.choice([0, 0, 0, 1, -1, 2])) & 0xFFFFFFFF
        elif func in THREE_OPERAND and shape < 0.25:
            # product below the subnormal range beside a large or small addend
            a = (a & 0x807FFFFF) | (rng.randrange(1, 64) << 23)
            b = (b & 0x807FFFFF) | (rng.randrange(1, 64) << 23)
        elif func in (VFADD, VFSUB) and shape < 0.2:
            b = (a ^ (0x80000000 if func == VFADD else 0)) + rng.choice([0, 0, 1, -1, 3])
            b &= 0xFFFFFFFF
        elif func == VQCVTF and shape < 0.4:
            a = (a & 0x807FFFFF) | (rng.randrange(100, 160) << 23)
        return a, b, c


def instruction(out, func, rnd_en, rnd, frm, ftz, src, elements, trap_ovf=0, trap_inv=0,
                scalar=0):
    """One instruction: a header line, then a, b, c, result and flags per element."""
    used = rnd if rnd_en else frm
    out.write(f"I {func} {rnd_en} {rnd} {frm} {ftz} {src} {len(elements)} {scalar:08x} "
              f"{trap_ovf} {trap_inv}\n")
    for a, b, c in elements:
        result, flags = reference(func, used, ftz, a, b, c)
        out.write(f"{a:08x} {b:08x} {c:08x} {result:08x} {flags:x}\n")


def rounding_fields(gen, frm):
    """Either RND_EN with RND = frm, or the mode register with FRM = frm."""
    if gen.rng.random() < 0.5:
        return 1, frm, gen.rng.randrange(4)
    return 0, gen.rng.randrange(4), frm


def directed(out, gen):
    count = 0
    for ftz in (0, 1):
        for frm in range(4):
            for func in FUNCS:
                if func in THREE_OPERAND:
                    pool = [(a, b, c) for a in TRIPLE_SPECIALS for b in TRIPLE_SPECIALS
                            for c in TRIPLE_SPECIALS]
                elif func in TWO_OPERAND:
                    pool = [(a, b, 0) for a in SPECIALS for b in SPECIALS]
                elif func == VFCVTQ:
                    pool = [(a, 0, 0) for a in Q31_SPECIALS + SPECIALS]
                else:
                    pool = [(a, 0, 0) for a in SPECIALS]
                for start in range(0, len(pool), 64):
                    chunk = pool[start:start + 64]
                    rnd_en, rnd, mode_frm = rounding_fields(gen, frm)
                    instruction(out, func, rnd_en, rnd, mode_frm, ftz, 0, chunk)
                    count += len(chunk)
            # overflow, exact cancellation and a tiny product beside a large addend
            cases = [
                (VFMUL, 0x7F000000, 0x40000000, 0), (VFMUL, 0xFF000000, 0x40000000, 0),
                (VFADD, 0x7F7FFFFF, 0x73800000, 0), (VFADD, 0xFF7FFFFF, 0xF3800000, 0),
                (VFADD, 0x7F7FFFFF, 0x73000000, 0), (VFMA, 0x7F000000, 0x40000000, 0xFF7FFFFF),
                (VFADD, 0x3F800000, 0xBF800000, 0), (VFSUB, 0x3F800000, 0x3F800000, 0),
                (VFADD, 0x00000001, 0x80000001, 0), (VFSUB, 0x80000000, 0x80000000, 0),
                (VFMA, 0x3F800000, 0x3F800000, 0xBF800000),
                (VFMA, 0x40000000, 0x40400000, 0xC0C00000),
                (VFMS, 0x40000000, 0x40400000, 0x40C00000),
                (VFNMA, 0x40000000, 0x40400000, 0x40C00000),
                (VFMA, 0x80000000, 0x3F800000, 0x00000000),
                (VFMA, 0x00800000, 0x00800000, 0x3F800000),
                (VFMA, 0x00800000, 0x80800000, 0x3F800000),
                (VFMA, 0x00000001, 0x00000001, 0x00000001),
                (VFMA, 0x00000001, 0x80000001, 0x80000001),
                (VFMA, 0x0C000000, 0x0C000000, 0x7F000000),
                (VFMA, 0x20000000, 0x1F800000, 0x00000001),
                (VFMA, 0x20000000, 0x9F800000, 0x00800000),
                (VFMUL, 0x00800000, 0x3F000000, 0), (VFMUL, 0x00800000, 0x3F7FFFFF, 0),
                (VFMUL, 0x00FFFFFF, 0x3F000000, 0), (VFMUL, 0x00800001, 0x3F7FFFFF, 0),
                (VQCVTF, 0x3F800000, 0, 0), (VQCVTF, 0xBF800000, 0, 0),
                (VQCVTF, 0x3F7FFFFF, 0, 0), (VQCVTF, 0xBF7FFFFF, 0, 0),
                (VQCVTF, 0x3F7FFFFF | 0, 0, 0), (VQCVTF, 0x30000000, 0, 0),
                (VQCVTF, 0x2F800000, 0, 0), (VQCVTF, 0xAF800000, 0, 0),
                (VQCVTF, 0x2FC00000, 0, 0), (VQCVTF, 0x00000001, 0, 0),
                (VFCVTQ, 0x7FFFFFFF, 0, 0), (VFCVTQ, 0x80000000, 0, 0),
                (VFCVTQ, 0x80000001, 0, 0),
            ]
            for func, a, b, c in cases:
                rnd_en, rnd, mode_frm = rounding_fields(gen, frm)
                instruction(out, func, rnd_en, rnd, mode_frm, ftz, 0, [(a, b, c)])
                count += 1
    return count


def random_stream(out, gen, target):
    rng = gen.rng
    weights = [6, 6, 6, 10, 8, 8, 2, 2, 2, 2, 2, 1, 1, 4, 4]
    count = 0
    while count < target:
        func = rng.choices(FUNCS, weights)[0]
        frm = rng.randrange(4)
        ftz = rng.randrange(2)
        rnd_en, rnd, mode_frm = rounding_fields(gen, frm)
        length = rng.choice([64, 64, 64, 64, 8, 1, rng.randrange(1, 65)])
        src = 0
        scalar = 0
        if func in (VFADD, VFSUB, VFMUL, VFMA, VFMS, VFNMA, VFMIN, VFMAX, VFEQ, VFLT, VFLE):
            src = rng.choice([0, 0, 0, 0, 1, 2])
        elements = [gen.triple(func, frm, ftz) for _ in range(length)]
        if src:
            scalar = gen.operand()
            elements = [(a, scalar, c) for a, _, c in elements]
        instruction(out, func, rnd_en, rnd, mode_frm, ftz, src, elements, scalar=scalar)
        count += length
    return count


def trap_stream(out, gen, instructions):
    """Instructions with traps enabled; some elements overflow or are invalid."""
    rng = gen.rng
    for _ in range(instructions):
        func = rng.choice([VFADD, VFMUL, VFMA, VFLT, VQCVTF, VFMUL])
        trap_ovf = rng.randrange(2)
        trap_inv = 1 - trap_ovf if rng.random() < 0.5 else 1
        length = rng.choice([8, 16, 24, 64, rng.randrange(1, 65)])
        elements = []
        for _ in range(length):
            pick = rng.random()
            if pick < 0.04:
                elements.append((0x7F000000, 0x7F000000, 0x3F800000))
            elif pick < 0.08:
                elements.append((0x7F800001, 0x3F800000, 0x3F800000))
            elif pick < 0.1:
                elements.append((0x7F800000, 0x00000000, 0x3F800000))
            else:
                elements.append((rng.getrandbits(32) & 0xBFFFFFFF, 0x3F800000 | rng.getrandbits(20),
                                 rng.getrandbits(32) & 0xBFFFFFFF))
        frm = rng.randrange(4)
        instruction(out, func, 1, frm, 0, 0, 0, elements, trap_ovf, trap_inv)


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: make_vectors.py OUTPUT")
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    gen = Generator(20261220)
    with open(sys.argv[1], "w") as out:
        directed(out, gen)
        random_stream(out, gen, 1_000_000)
        out.write("T\n")
        trap_stream(out, gen, 60)
        out.write("E\n")


if __name__ == "__main__":
    main()
