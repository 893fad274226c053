#!/usr/bin/env python3
# Model arithmetic against softfloatpy and exact fractions

import argparse
import ctypes
import random
import sys
import time
import zlib
from fractions import Fraction

try:
    import softfloatpy as sf
except ImportError:
    print("check_softfloat: softfloatpy is not installed")
    sys.exit(1)

RANDOM_CASES = 20000
MISMATCHES_SHOWN = 10

EXPECTED_CHECKS = [
    "f16_add", "f16_sub", "f16_mul", "f16_lt", "f16_min", "f16_max", "f32_to_f16",
    "f32_add", "f32_sub", "f32_mul", "f32_div", "f32_lt", "i64_to_f32", "i64_to_f32_exact",
    "unorm_to_f16", "f16_to_unorm", "shader_depth_d32", "shader_depth_d24",
    "fused_f32", "fused_d32", "fused_f32_f128", "fused_int", "fused_d24", "fused_int_f128",
    "double_area", "plane_nx", "plane_ny", "plane_reciprocal",
    "blend_rgba8", "blend_rgb10a2", "blend_rgba16f", "blend_r32f",
    "resolve_rgba8", "resolve_rgb10a2", "resolve_rgba16f", "resolve_r32f",
]

F16 = (11, 15, 16)
F32 = (24, 127, 32)

F16_NAN = 0x7E00
F32_NAN = 0x7FC00000
D24_MAX = 16777215


def seeded(name):
    return random.Random(zlib.crc32(name.encode()))


# Bit patterns and softfloatpy values

def f16(bits):
    return sf.Float16.from_bytes(bits.to_bytes(2, "big"))


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(bits, fmt):
    precision, _, width = fmt
    exponent_mask = ((1 << (width - precision)) - 1) << (precision - 1)
    return (bits & exponent_mask) == exponent_mask and (bits & ((1 << (precision - 1)) - 1)) != 0


def canonical(bits, fmt):
    if is_nan(bits, fmt):
        return F16_NAN if fmt == F16 else F32_NAN
    return bits


# Exact values

def fraction_of(bits, fmt):
    precision, bias, width = fmt
    fraction_bits = precision - 1
    biased = (bits >> fraction_bits) & ((1 << (width - precision)) - 1)
    fraction = bits & ((1 << fraction_bits) - 1)
    if biased == 0:
        value = Fraction(fraction) * Fraction(2) ** (1 - bias - fraction_bits)
    else:
        value = Fraction(fraction | (1 << fraction_bits)) * Fraction(2) ** (biased - bias - fraction_bits)
    return -value if bits >> (width - 1) else value


def round_fraction(value, fmt):
    """Round an exact value once to the format, nearest even; zero gives +0"""
    precision, bias, width = fmt
    if value == 0:
        return 0
    sign = 1 if value < 0 else 0
    magnitude = -value if sign else value
    numerator, denominator = magnitude.numerator, magnitude.denominator
    exponent = numerator.bit_length() - denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    quantum = max(exponent, 1 - bias) - (precision - 1)
    if quantum <= 0:
        mantissa, remainder = divmod(numerator << -quantum, denominator)
        divisor = denominator
    else:
        divisor = denominator << quantum
        mantissa, remainder = divmod(numerator, divisor)
    if 2 * remainder > divisor or (2 * remainder == divisor and mantissa & 1):
        mantissa += 1
    if mantissa >> precision:
        mantissa >>= 1
        quantum += 1
    biased = 0
    if mantissa >> (precision - 1):
        if quantum + precision - 1 > bias:
            return (sign << (width - 1)) | (((1 << (width - precision)) - 1) << (precision - 1))
        biased = quantum + precision - 1 + bias
    return (sign << (width - 1)) | (biased << (precision - 1)) | (mantissa & ((1 << (precision - 1)) - 1))


def round_integer(value):
    """Nearest integer, ties to even"""
    floor = value.numerator // value.denominator
    rest = value - floor
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and floor & 1):
        floor += 1
    return floor


# Model library

class BlendState(ctypes.Structure):
    _fields_ = [(name, ctypes.c_uint32) for name in (
        "enable", "src_color", "dst_color", "color_equation", "src_alpha", "dst_alpha", "alpha_equation",
        "write_mask")]


