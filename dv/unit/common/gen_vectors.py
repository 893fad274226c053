#!/usr/bin/env python3
# Arithmetic test vectors for the common blocks

import argparse
import os
import random
import sys
from fractions import Fraction

import softfloatpy as sf

RANDOM_COUNT = 30000


# Bit-pattern conversions for softfloatpy
def f16(bits):
    return sf.Float16.from_bytes(bits.to_bytes(2, "big"))


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def f64(bits):
    return sf.Float64.from_bytes(bits.to_bytes(8, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


# Exact values and rounding of rationals
def float_value(bits, exp_bits, frac_bits):
    sign = bits >> (exp_bits + frac_bits)
    exponent = (bits >> frac_bits) & ((1 << exp_bits) - 1)
    fraction = bits & ((1 << frac_bits) - 1)
    bias = (1 << (exp_bits - 1)) - 1
    assert exponent != (1 << exp_bits) - 1, "not finite"
    if exponent == 0:
        value = Fraction(fraction) * Fraction(2) ** (1 - bias - frac_bits)
    else:
        value = Fraction((1 << frac_bits) | fraction) * Fraction(2) ** (exponent - bias - frac_bits)
    return -value if sign else value


def f32_value(bits):
    return float_value(bits, 8, 23)


def round_half_even(value):
    whole = value.numerator // value.denominator
    rest = value - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole & 1):
        whole += 1
    return whole


def round_to_format(value, exp_bits, frac_bits):
    """Round a rational once to nearest even; an exact zero gives +0."""
    if value == 0:
        return 0
    sign = 1 if value < 0 else 0
    magnitude = -value if sign else value
    bias = (1 << (exp_bits - 1)) - 1
    top = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** top > magnitude:
        top -= 1
    if Fraction(2) ** (top + 1) <= magnitude:
        top += 1
    ulp = max(top - frac_bits, 1 - bias - frac_bits)
    count = round_half_even(magnitude / Fraction(2) ** ulp)
    if count == 2 << frac_bits:
        count >>= 1
        ulp += 1
    sign_bit = sign << (exp_bits + frac_bits)
    if count < (1 << frac_bits):
        return sign_bit | count
    field = ulp + frac_bits + bias
    if field >= (1 << exp_bits) - 1:
        return sign_bit | (((1 << exp_bits) - 1) << frac_bits)
    return sign_bit | (field << frac_bits) | (count & ((1 << frac_bits) - 1))


def check_rounding(rng):
    """Compare the rational rounding with SoftFloat on random doubles."""
    checked = 0
    for _ in range(20000):
        exponent = rng.choice([rng.randrange(0, 2047), rng.randrange(860, 1150)])
        bits = (rng.getrandbits(1) << 63) | (exponent << 52) | rng.getrandbits(52)
        if exponent == 2047:
            continue
        value = float_value(bits, 11, 52)
        if round_to_format(value, 8, 23) != bits_of(sf.f64_to_f32(f64(bits))) and value != 0:
            sys.exit(f"gen_vectors: rational rounding disagrees with SoftFloat (f32, {bits:016x})")
        if round_to_format(value, 5, 10) != bits_of(sf.f64_to_f16(f64(bits))) and value != 0:
            sys.exit(f"gen_vectors: rational rounding disagrees with SoftFloat (f16, {bits:016x})")
        checked += 1
    print(f"gen_vectors: rational rounding matches SoftFloat on {checked} doubles")


# Operand generators
def random_f16(rng):
    choice = rng.random()
    if choice < 0.5:
        return rng.getrandbits(16)
    exponent = rng.choice([0, 0, 1, 2, 14, 15, 16, 29, 30, 31, rng.randrange(32)])
    fraction = rng.choice([0, 1, 0x3FF, 0x200, rng.getrandbits(10)])
    return (rng.getrandbits(1) << 15) | (exponent << 10) | fraction


def random_f32(rng, finite=False):
    choice = rng.random()
    if choice < 0.4:
        bits = rng.getrandbits(32)
    elif choice < 0.7:
        bits = (rng.getrandbits(1) << 31) | (rng.randrange(100, 150) << 23) | rng.getrandbits(23)
    else:
        exponent = rng.choice([0, 0, 1, 2, 126, 127, 128, 253, 254, 255, rng.randrange(256)])
        fraction = rng.choice([0, 1, 0x7FFFFF, 0x400000, rng.getrandbits(23)])
        bits = (rng.getrandbits(1) << 31) | (exponent << 23) | fraction
    if finite and (bits >> 23) & 0xFF == 0xFF:
        bits &= 0xFF7FFFFF
    return bits


def near_pair(rng, bits, width):
    """A second operand close in magnitude, to provoke cancellation."""
    delta = rng.choice([0, 1, -1, 2, -2, rng.randrange(-64, 64)])
    other = (bits + delta) & ((1 << width) - 1)
    if rng.random() < 0.5:
        other ^= 1 << (width - 1)
    return other


def special_f16():
    values = [0x0000, 0x8000, 0x0001, 0x8001, 0x03FF, 0x0400, 0x3C00, 0xBC00, 0x7BFF, 0xFBFF,
              0x7C00, 0xFC00, 0x7E00, 0x7D00, 0xFE01, 0x3555, 0x3800, 0x0200]
    return values


def special_f32():
    values = [0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x00800000,
              0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000,
              0x7FC00000, 0x7FA00000, 0xFFC12345, 0x33800000, 0x4B800000, 0x3F800001]
    return values


# Vector writers
class VectorFile:
    def __init__(self, directory, name):
        self.path = os.path.join(directory, name + ".vec")
        self.name = name
        self.handle = open(self.path, "w")
        self.count = 0

    def write(self, *fields):
        self.handle.write(" ".join(fields) + "\n")
        self.count += 1

    def close(self):
        self.handle.close()
        print(f"gen_vectors: {self.name} {self.count} vectors")


def gen_f16_add(directory):
    rng = random.Random("common/f16_add")
    out = VectorFile(directory, "f16_add")
    pairs = [(a, b) for a in special_f16() for b in special_f16()]
    for _ in range(RANDOM_COUNT):
        a = random_f16(rng)
        b = near_pair(rng, a, 16) if rng.random() < 0.3 else random_f16(rng)
        pairs.append((a, b))
    for a, b in pairs:
        for sub in (0, 1):
            op = sf.f16_sub if sub else sf.f16_add
            out.write(f"{a:04x}", f"{b:04x}", f"{sub}", f"{bits_of(op(f16(a), f16(b))):04x}")
    out.close()


def gen_f16_mul(directory):
    rng = random.Random("common/f16_mul")
    out = VectorFile(directory, "f16_mul")
    pairs = [(a, b) for a in special_f16() for b in special_f16()]
    for _ in range(RANDOM_COUNT):
        a = random_f16(rng)
        b = random_f16(rng)
        if rng.random() < 0.3:
            # Products near the subnormal and overflow limits
            target = rng.choice([-24, -25, -15, -14, 15, 16])
            exp_a = (a >> 10) & 0x1F
            exp_b = max(0, min(30, target + 30 - exp_a))
            b = (b & 0x83FF) | (exp_b << 10)
        pairs.append((a, b))
    for a, b in pairs:
        out.write(f"{a:04x}", f"{b:04x}", f"{bits_of(sf.f16_mul(f16(a), f16(b))):04x}")
    out.close()


def gen_f16_compare(directory):
    rng = random.Random("common/f16_compare")
    less_out = VectorFile(directory, "f16_lt")
    minmax_out = VectorFile(directory, "f16_minmax")
    pairs = [(a, b) for a in special_f16() for b in special_f16()]
    for _ in range(RANDOM_COUNT):
        a = random_f16(rng)
        b = near_pair(rng, a, 16) if rng.random() < 0.4 else random_f16(rng)
        pairs.append((a, b))
    for a, b in pairs:
        a_less = sf.f16_lt(f16(a), f16(b))
        b_less = sf.f16_lt(f16(b), f16(a))
        less_out.write(f"{a:04x}", f"{b:04x}", f"{int(a_less)}")
        minimum = b if b_less else a
        maximum = b if a_less else a
        minmax_out.write(f"{a:04x}", f"{b:04x}", f"{minimum:04x}", f"{maximum:04x}")
    less_out.close()
    minmax_out.close()


def gen_f32_to_f16(directory):
    rng = random.Random("common/f32_to_f16")
    out = VectorFile(directory, "f32_to_f16")
    values = special_f32()
    # Overflow, smallest subnormal and tie boundaries
    for base in (0x477FE000, 0x477FF000, 0x477FEFFF, 0x477FF001, 0x33000000, 0x33000001,
                 0x32FFFFFF, 0x33800000, 0x387FC000, 0x387FE000, 0x38800000, 0x3F801000,
                 0x3F803000, 0x3F801001):
        values += [base, base | 0x80000000]
    for _ in range(RANDOM_COUNT):
        if rng.random() < 0.5:
            bits = (rng.getrandbits(1) << 31) | (rng.randrange(95, 145) << 23) | rng.getrandbits(23)
            if rng.random() < 0.3:
                bits = (bits & ~0x1FFF) | rng.choice([0x1000, 0x0FFF, 0x1001, 0])
        else:
            bits = random_f32(rng)
        values.append(bits)
    for bits in values:
        out.write(f"{bits:08x}", f"{bits_of(sf.f32_to_f16(f32(bits))):04x}")
    out.close()


def gen_unorm(directory, bits):
    to_half = VectorFile(directory, f"unorm{bits}_to_f16")
    scale = (1 << bits) - 1
    for value in range(1 << bits):
        to_half.write(f"{value:03x}", f"{round_to_format(Fraction(value, scale), 5, 10):04x}")
    to_half.close()

    from_half = VectorFile(directory, f"f16_to_unorm{bits}")
    for half in range(1 << 16):
        exponent = (half >> 10) & 0x1F
        if exponent == 0x1F and half & 0x3FF:
            expected = 0
        elif exponent == 0x1F:
            expected = 0 if half >> 15 else scale
        else:
            value = float_value(half, 5, 10)
            value = min(max(value, Fraction(0)), Fraction(1))
            expected = round_half_even(value * scale)
        from_half.write(f"{half:04x}", f"{expected:03x}")
    from_half.close()


def gen_i64_to_f32(directory):
    rng = random.Random("common/i64_to_f32")
    out = VectorFile(directory, "i64_to_f32")
    values = [0, 1, 2, 3, (1 << 24) - 1, 1 << 24, (1 << 24) + 1, (1 << 24) + 2, (1 << 24) + 3,
              (1 << 25) + 2, (1 << 25) + 6, (1 << 51) - 1, 1 << 50, (1 << 50) + (1 << 26)]
    for _ in range(RANDOM_COUNT):
        width = rng.randrange(1, 52)
        value = rng.getrandbits(width) | (1 << (width - 1))
        if width > 25 and rng.random() < 0.3:
            # Exact ties below the kept significand
            cut = width - 25
            value = (value >> cut << cut) | (1 << (cut - 1))
        values.append(value)
    for value in values:
        out.write(f"{value:013x}", f"{bits_of(sf.i64_to_f32(sf.Int64.from_int(value))):08x}")
    out.close()


def gen_f32_add(directory):
    rng = random.Random("common/f32_add")
    out = VectorFile(directory, "f32_add")
    pairs = [(a, b) for a in special_f32() for b in special_f32()]
    for _ in range(RANDOM_COUNT):
        a = random_f32(rng)
        b = near_pair(rng, a, 32) if rng.random() < 0.3 else random_f32(rng)
        pairs.append((a, b))
    for a, b in pairs:
        for sub in (0, 1):
            op = sf.f32_sub if sub else sf.f32_add
            out.write(f"{a:08x}", f"{b:08x}", f"{sub}", f"{bits_of(op(f32(a), f32(b))):08x}")
    out.close()


def gen_f32_mul(directory):
    rng = random.Random("common/f32_mul")
    out = VectorFile(directory, "f32_mul")
    pairs = [(a, b) for a in special_f32() for b in special_f32()]
    for _ in range(RANDOM_COUNT):
        a = random_f32(rng)
        b = random_f32(rng)
        if rng.random() < 0.3:
            target = rng.choice([-149, -150, -127, -126, 127, 128])
            exp_a = (a >> 23) & 0xFF
            exp_b = max(0, min(254, target + 254 - exp_a))
            b = (b & 0x807FFFFF) | (exp_b << 23)
        pairs.append((a, b))
    for a, b in pairs:
        out.write(f"{a:08x}", f"{b:08x}", f"{bits_of(sf.f32_mul(f32(a), f32(b))):08x}")
    out.close()


def gen_f32_recip(directory):
    rng = random.Random("common/f32_recip")
    out = VectorFile(directory, "f32_recip")
    one = f32(0x3F800000)
    values = []
    for exponent in (127, 128, 150, 177, 178):
        for fraction in (0, 1, 0x7FFFFF, 0x400000, 0x7F8000, 0x007FFF, 0x008000, 0x555555):
            values.append((exponent << 23) | fraction)
    # Both sides of every seed interval boundary
    for index in range(256):
        values.append((127 << 23) | (index << 15))
        values.append((rng.randrange(127, 179) << 23) | ((index << 15) - 1 if index else 0x7FFFFF))
    for _ in range(RANDOM_COUNT):
        values.append((rng.randrange(127, 179) << 23) | rng.getrandbits(23))
    # Negative divisors of the same magnitudes
    values += [bits | 0x80000000 for bits in values[::16]]
    for bits in values:
        out.write(f"{bits:08x}", f"{bits_of(sf.f32_div(one, f32(bits))):08x}")
    out.close()


# Fused depth sum c + a*dx + b*dy
def depth_expected(c, a, b, dx, dy, int_mode):
    exact = f32_value(c) + f32_value(a) * dx + f32_value(b) * dy
    if not int_mode:
        return round_to_format(exact, 8, 23)
    value = max(-(1 << 25), min((1 << 25) - 1, round_half_even(exact)))
    return value & 0xFFFFFFFF


def finite(bits):
    return bits if (bits >> 23) & 0xFF != 0xFF else bits & 0xFF7FFFFF


def make_f32(sign, exponent, fraction):
    return (sign << 31) | (exponent << 23) | fraction


def depth_random(rng, width):
    limit = 1 << (width - 1)

    def offset():
        pick = rng.random()
        if pick < 0.1:
            return rng.choice([0, 1, -1, limit - 1, -limit])
        if pick < 0.5:
            return rng.randrange(-limit, limit)
        span = 1 << rng.randrange(width - 1)
        return rng.randrange(-span, span)

    dx = offset()
    dy = offset()
    a = random_f32(rng, finite=True)
    b = random_f32(rng, finite=True)
    pick = rng.random()
    if pick < 0.3:
        c = random_f32(rng, finite=True)
    elif pick < 0.6:
        # Cancel c against both products
        products = f32_value(a) * dx + f32_value(b) * dy
        c = finite(round_to_format(-products, 8, 23)) if products else random_f32(rng, True)
    elif pick < 0.8:
        # Cancel c against a*dx, with b*dy smaller
        product = f32_value(a) * dx
        c = finite(round_to_format(-product, 8, 23)) if product else random_f32(rng, True)
        if rng.random() < 0.5:
            b = (b & 0x807FFFFF) | (rng.randrange(1, 100) << 23)
    else:
        # Cancel a*dx against b*dy
        product = f32_value(a) * dx
        if dy and product:
            b = finite(round_to_format(-product / dy, 8, 23))
        c = random_f32(rng, finite=True)
        if rng.random() < 0.5:
            c = (c & 0x807FFFFF) | (rng.randrange(0, 127) << 23)
    return c, a, b, dx, dy


def depth_targeted(rng, width):
    limit = 1 << (width - 1)
    kind = rng.randrange(6)
    if kind == 0:
        # c cancels a*dx exactly and b*dy lies far below
        dx = rng.choice([1, 2, 4, -8, 1 << (width - 2), -limit, 3, 5])
        a = make_f32(rng.getrandbits(1), rng.randrange(60, 190), rng.getrandbits(23))
        product = f32_value(a) * dx
        c = round_to_format(-product, 8, 23)
        if f32_value(c) != -product:
            a &= ~0xFFF
            c = round_to_format(-f32_value(a) * dx, 8, 23)
        exp_b = max(0, ((a >> 23) & 0xFF) - rng.randrange(40, 140))
        b = make_f32(rng.getrandbits(1), exp_b, rng.getrandbits(23))
        return c, a, b, dx, rng.randrange(-limit, limit)
    if kind == 1:
        # a*dx on a rounding tie, with c and b*dy far below deciding it
        a = make_f32(rng.getrandbits(1), rng.randrange(30, 200), rng.getrandbits(23) | 1)
        dx = rng.choice([3, 5, 7, 9, 11, -3, -5, 13, 15])
        exp_b = max(0, ((a >> 23) & 0xFF) - rng.randrange(40, 120))
        b = make_f32(rng.getrandbits(1), exp_b, rng.getrandbits(23))
        c = make_f32(rng.getrandbits(1), max(0, exp_b + rng.randrange(-3, 4)), rng.getrandbits(23))
        return c, a, b, dx, rng.choice([1, -1, 2, rng.randrange(-limit, limit)])
    if kind == 2:
        # Integer ties: the exact sum is n + 1/2
        a = make_f32(rng.getrandbits(1), rng.randrange(110, 130), rng.getrandbits(23) & ~0xFFFF)
        b = make_f32(rng.getrandbits(1), rng.randrange(110, 130), rng.getrandbits(23) & ~0xFFFF)
        dx = rng.randrange(-limit, limit)
        dy = rng.randrange(-limit, limit)
        products = f32_value(a) * dx + f32_value(b) * dy
        c = round_to_format(Fraction(2 * rng.randrange(-(1 << 24), 1 << 24) + 1, 2) - products, 8, 23)
        return finite(c), a, b, dx, dy
    if kind == 3:
        # Depth planes as the rasterizer sees them, in D32F and D24 scale
        c = round_to_format(Fraction(rng.random()), 8, 23)
        a = round_to_format(Fraction(rng.uniform(-1e-4, 1e-4)), 8, 23)
        b = round_to_format(Fraction(rng.uniform(-1e-4, 1e-4)), 8, 23)
        if rng.random() < 0.5:
            scale = Fraction(16777215)
            c, a, b = (round_to_format(f32_value(x) * scale, 8, 23) for x in (c, a, b))
        return c, a, b, rng.randrange(32, min(8161, limit)), rng.randrange(32, min(8161, limit))
    if kind == 4:
        # Subnormal operands and results
        c = make_f32(rng.getrandbits(1), rng.choice([0, 0, 1, 2]), rng.getrandbits(23))
        a = make_f32(rng.getrandbits(1), rng.choice([0, 0, 1]), rng.getrandbits(rng.randrange(1, 24)))
        b = make_f32(rng.getrandbits(1), rng.choice([0, 0, 1]), rng.getrandbits(rng.randrange(1, 24)))
        return c, a, b, rng.randrange(-limit, limit), rng.randrange(-limit, limit)
    # c + a*dx leaves a small remainder that b*dy cancels or nearly cancels
    a = random_f32(rng, finite=True)
    dx = rng.randrange(-limit, limit)
    if (a >> 23) & 0xFF == 0 or dx == 0:
        return depth_random(rng, width)
    product = f32_value(a) * dx
    c = finite(round_to_format(-product, 8, 23))
    remainder = f32_value(c) + product
    dy = rng.choice([1, -1, 3, rng.randrange(-limit, limit) or 1])
    b = finite(round_to_format(-remainder / dy, 8, 23)) if remainder else random_f32(rng, True)
    return c, a, b, dx, dy


def depth_directed(width):
    limit = 1 << (width - 1)
    one = 0x3F800000
    cases = []
    # Zeros of both signs
    for c in (0x00000000, 0x80000000):
        for a in (0x00000000, 0x80000000, one):
            for b in (0x00000000, 0x80000000):
                cases.append((c, a, b, 0, 0))
                cases.append((c, a, b, 1, -1))
    # Exact cancellation to zero, and to a far smaller third term
    cases += [(one, 0xBF800000, 0, 1, 0), (0x40400000, 0xBF800000, 0x3F800000, 3, 0),
              (one, 0xBF800000, 0x00000001, 1, 1), (one, 0xBF800000, 0x0D800000, 1, -3),
              (0x4B800000, 0xCA800000, 0x00400000, 4, limit - 1)]
    # Results on subnormals
    cases += [(0x00800000, 0x80000001, 0, 1, 0), (0x00800000, 0x80000001, 0x00000001, limit - 1, -limit),
              (0x00000003, 0x80000001, 0, 3, 0), (0x00800001, 0x80000001, 0, 2, 0)]
    # Largest values, overflow and saturation
    cases += [(0x7F7FFFFF, 0x7F7FFFFF, 0x7F7FFFFF, limit - 1, limit - 1),
              (0xFF7FFFFF, 0x7F7FFFFF, 0, -limit, 0), (0x7F7FFFFF, 0xFF7FFFFF, 0, 1, 0),
              (0x4B7FFFFF, 0x3F800000, 0, 1, 0), (0xCC000000, 0xBF800000, 0, 1, 0)]
    # D24 integer ties
    cases += [(0x3F000000, 0, 0, 0, 0), (0x3FC00000, 0, 0, 0, 0), (0x4B7FFFFF, 0x3F000000, 0, 1, 0),
              (0x4B7FFFFE, 0x3F000000, 0, 1, 0), (0xBF000000, 0, 0, 0, 0), (0x40200000, 0, 0, 0, 0)]
    # Offsets at their limits
    cases += [(one, one, one, -limit, limit - 1), (one, 0x3A800000, 0xBA800000, limit - 1, limit - 1)]
    return cases


def gen_depth_sum(directory, width):
    rng = random.Random(f"common/depth_sum_{width}")
    out = VectorFile(directory, f"depth_sum_{width}")
    cases = depth_directed(width)
    cases += [depth_random(rng, width) for _ in range(RANDOM_COUNT)]
    cases += [depth_targeted(rng, width) for _ in range(RANDOM_COUNT)]
    mask = (1 << width) - 1
    digits = (width + 3) // 4
    for c, a, b, dx, dy in cases:
        for int_mode in (0, 1):
            expected = depth_expected(c, a, b, dx, dy, int_mode)
            out.write(f"{c:08x}", f"{a:08x}", f"{b:08x}", f"{dx & mask:0{digits}x}",
                      f"{dy & mask:0{digits}x}", f"{int_mode}", f"{expected:08x}")
    out.close()


def main():
    parser = argparse.ArgumentParser(description="Write the common arithmetic test vectors")
    parser.add_argument("--out", default="build/vectors/common", help="output directory")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    check_rounding(random.Random("common/rounding_check"))
    gen_f16_add(args.out)
    gen_f16_mul(args.out)
    gen_f16_compare(args.out)
    gen_f32_to_f16(args.out)
    for bits in (2, 8, 10):
        gen_unorm(args.out, bits)
    gen_i64_to_f32(args.out)
    gen_f32_add(args.out)
    gen_f32_mul(args.out)
    gen_f32_recip(args.out)
    for width in (15, 26):
        gen_depth_sum(args.out, width)


if __name__ == "__main__":
    main()