def load_model(path):
    lib = ctypes.CDLL(path)
    u16, u32, i32, i64 = ctypes.c_uint16, ctypes.c_uint32, ctypes.c_int, ctypes.c_int64
    signatures = {
        "bkn_arith_host_check": (i32, []),
        "bkn_f16_add": (u16, [u16, u16]),
        "bkn_f16_sub": (u16, [u16, u16]),
        "bkn_f16_mul": (u16, [u16, u16]),
        "bkn_f16_lt": (i32, [u16, u16]),
        "bkn_f16_min": (u16, [u16, u16]),
        "bkn_f16_max": (u16, [u16, u16]),
        "bkn_f32_to_f16": (u16, [u32]),
        "bkn_f32_add": (u32, [u32, u32]),
        "bkn_f32_sub": (u32, [u32, u32]),
        "bkn_f32_mul": (u32, [u32, u32]),
        "bkn_f32_div": (u32, [u32, u32]),
        "bkn_f32_lt": (i32, [u32, u32]),
        "bkn_i64_to_f32": (u32, [i64]),
        "bkn_unorm_to_f16": (u16, [u32, i32]),
        "bkn_f16_to_unorm": (u32, [u16, i32]),
        "bkn_fused_f32": (u32, [u32, u32, u32, i64, i64]),
        "bkn_fused_int": (i64, [u32, u32, u32, i64, i64]),
        "bkn_fused_d32": (u32, [u32, u32, u32, i64, i64]),
        "bkn_fused_d24": (u32, [u32, u32, u32, i64, i64]),
        "bkn_shader_depth_d32": (u32, [u32]),
        "bkn_shader_depth_d24": (u32, [u32]),
        "bkn_double_area": (i64, [ctypes.POINTER(ctypes.c_int32), ctypes.POINTER(ctypes.c_int32)]),
        "bkn_plane_gradients": (None, [ctypes.POINTER(ctypes.c_int32), ctypes.POINTER(ctypes.c_int32),
                                       ctypes.POINTER(ctypes.c_uint32), i64, ctypes.POINTER(u32),
                                       ctypes.POINTER(u32), ctypes.POINTER(u32)]),
    }
    signatures["bkn_blend"] = (ctypes.c_uint64, [u32, ctypes.POINTER(BlendState), ctypes.POINTER(u32),
                                                 ctypes.c_uint64, ctypes.c_uint64])
    signatures["bkn_resolve"] = (ctypes.c_uint64, [u32, u32, ctypes.POINTER(ctypes.c_uint64)])
    for name, (result, arguments) in signatures.items():
        function = getattr(lib, name)
        function.restype = result
        function.argtypes = arguments
    return lib


class Tally:
    def __init__(self):
        self.cases = {}
        self.mismatches = {}

    def check(self, op, operands, got, expected):
        self.cases[op] = self.cases.get(op, 0) + 1
        if got != expected:
            count = self.mismatches.get(op, 0) + 1
            self.mismatches[op] = count
            if count <= MISMATCHES_SHOWN:
                shown = ", ".join(hex(x) if isinstance(x, int) and x >= 0 else str(x) for x in operands)
                print(f"  MISMATCH {op}({shown}): model {got:#x}, expected {expected:#x}")

    def report(self, op, started):
        print(f"{op}: {self.cases.get(op, 0)} cases, {self.mismatches.get(op, 0)} mismatches"
              f" ({time.time() - started:.1f} s)", flush=True)


# Operand generators

F16_SPECIALS = [0x0000, 0x8000, 0x0001, 0x8001, 0x0002, 0x01FF, 0x0200, 0x03FF, 0x83FF, 0x0400, 0x8400,
                0x0401, 0x07FF, 0x3800, 0x3BFF, 0x3C00, 0xBC00, 0x3C01, 0xBC01, 0x3E00, 0x4000, 0xC000,
                0x4200, 0x5640, 0x7800, 0x7BFF, 0xFBFF, 0x7BFE, 0x7C00, 0xFC00, 0x7E00, 0xFE00, 0x7C01,
                0x7D00, 0x1400, 0x1401, 0x13FF, 0x0C00]

F32_SPECIALS = [0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x00800000, 0x00800001,
                0x3F000000, 0x3F7FFFFF, 0x3F800000, 0xBF800000, 0x3F800001, 0x40000000, 0x4B7FFFFF,
                0x4B800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000,
                0x7F800001, 0x33800000, 0x33800001, 0x337FFFFF, 0x387FC000, 0x38800000, 0x477FE000,
                0x477FEFFF, 0x477FF000, 0x47800000, 0x33000000, 0x33000001, 0x32FFFFFF, 0x34000000,
                0x38000000, 0x387FE000, 0x387FF000, 0xC77FF000, 0x3EAAAAAB]


def random_f16(rng):
    kind = rng.randrange(8)
    if kind < 3:
        return rng.getrandbits(16)
    if kind < 5:
        return (rng.getrandbits(1) << 15) | (rng.randrange(0, 31) << 10) | rng.getrandbits(10)
    if kind == 5:
        return (rng.getrandbits(1) << 15) | (rng.randrange(0, 3) << 10) | rng.getrandbits(10)
    if kind == 6:
        return (rng.getrandbits(1) << 15) | (rng.randrange(12, 18) << 10) | rng.getrandbits(10)
    return rng.choice(F16_SPECIALS) ^ rng.choice([0, 0, 1, 0x8000])


def random_f16_pair(rng):
    x = random_f16(rng)
    if rng.randrange(3) == 0:
        # Nearby magnitudes, for cancellation
        exponent = (x >> 10) & 0x1F
        exponent = min(30, max(0, exponent + rng.randrange(-2, 3)))
        y = (rng.getrandbits(1) << 15) | (exponent << 10) | rng.getrandbits(10)
    else:
        y = random_f16(rng)
    return x, y


def random_f32(rng, low=0, high=254):
    kind = rng.randrange(8)
    if kind < 2:
        return rng.getrandbits(32)
    if kind < 6:
        return (rng.getrandbits(1) << 31) | (rng.randrange(low, high + 1) << 23) | rng.getrandbits(23)
    if kind == 6:
        return (rng.getrandbits(1) << 31) | rng.getrandbits(23)
    return rng.choice(F32_SPECIALS) ^ rng.choice([0, 0, 1, 0x80000000])


def finite_f32(rng, low, high):
    return (rng.getrandbits(1) << 31) | (rng.randrange(low, high + 1) << 23) | rng.getrandbits(23)


# Checks

def check_f16_binary(lib, tally):
    operations = [
        ("f16_add", lib.bkn_f16_add, sf.f16_add),
        ("f16_sub", lib.bkn_f16_sub, sf.f16_sub),
        ("f16_mul", lib.bkn_f16_mul, sf.f16_mul),
    ]
    for op, model, reference in operations:
        started = time.time()
        rng = seeded(op + "_random")
        pairs = [(x, y) for x in F16_SPECIALS for y in F16_SPECIALS]
        pairs += [random_f16_pair(rng) for _ in range(RANDOM_CASES)]
        for x, y in pairs:
            expected = canonical(bits_of(reference(f16(x), f16(y))), F16)
            got = canonical(model(x, y), F16)
            tally.check(op, (x, y), got, expected)
        tally.report(op, started)

    started = time.time()
    rng = seeded("f16_lt_random")
    pairs = [(x, y) for x in F16_SPECIALS for y in F16_SPECIALS]
    pairs += [random_f16_pair(rng) for _ in range(RANDOM_CASES)]
    for x, y in pairs:
        less = sf.f16_lt(f16(x), f16(y))
        tally.check("f16_lt", (x, y), int(lib.bkn_f16_lt(x, y)), int(less))
        smaller = y if sf.f16_lt(f16(y), f16(x)) else x
        larger = y if less else x
        tally.check("f16_min", (x, y), lib.bkn_f16_min(x, y), smaller)
        tally.check("f16_max", (x, y), lib.bkn_f16_max(x, y), larger)
    for op in ("f16_lt", "f16_min", "f16_max"):
        tally.report(op, started)


def check_f32_to_f16(lib, tally):
    op = "f32_to_f16"
    started = time.time()
    rng = seeded(op + "_random")
    values = list(F32_SPECIALS)
    # Every tie and its neighbours around the FP16 range
    for exponent in range(100, 145):
        for fraction in (0x1000, 0x0FFF, 0x1001, 0x3000, 0x2000, 0x7FFFFF, 0):
            values.append((exponent << 23) | fraction)
            values.append(0x80000000 | (exponent << 23) | fraction)
    values += [random_f32(rng, 95, 150) for _ in range(RANDOM_CASES)]
    for x in values:
        expected = canonical(bits_of(sf.f32_to_f16(f32(x))), F16)
        tally.check(op, (x,), canonical(lib.bkn_f32_to_f16(x), F16), expected)
    tally.report(op, started)


def check_f32_binary(lib, tally):
    operations = [
        ("f32_add", lib.bkn_f32_add, sf.f32_add),
        ("f32_sub", lib.bkn_f32_sub, sf.f32_sub),
        ("f32_mul", lib.bkn_f32_mul, sf.f32_mul),
        ("f32_div", lib.bkn_f32_div, sf.f32_div),
    ]
    for op, model, reference in operations:
        started = time.time()
        rng = seeded(op + "_random")
        pairs = [(x, y) for x in F32_SPECIALS for y in F32_SPECIALS]
        for _ in range(RANDOM_CASES):
            x = random_f32(rng)
            if rng.randrange(3) == 0:
                exponent = min(254, max(0, ((x >> 23) & 0xFF) + rng.randrange(-3, 4)))
                y = (rng.getrandbits(1) << 31) | (exponent << 23) | rng.getrandbits(23)
            else:
                y = random_f32(rng)
            pairs.append((x, y))
        for x, y in pairs:
            expected = canonical(bits_of(reference(f32(x), f32(y))), F32)
            tally.check(op, (x, y), canonical(model(x, y), F32), expected)
        tally.report(op, started)

    op = "f32_lt"
    started = time.time()
    rng = seeded(op + "_random")
    pairs = [(x, y) for x in F32_SPECIALS for y in F32_SPECIALS]
    pairs += [(random_f32(rng), random_f32(rng)) for _ in range(RANDOM_CASES)]
    for x, y in pairs:
        tally.check(op, (x, y), int(lib.bkn_f32_lt(x, y)), int(sf.f32_lt(f32(x), f32(y))))
    tally.report(op, started)


def check_i64_to_f32(lib, tally):
    op = "i64_to_f32"
    started = time.time()
    rng = seeded(op + "_random")
    values = [0, 1, -1, (1 << 24) + 1, (1 << 24) + 3, (1 << 25) + 2, (1 << 25) + 6, (1 << 50) - 1, -(1 << 50)]
    for _ in range(RANDOM_CASES):
        bits = rng.randrange(1, 52)
        value = rng.getrandbits(bits)
        values.append(-value if rng.getrandbits(1) else value)
    for value in values:
        expected = bits_of(sf.i64_to_f32(sf.Int64.from_int(value)))
        tally.check(op, (value,), lib.bkn_i64_to_f32(value), expected)
        tally.check(op + "_exact", (value,), lib.bkn_i64_to_f32(value), round_fraction(Fraction(value), F32))
    tally.report(op, started)
    tally.report(op + "_exact", started)


def check_unorm(lib, tally):
    op = "unorm_to_f16"
    started = time.time()
    for bits in (2, 8, 10, 16):
        maximum = (1 << bits) - 1
        for value in range(maximum + 1):
            expected = round_fraction(Fraction(value, maximum), F16)
            tally.check(op, (value, bits), lib.bkn_unorm_to_f16(value, bits), expected)
    tally.report(op, started)

    op = "f16_to_unorm"
    started = time.time()
    for bits in (2, 8, 10):
        maximum = (1 << bits) - 1
        for value in range(1 << 16):
            if is_nan(value, F16):
                expected = 0
            else:
                exact = max(Fraction(0), min(Fraction(1), exact_f16_or_infinity(value)))
                expected = round_integer(exact * maximum)
            tally.check(op, (value, bits), lib.bkn_f16_to_unorm(value, bits), expected)
    tally.report(op, started)


def exact_f16_or_infinity(value):
    if (value & 0x7FFF) == 0x7C00:
        return Fraction(-2) if value & 0x8000 else Fraction(2)
    return fraction_of(value, F16)


def exact_f32_or_infinity(value):
    if (value & 0x7FFFFFFF) == 0x7F800000:
        return Fraction(-2) if value & 0x80000000 else Fraction(2)
    return fraction_of(value, F32)


def check_shader_depth(lib, tally):
    started = time.time()
    rng = seeded("shader_depth_random")
    values = list(F32_SPECIALS)
    values += [0x3F800000 - k for k in range(1, 64)]
    values += [random_f32(rng, 90, 130) for _ in range(RANDOM_CASES)]
    # Ties of z * (2^24 - 1) lie at odd multiples of 2^-25 divided by the scale; try near them
    for _ in range(2000):
        integer = rng.randrange(0, D24_MAX)
        target = Fraction(2 * integer + 1, 2 * D24_MAX)
        near = round_fraction(target, F32)
        values += [near, near + 1, near - 1]
    for value in values:
        if is_nan(value, F32):
            clamped = Fraction(0)
            clamped_bits = 0
        else:
            clamped = max(Fraction(0), min(Fraction(1), exact_f32_or_infinity(value)))
            clamped_bits = round_fraction(clamped, F32)
        tally.check("shader_depth_d32", (value,), lib.bkn_shader_depth_d32(value), clamped_bits)
        tally.check("shader_depth_d24", (value,), lib.bkn_shader_depth_d24(value), round_integer(clamped * D24_MAX))
    tally.report("shader_depth_d32", started)
    tally.report("shader_depth_d24", started)


def fused_exact(c, a, b, dx, dy):
    return fraction_of(c, F32) + fraction_of(a, F32) * dx + fraction_of(b, F32) * dy


def f128_sum(c, a, b, dx, dy):
    """softfloat f128 sum and whether every step was exact"""
    sf.set_exception_flags(0)
    term_a = sf.f128_mul(sf.f32_to_f128(f32(a)), sf.i64_to_f128(sf.Int64.from_int(dx)))
    term_b = sf.f128_mul(sf.f32_to_f128(f32(b)), sf.i64_to_f128(sf.Int64.from_int(dy)))
    total = sf.f128_add(sf.f128_add(sf.f32_to_f128(f32(c)), term_a), term_b)
    exact = not (sf.get_exception_flags() & int(sf.ExceptionFlag.INEXACT))
    return total, exact


def fused_cases(rng, mode):
    cases = []
    one = 0x3F800000
    # Ties of the FP32 rounding, broken or kept by a tiny third term
    cases += [(one, 0x33800000, 0, 1, 0), (one, 0x33800000, 0x00000001, 1, 1),
              (one, 0x33800000, 0x80000001, 1, 1), (0x3F800001, 0x33800000, 0, 1, 0),
              (one, 0xBF800000, 0, 1, 0), (one, 0xBF800000, 0x00000001, 1, 1),
              (one, 0xBF800000, 0x80000001, 1, 1), (0x00800000, 0x80000001, 0, 1, 0),
              (0, 0, 0, 32, 32), (0x80000000, 0x80000000, 0, 5, 7),
              (0x4B000000, 0x3F000000, 0, 1, 0), (0x4B000001, 0x3F000000, 0, 1, 0),
              (0x3F000000, 0, 0, 32, 32), (0x3FC00000, 0, 0, 8160, 8160), (0x40200000, 0, 0, 100, 100),
              (0x40200000, 0, 0x00000001, 100, 100), (0x40200000, 0, 0x80000001, 100, 100),
              (0x4B7FFFFF, 0x3F800000, 0xBF800000, 8160, 8160), (0x7F7FFFFF, 0x7F7FFFFF, 0, 2, 0),
              (0x7F7FFFFF, 0x7F7FFFFF, 0xFF7FFFFF, 8160, 8160)]
    for _ in range(RANDOM_CASES):
        kind = rng.randrange(6)
        if kind == 0:
            # Depth-like operands at raster offsets
            c = rng.getrandbits(30) & 0x3F7FFFFF if mode == "f32" else finite_f32(rng, 127, 150) & 0x7FFFFFFF
            a, b = finite_f32(rng, 95, 140), finite_f32(rng, 95, 140)
            dx, dy = rng.randrange(32, 8161), rng.randrange(32, 8161)
        elif kind == 1:
            # Setup offsets from a vertex to a tile corner
            c = rng.getrandbits(30) & 0x3F7FFFFF if mode == "f32" else finite_f32(rng, 127, 150) & 0x7FFFFFFF
            a, b = finite_f32(rng, 95, 135), finite_f32(rng, 95, 135)
            dx, dy = rng.randrange(-(1 << 25), 1 << 25), rng.randrange(-(1 << 25), 1 << 25)
        elif kind == 2:
            # Massive cancellation: c cancels the products to within a few units
            a, b = finite_f32(rng, 100, 140), finite_f32(rng, 60, 140)
            dx, dy = rng.randrange(-(1 << 20), 1 << 20), rng.randrange(-(1 << 20), 1 << 20)
            partial = fraction_of(a, F32) * dx + fraction_of(b, F32) * dy
            c = round_fraction(-partial, F32)
            if c and rng.randrange(2):
                c = c + rng.choice([-1, 1]) if (c & 0x7FFFFFFF) not in (0, 0x7F7FFFFF) else c
        elif kind == 3:
            # Anything finite, overflow included
            c, a, b = (finite_f32(rng, 0, 254) for _ in range(3))
            dx, dy = rng.randrange(-(1 << 26), 1 << 26), rng.randrange(-(1 << 26), 1 << 26)
        elif kind == 4:
            # Tiny operands with subnormal results
            c, a, b = (finite_f32(rng, 0, 3) for _ in range(3))
            dx, dy = rng.randrange(-64, 65), rng.randrange(-64, 65)
        else:
            # Exact ties of the final rounding, sometimes broken by the third term
            if mode == "f32":
                exponent = rng.randrange(90, 160)
                c = (exponent << 23) | rng.getrandbits(23)
                unit = exponent - 23
            else:
                c = round_fraction(Fraction(rng.randrange(0, 1 << 24)), F32)
                unit = 127
            shift = rng.randrange(1, 12)
            a_exponent = unit - shift
            a = ((a_exponent) << 23) if a_exponent > 0 else 0
            dx = (1 << (shift - 1)) * rng.choice([1, 3, 5, -1, -3])
            b = rng.choice([0, 0, 0x00000001, 0x80000001, finite_f32(rng, 1, 40)])
            dy = rng.randrange(-3, 4)
        cases.append((c, a, b, dx, dy))
    return cases


def check_fused(lib, tally):
    for mode in ("f32", "int"):
        started = time.time()
        rng = seeded(f"fused_{mode}_random")
        compared_f128 = 0
        for c, a, b, dx, dy in fused_cases(rng, mode):
            exact = fused_exact(c, a, b, dx, dy)
            total, f128_exact = f128_sum(c, a, b, dx, dy)
            if mode == "f32":
                expected = round_fraction(exact, F32)
                tally.check("fused_f32", (c, a, b, dx, dy), lib.bkn_fused_f32(c, a, b, dx, dy), expected)
                clamped = max(Fraction(0), min(Fraction(1), exact_f32_or_infinity(expected)))
                tally.check("fused_d32", (c, a, b, dx, dy), lib.bkn_fused_d32(c, a, b, dx, dy),
                            round_fraction(clamped, F32))
                if f128_exact:
                    compared_f128 += 1
                    reference = bits_of(sf.f128_to_f32(total))
                    # The exact sum zero has no sign and rounds to +0
                    if exact == 0:
                        reference &= 0x7FFFFFFF
                    tally.check("fused_f32_f128", (c, a, b, dx, dy), lib.bkn_fused_f32(c, a, b, dx, dy), reference)
            else:
                limit = 1 << 40
                expected = max(-limit, min(limit, round_integer(exact)))
                tally.check("fused_int", (c, a, b, dx, dy), lib.bkn_fused_int(c, a, b, dx, dy), expected)
                tally.check("fused_d24", (c, a, b, dx, dy), lib.bkn_fused_d24(c, a, b, dx, dy),
                            max(0, min(D24_MAX, expected)))
                if f128_exact and abs(expected) < limit:
                    compared_f128 += 1
                    rounded = sf.f128_round_to_int(total, sf.RoundingMode.NEAR_EVEN, False)
                    reference = sf.f128_to_i64(rounded, sf.RoundingMode.NEAR_EVEN, False).to_int()
                    tally.check("fused_int_f128", (c, a, b, dx, dy), lib.bkn_fused_int(c, a, b, dx, dy), reference)
        for op in (("fused_f32", "fused_d32", "fused_f32_f128") if mode == "f32"
                   else ("fused_int", "fused_d24", "fused_int_f128")):
            tally.report(op, started)
        print(f"fused_{mode}: {compared_f128} cases had exact f128 sums", flush=True)


def check_plane(lib, tally):
    op = "plane"
    started = time.time()
    rng = seeded("plane_random")
    Coords = ctypes.c_int32 * 3
    Depths = ctypes.c_uint32 * 3
    for index in range(RANDOM_CASES):
        span = rng.choice([1 << 9, 1 << 13, 1 << 18, 1 << 23])
        while True:
            x = [rng.randrange(-span, span) for _ in range(3)]
            y = [rng.randrange(-span, span) for _ in range(3)]
            area = (x[1] - x[0]) * (y[2] - y[0]) - (x[2] - x[0]) * (y[1] - y[0])
            if area:
                break
        if area < 0:
            x[1], x[2] = x[2], x[1]
            y[1], y[2] = y[2], y[1]
            area = -area
        z = [rng.choice([0, 0x3F800000, rng.getrandbits(30) & 0x3F7FFFFF, 0x3F000000 | rng.getrandbits(23)])
             for _ in range(3)]
        if index % 7 == 0:
            z[1] = z[0]
        xs, ys, zs = Coords(*x), Coords(*y), Depths(*z)
        tally.check("double_area", (index,), lib.bkn_double_area(xs, ys), area)
        nx, ny, reciprocal = ctypes.c_uint32(), ctypes.c_uint32(), ctypes.c_uint32()
        lib.bkn_plane_gradients(xs, ys, zs, area, ctypes.byref(nx), ctypes.byref(ny), ctypes.byref(reciprocal))
        d1 = bits_of(sf.f32_sub(f32(z[1]), f32(z[0])))
        d2 = bits_of(sf.f32_sub(f32(z[2]), f32(z[0])))
        expected_nx = round_fraction(fraction_of(d1, F32) * (y[2] - y[0]) - fraction_of(d2, F32) * (y[1] - y[0]), F32)
        expected_ny = round_fraction(fraction_of(d2, F32) * (x[1] - x[0]) - fraction_of(d1, F32) * (x[2] - x[0]), F32)
        expected_reciprocal = bits_of(sf.f32_div(f32(0x3F800000), sf.i64_to_f32(sf.Int64.from_int(area))))
        tally.check("plane_nx", (index,), nx.value, expected_nx)
        tally.check("plane_ny", (index,), ny.value, expected_ny)
        tally.check("plane_reciprocal", (index,), reciprocal.value, expected_reciprocal)
    for name in ("double_area", "plane_nx", "plane_ny", "plane_reciprocal"):
        tally.report(name, started)


# Blend and resolve, written from the specification with softfloatpy operations

FORMATS = {"rgba8": 0, "rgb10a2": 1, "rgba16f": 2, "r32f": 3}


class FloatOps:
    def __init__(self, fmt):
        self.fmt = fmt
        if fmt == F16:
            self.value, self.add, self.sub, self.mul, self.lt = f16, sf.f16_add, sf.f16_sub, sf.f16_mul, sf.f16_lt
            self.one = 0x3C00
        else:
            self.value, self.add, self.sub, self.mul, self.lt = f32, sf.f32_add, sf.f32_sub, sf.f32_mul, sf.f32_lt
            self.one = 0x3F800000

    def op(self, function, x, y):
        return bits_of(function(self.value(x), self.value(y)))

    def min(self, x, y):
        return y if self.lt(self.value(y), self.value(x)) else x

    def max(self, x, y):
        return y if self.lt(self.value(x), self.value(y)) else x


def blend_factor(ops, factor, channel, source, destination, constant):
    one_minus = lambda x: ops.op(ops.sub, ops.one, x)
    table = {
        1: lambda: ops.one,
        2: lambda: source[channel],
        3: lambda: one_minus(source[channel]),
        4: lambda: destination[channel],
        5: lambda: one_minus(destination[channel]),
        6: lambda: source[3],
        7: lambda: one_minus(source[3]),
        8: lambda: destination[3],
        9: lambda: one_minus(destination[3]),
        10: lambda: constant[channel],
        11: lambda: one_minus(constant[channel]),
        12: lambda: constant[3],
        13: lambda: one_minus(constant[3]),
        14: lambda: ops.one if channel == 3 else ops.min(source[3], one_minus(destination[3])),
    }
    return table.get(factor, lambda: 0)()


def blend_channel(ops, state, channel, source, destination, constant):
    alpha = channel == 3
    equation = state["alpha_equation"] if alpha else state["color_equation"]
    source_factor = blend_factor(ops, state["src_alpha"] if alpha else state["src_color"], channel, source,
                                 destination, constant)
    destination_factor = blend_factor(ops, state["dst_alpha"] if alpha else state["dst_color"], channel, source,
                                      destination, constant)
    s, d = source[channel], destination[channel]
    if equation == 3:
        return ops.min(s, d)
    if equation == 4:
        return ops.max(s, d)
    weighted_source = ops.op(ops.mul, s, source_factor)
    weighted_destination = ops.op(ops.mul, d, destination_factor)
    if equation == 1:
        return ops.op(ops.sub, weighted_source, weighted_destination)
    if equation == 2:
        return ops.op(ops.sub, weighted_destination, weighted_source)
    return ops.op(ops.add, weighted_source, weighted_destination)


def unorm_fields(name):
    if name == "rgb10a2":
        return [(0, 10), (10, 10), (20, 10), (30, 2)]
    return [(0, 8), (8, 8), (16, 8), (24, 8)]


def saturate_f16(bits):
    if is_nan(bits, F16):
        return 0
    value = exact_f16_or_infinity(bits)
    if value < 0:
        return 0
    return 0x3C00 if value > 1 else bits


def unorm_from_f16(bits, width):
    maximum = (1 << width) - 1
    if is_nan(bits, F16):
        return 0
    return round_integer(max(Fraction(0), min(Fraction(1), exact_f16_or_infinity(bits))) * maximum)


def expected_blend(name, state, constant, source, destination):
    if name == "r32f":
        ops = FloatOps(F32)
        s = [source & 0xFFFFFFFF, 0, 0, source >> 32]
        d = [destination & 0xFFFFFFFF, 0, 0, 0x3F800000]
        k = [constant[0], 0, 0, constant[3]]
        red = blend_channel(ops, state, 0, s, d, k) if state["enable"] else s[0]
        return canonical(red, F32) if state["write_mask"] & 1 else destination & 0xFFFFFFFF
    ops = FloatOps(F16)
    k = [bits_of(sf.f32_to_f16(f32(value))) for value in constant]
    s = [(source >> (16 * channel)) & 0xFFFF for channel in range(4)]
    if name == "rgba16f":
        d = [(destination >> (16 * channel)) & 0xFFFF for channel in range(4)]
        result = destination
        for channel in range(4):
            if state["write_mask"] >> channel & 1:
                value = blend_channel(ops, state, channel, s, d, k) if state["enable"] else s[channel]
                result = result & ~(0xFFFF << (16 * channel)) | canonical(value, F16) << (16 * channel)
        return result
    fields = unorm_fields(name)
    s = [saturate_f16(value) for value in s]
    k = [saturate_f16(value) for value in k]
    d = [round_fraction(Fraction((destination >> shift) & ((1 << width) - 1), (1 << width) - 1), F16)
         for shift, width in fields]
    result = destination & 0xFFFFFFFF
    for channel, (shift, width) in enumerate(fields):
        if state["write_mask"] >> channel & 1:
            value = blend_channel(ops, state, channel, s, d, k) if state["enable"] else s[channel]
            result = result & ~(((1 << width) - 1) << shift) | unorm_from_f16(value, width) << shift
    return result


def random_color(rng, name):
    if name == "r32f":
        return random_f32(rng, 100, 135) | random_f32(rng, 100, 135) << 32
    return sum(random_f16(rng) << (16 * channel) for channel in range(4))


def check_blend(lib, tally):
    fields = [name for name, _ in BlendState._fields_]
    for name, code in FORMATS.items():
        op = "blend_" + name
        started = time.time()
        rng = seeded(op + "_random")
        for index in range(RANDOM_CASES):
            state = {
                "enable": int(rng.randrange(8) != 0),
                "src_color": rng.randrange(16), "dst_color": rng.randrange(16),
                "color_equation": rng.randrange(8),
                "src_alpha": rng.randrange(16), "dst_alpha": rng.randrange(16),
                "alpha_equation": rng.randrange(8),
                "write_mask": 0xF if rng.randrange(2) else rng.getrandbits(4),
            }
            constant = [random_f32(rng, 100, 130) for _ in range(4)]
            source = random_color(rng, name)
            if name in ("rgba8", "rgb10a2"):
                destination = rng.getrandbits(32)
            else:
                destination = random_color(rng, name)
                if name == "r32f":
                    destination &= 0xFFFFFFFF
            mask = 0xFFFFFFFFFFFFFFFF if name == "rgba16f" else 0xFFFFFFFF
            got = lib.bkn_blend(code, ctypes.byref(BlendState(*[state[f] for f in fields])),
                                (ctypes.c_uint32 * 4)(*constant), source, destination) & mask
            expected = expected_blend(name, state, constant, source, destination)
            tally.check(op, (index, source, destination), got, expected)
        tally.report(op, started)


def expected_resolve(name, samples, values):
    if samples == 1:
        return values[0]
    if name in ("rgba8", "rgb10a2"):
        result = 0
        for shift, width in unorm_fields(name):
            total = sum((value >> shift) & ((1 << width) - 1) for value in values)
            result |= ((total + samples // 2) // samples) << shift
        return result
    fmt, lanes, width = (F32, 1, 32) if name == "r32f" else (F16, 4, 16)
    ops = FloatOps(fmt)
    scale = {2: 0x3F000000, 4: 0x3E800000} if fmt == F32 else {2: 0x3800, 4: 0x3400}
    result = 0
    for lane in range(lanes):
        sample = [(value >> (width * lane)) & ((1 << width) - 1) for value in values]
        total = ops.op(ops.add, sample[0], sample[1])
        if samples == 4:
            total = ops.op(ops.add, total, ops.op(ops.add, sample[2], sample[3]))
        result |= canonical(ops.op(ops.mul, total, scale[samples]), fmt) << (width * lane)
    return result


def check_resolve(lib, tally):
    for name, code in FORMATS.items():
        op = "resolve_" + name
        started = time.time()
        rng = seeded(op + "_random")
        mask = 0xFFFFFFFFFFFFFFFF if name == "rgba16f" else 0xFFFFFFFF
        for index in range(RANDOM_CASES):
            samples = (1, 2, 4)[index % 3]
            if name == "r32f" and rng.randrange(4):
                # Nearby magnitudes, for cancellation and ties
                base = finite_f32(rng, 100, 140)
                values = [(base ^ rng.getrandbits(8) ^ (rng.getrandbits(1) << 31)) for _ in range(4)]
            elif name in ("rgba8", "rgb10a2"):
                values = [rng.getrandbits(32) for _ in range(4)]
            else:
                values = [random_color(rng, name) & mask for _ in range(4)]
            got = lib.bkn_resolve(code, samples, (ctypes.c_uint64 * 4)(*values)) & mask
            tally.check(op, (index, samples), got, expected_resolve(name, samples, values[:samples]))
        tally.report(op, started)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--library", required=True, help="shared object of the model")
    arguments = parser.parse_args()

    lib = load_model(arguments.library)
    host = lib.bkn_arith_host_check()
    if host != 0:
        print(f"check_softfloat: host floating point unsuitable (code {host})")
        print("TEST FAILED: host check")
        return 1
    print(f"softfloatpy {sf.__version__}, {RANDOM_CASES} random cases per operation")

    tally = Tally()
    check_f16_binary(lib, tally)
    check_f32_to_f16(lib, tally)
    check_f32_binary(lib, tally)
    check_i64_to_f32(lib, tally)
    check_unorm(lib, tally)
    check_shader_depth(lib, tally)
    check_fused(lib, tally)
    check_plane(lib, tally)
    check_blend(lib, tally)
    check_resolve(lib, tally)

    cases = sum(tally.cases.values())
    mismatches = sum(tally.mismatches.values())
    print(f"total: {cases} cases, {mismatches} mismatches over {len(tally.cases)} checks")
    missing = [name for name in EXPECTED_CHECKS if tally.cases.get(name, 0) == 0]
    if cases == 0 or missing:
        print(f"TEST FAILED: no cases run for {', '.join(missing) or 'any check'}")
        return 1
    if mismatches:
        print(f"TEST FAILED: {mismatches} mismatches")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
