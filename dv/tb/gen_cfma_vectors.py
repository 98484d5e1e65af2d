#!/usr/bin/env python3
import argparse
import importlib.util
import multiprocessing
import os
import random
import struct
import sys

# LANE OPERATION FORMAT
LOP_MAC = 0
LOP_MACC = 1
LOP_NMACC = 2
LOP_SQMAG = 3
LOP_SCALE = 4
LOP_SCALE2 = 5
OPCODES = (LOP_MAC, LOP_MACC, LOP_NMACC, LOP_SQMAG, LOP_SCALE, LOP_SCALE2)

# vector kinds, printed by the testbench with every mismatch
KIND_OPCODE = 0x01
KIND_SUBNORMAL = 0x02
KIND_CANCEL = 0x03
KIND_ZERO_INF = 0x04
KIND_NAN = 0x05
KIND_INFINITY = 0x06
KIND_LARGE = 0x07
KIND_UNDERFLOW = 0x08
KIND_ADDEND_SWEEP = 0x09
KIND_TIE = 0x0A
KIND_WINDOW_EDGE = 0x0B
KIND_ZERO_SIGN = 0x0C
KIND_RANDOM = 0x10
KIND_RANDOM_CANCEL = 0x11
KIND_MULADD = 0x20

QNAN32 = 0x7FC00000
INF32 = 0x7F800000
MAX32 = 0x7F7FFFFF
MIN_NORMAL32 = 0x00800000
MAX_SUB32 = 0x007FFFFF
ONE32 = 0x3F800000

ZERO16 = 0x0000
NEG_ZERO16 = 0x8000
ONE16 = 0x3C00
MAX16 = 0x7BFF
MIN_SUB16 = 0x0001
MAX_SUB16 = 0x03FF
MIN_NORMAL16 = 0x0400
INF16 = 0x7C00
QNAN16 = 0x7E00
SNAN16 = 0x7C01

# Every product is a multiple of 2^-48 and every addend of 2^-149, so the
# reference sums exact integers in units of 2^-149.
PRODUCT_SCALE = 149 - 48


# ---------------------------------------------------------------------------
# EXACT REFERENCE
# ---------------------------------------------------------------------------
def decode16(h):
    sign = h >> 15
    exp = (h >> 10) & 0x1F
    man = h & 0x3FF
    if exp == 0x1F:
        return ("nan" if man else "inf", sign, 0)
    if exp == 0:
        return ("fin", sign, man)
    return ("fin", sign, (man | 0x400) << (exp - 1))


def decode32(w):
    sign = w >> 31
    exp = (w >> 23) & 0xFF
    man = w & 0x7FFFFF
    if exp == 0xFF:
        return ("nan" if man else "inf", sign, 0)
    if exp == 0:
        return ("fin", sign, man)
    return ("fin", sign, (man | 0x800000) << (exp - 1))


def round32(sign, mag):
    """Round sign * mag * 2^-149 to binary32, ties to even."""
    if mag < (1 << 24):
        return (sign << 31) | mag
    shift = mag.bit_length() - 24
    kept = mag >> shift
    rest = mag & ((1 << shift) - 1)
    half = 1 << (shift - 1)
    if rest > half or (rest == half and kept & 1):
        kept += 1
        if kept == 1 << 24:
            kept >>= 1
            shift += 1
    biased = shift + 1
    if biased >= 0xFF:
        return (sign << 31) | INF32
    return (sign << 31) | (biased << 23) | (kept & 0x7FFFFF)


def product(a, b, negate):
    """One product term as (class, sign, magnitude in 2^-48, invalid)."""
    ca, sa, ma = decode16(a)
    cb, sb, mb = decode16(b)
    sign = sa ^ sb ^ negate
    if ca == "nan" or cb == "nan":
        return ("nan", sign, 0, False)
    if (ca == "inf" and cb == "fin" and mb == 0) or (cb == "inf" and ca == "fin" and ma == 0):
        return ("nan", sign, 0, True)
    if ca == "inf" or cb == "inf":
        return ("inf", sign, 0, False)
    return ("fin", sign, ma * mb, False)


def real_unit(a, b, negate_ab, c, d, negate_cd, e):
    """RNE32(s1*a*b + s2*c*d + e) and the (invalid, overflow, nan) bits."""
    first = product(a, b, negate_ab)
    second = product(c, d, negate_cd)
    ce, se, me = decode32(e)
    terms = [first[:3], second[:3], (ce, se, me)]
    has_nan = any(t[0] == "nan" for t in terms)
    inf_signs = {t[1] for t in terms if t[0] == "inf"}
    opposite = len(inf_signs) == 2
    invalid = first[3] or second[3] or opposite
    if has_nan or opposite:
        return QNAN32, invalid, False, True
    if inf_signs:
        return (inf_signs.pop() << 31) | INF32, invalid, False, False
    total = 0
    for index, (_, sign, mag) in enumerate(terms):
        scaled = mag << PRODUCT_SCALE if index < 2 else mag
        total += -scaled if sign else scaled
    if total == 0:
        negative = all(t[1] == 1 and t[2] == 0 for t in terms)
        return (0x80000000 if negative else 0), False, False, False
    result = round32(1 if total < 0 else 0, abs(total))
    overflow = (result & 0x7FFFFFFF) == INF32
    return result, False, overflow, False


def lane_units(opc, x, y):
    """Operands (a, b, s1 negative, c, d, s2 negative) of the real and imaginary units."""
    xr, xi = x & 0xFFFF, x >> 16
    yr, yi = y & 0xFFFF, y >> 16
    zero = ZERO16
    table = {
        LOP_MAC: ((xr, yr, 0, xi, yi, 1), (xr, yi, 0, xi, yr, 0)),
        LOP_MACC: ((xr, yr, 0, xi, yi, 0), (xi, yr, 0, xr, yi, 1)),
        LOP_NMACC: ((xr, yr, 1, xi, yi, 1), (xi, yr, 1, xr, yi, 0)),
        LOP_SQMAG: ((xr, xr, 0, xi, xi, 0), (zero, zero, 0, zero, zero, 0)),
        LOP_SCALE: ((xr, yr, 0, zero, zero, 0), (xi, yr, 0, zero, zero, 0)),
        LOP_SCALE2: ((xr, yr, 0, xr, yi, 0), (xi, yr, 0, xi, yi, 0)),
    }
    return table[opc]


def lane_op(opc, x, y, e):
    """Expected 64-bit value and status (invalid, nan as bits 1..0)."""
    value = 0
    status = 0
    for part, operands in enumerate(lane_units(opc, x, y)):
        e_part = (e >> (32 * part)) & 0xFFFFFFFF
        result, invalid, overflow, nan = real_unit(*operands, e_part)
        # The lane status has no overflow bit, because finite terms cannot
        # reach the overflow threshold. A vector that did would disprove that.
        if overflow:
            sys.exit(f"gen_cfma_vectors: finite terms overflow: opc={opc} x={x:08x} "
                     f"y={y:08x} e={e:016x}")
        value |= result << (32 * part)
        status |= (invalid << 1) | int(nan)
    return value, status


def vector(kind, opc, x, y, e):
    value, status = lane_op(opc, x, y, e)
    return (kind, opc, x, y, e, value, status)


# ---------------------------------------------------------------------------
# PLACING ONE REAL-UNIT CASE ON A LANE
# ---------------------------------------------------------------------------
def negate16(h):
    return h ^ 0x8000


def on_real_unit(kind, a, b, negate_ab, c, d, negate_cd, e, other_e):
    """Lane operation whose real unit computes the given case."""
    if (negate_ab, negate_cd) == (0, 1):
        opc, x, y = LOP_MAC, (a, c), (b, d)
    elif (negate_ab, negate_cd) == (0, 0):
        opc, x, y = LOP_MACC, (a, c), (b, d)
    elif (negate_ab, negate_cd) == (1, 1):
        opc, x, y = LOP_NMACC, (a, c), (b, d)
    else:
        opc, x, y = LOP_NMACC, (a, c), (b, negate16(d))
    return vector(kind, opc, x[0] | (x[1] << 16), y[0] | (y[1] << 16), e | (other_e << 32))


def on_imag_unit(kind, a, b, negate_ab, c, d, negate_cd, e, other_e):
    """Lane operation whose imaginary unit computes the given case."""
    if (negate_ab, negate_cd) == (0, 0):
        opc, x, y = LOP_MAC, (a, c), (d, b)
    elif (negate_ab, negate_cd) == (0, 1):
        opc, x, y = LOP_MACC, (c, a), (b, d)
    elif (negate_ab, negate_cd) == (1, 0):
        opc, x, y = LOP_NMACC, (c, a), (b, d)
    else:
        opc, x, y = LOP_NMACC, (c, a), (b, negate16(d))
    return vector(kind, opc, x[0] | (x[1] << 16), y[0] | (y[1] << 16), other_e | (e << 32))


def both_units(kind, a, b, negate_ab, c, d, negate_cd, e, other_e=0x40400000):
    case = (a, b, negate_ab, c, d, negate_cd, e, other_e)
    return [on_real_unit(kind, *case), on_imag_unit(kind, *case)]


def half_pow2(k):
    """binary16 2^k for -24 <= k <= 15."""
    if k >= -14:
        return (k + 15) << 10
    return 1 << (k + 24)


def single_pow2(k):
    """binary32 2^k for -149 <= k <= 127."""
    if k >= -126:
        return (k + 127) << 23
    return 1 << (k + 149)


def bits_of(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


# ---------------------------------------------------------------------------
# DIRECTED VECTORS
# ---------------------------------------------------------------------------
def directed():
    out = []

    # every opcode on plain values, and on random finite values
    rng = random.Random(7)
    plain_x = 0x3C00 | (0x4000 << 16)  # 1 + 2i
    plain_y = 0x4200 | (0x4400 << 16)  # 3 + 4i
    plain_e = bits_of(5.0) | (bits_of(6.0) << 32)
    for opc in OPCODES:
        out.append(vector(KIND_OPCODE, opc, plain_x, plain_y, plain_e))
        out.append(vector(KIND_OPCODE, opc, plain_y, plain_x, 0))
        for _ in range(40):
            x = rand_finite16(rng) | (rand_finite16(rng) << 16)
            y = rand_finite16(rng) | (rand_finite16(rng) << 16)
            e = rand_finite32(rng) | (rand_finite32(rng) << 32)
            out.append(vector(KIND_OPCODE, opc, x, y, e))

    # subnormal products, alone and against addends, rounding to normal
    subnormals = [MIN_SUB16, 0x0002, 0x0155, 0x0200, MAX_SUB16]
    partners = [MIN_SUB16, MAX_SUB16, MIN_NORMAL16, ONE16, 0x3555, MAX16]
    for a in subnormals:
        for b in partners:
            for e in (0, 0x80000000, 1, MIN_NORMAL32, ONE32, 0x2F800000):
                out += both_units(KIND_SUBNORMAL, a, b, 0, ZERO16, ZERO16, 0, e)
            out += both_units(KIND_SUBNORMAL, a, b, 0, negate16(a), b, 0, 0)
            out += both_units(KIND_SUBNORMAL, a, b, 1, MAX16, MAX16, 0, 0)
            out += both_units(KIND_SUBNORMAL, MAX16, MAX16, 0, a, b, 1, 0)

    # exact cancellation to +0
    for a, b in ((ONE16, ONE16), (MAX16, MAX16), (MIN_SUB16, MIN_SUB16), (0x3555, 0x0123),
                 (MAX_SUB16, MAX16)):
        for e in (0, 0x80000000):
            out += both_units(KIND_CANCEL, a, b, 0, a, b, 1, e)
            out += both_units(KIND_CANCEL, a, b, 1, b, a, 0, e)
        exact = product(a, b, 0)[2] << PRODUCT_SCALE
        negated = round32(1, exact)
        out += both_units(KIND_CANCEL, a, b, 0, ZERO16, ONE16, 0, negated)
        out += both_units(KIND_CANCEL, a, b, 0, NEG_ZERO16, ONE16, 0, negated)
        out += both_units(KIND_CANCEL, a, b, 1, ZERO16, ZERO16, 1, negated ^ 0x80000000)

    # signs of zero sums
    zeros = (ZERO16, NEG_ZERO16)
    for a in zeros:
        for b in (ONE16, negate16(ONE16), ZERO16):
            for c in zeros:
                for negate_ab in (0, 1):
                    for negate_cd in (0, 1):
                        for e in (0, 0x80000000):
                            out += both_units(KIND_ZERO_SIGN, a, b, negate_ab, c, ONE16, negate_cd, e)
    for opc in OPCODES:
        for x in (0x80008000, 0x00008000, 0x80000000, 0):
            for y in (0x80008000, 0x3C00BC00, 0):
                for e in (0x8000000080000000, 0x80000000, 0):
                    out.append(vector(KIND_ZERO_SIGN, opc, x, y, e))

    # zero times infinity
    for a, b in ((ZERO16, INF16), (INF16, ZERO16), (NEG_ZERO16, INF16), (INF16, NEG_ZERO16),
                 (MIN_SUB16, INF16)):
        for e in (ONE32, INF32, INF32 | 0x80000000, QNAN32, 0x7F800001):
            out += both_units(KIND_ZERO_INF, a, b, 0, ONE16, ONE16, 0, e)
            out += both_units(KIND_ZERO_INF, ONE16, ONE16, 1, a, b, 0, e)

    # NaN propagation, quiet and signaling patterns of either sign
    nan16 = (QNAN16, SNAN16, 0xFE00, 0x7FFF, 0xFC01)
    nan32 = (QNAN32, 0x7F800001, 0xFFC00000, 0x7FFFFFFF, 0xFF800001)
    for n in nan16:
        for position in range(4):
            operands = [ONE16, 0x4000, 0x3555, 0x0200]
            operands[position] = n
            out += both_units(KIND_NAN, operands[0], operands[1], 0, operands[2], operands[3], 1,
                              ONE32)
            operands[(position + 1) % 4] = INF16
            out += both_units(KIND_NAN, operands[0], operands[1], 0, operands[2], operands[3], 1,
                              INF32)
            operands[(position + 1) % 4] = ZERO16
            out += both_units(KIND_NAN, operands[0], operands[1], 0, operands[2], operands[3], 1, 0)
    for n in nan32:
        for a, b in ((ONE16, ONE16), (INF16, ONE16), (ZERO16, INF16), (ZERO16, ZERO16)):
            out += both_units(KIND_NAN, a, b, 0, INF16, ONE16, 1, n)
    # a NaN factor next to opposite infinities
    out += both_units(KIND_NAN, QNAN16, ONE16, 0, INF16, ONE16, 0, INF32 | 0x80000000)

    # infinities
    for a in (INF16, negate16(INF16)):
        for e in (ONE32, INF32, INF32 | 0x80000000, MAX32, 0):
            for negate_cd in (0, 1):
                out += both_units(KIND_INFINITY, a, ONE16, 0, INF16, MAX16, negate_cd, e)
                out += both_units(KIND_INFINITY, a, MIN_SUB16, 0, ONE16, ONE16, negate_cd, e)
    for e in (INF32, INF32 | 0x80000000):
        out += both_units(KIND_INFINITY, MAX16, MAX16, 0, MAX16, MAX16, 0, e)

    # largest magnitudes, where a finite sum could overflow
    for e in (MAX32, MAX32 | 0x80000000, 0x7F7FFFFE, 0x7F000000, 0x5E800000, 0x5E7FFFFF,
              0x5F000000, 0x5EFFFFFF, 0x5F800000):
        for negate_ab in (0, 1):
            for negate_cd in (0, 1):
                out += both_units(KIND_LARGE, MAX16, MAX16, negate_ab, MAX16, MAX16, negate_cd, e)
                out += both_units(KIND_LARGE, MAX16, MAX16, negate_ab, MIN_SUB16, MIN_SUB16,
                                  negate_cd, e)

    # underflow, results below the smallest normal
    for e in (1, 0x80000001, MAX_SUB32, 0x807FFFFF, 0x00400000, MIN_NORMAL32, 0x80800000):
        out += both_units(KIND_UNDERFLOW, ZERO16, MAX16, 0, NEG_ZERO16, ONE16, 0, e)
        out += both_units(KIND_UNDERFLOW, MAX16, MAX16, 0, MAX16, MAX16, 1, e)
        out += both_units(KIND_UNDERFLOW, MIN_SUB16, MIN_SUB16, 0, MIN_SUB16, MIN_SUB16, 1, e)
        out += both_units(KIND_UNDERFLOW, 0x0155, 0x3C01, 1, 0x3C01, 0x0155, 0, e)

    # every addend exponent against the smallest and largest products
    product_sets = (
        (MIN_SUB16, MIN_SUB16, 0, ZERO16, ZERO16, 0),
        (MIN_SUB16, MIN_SUB16, 1, ZERO16, ZERO16, 0),
        (MIN_SUB16, MIN_SUB16, 0, MIN_SUB16, 0x0003, 1),
        (MAX16, MAX16, 0, MIN_SUB16, MIN_SUB16, 0),
        (MAX16, MAX16, 1, MIN_SUB16, MIN_SUB16, 0),
        (MAX16, MAX16, 1, MAX16, MAX16, 1),
        (ONE16, 0x3555, 0, MIN_SUB16, MIN_SUB16, 1),
    )
    for exp in range(0xFF):
        for man in (0, 1, 0x400000, MAX_SUB32):
            for sign in (0, 1):
                e = (sign << 31) | (exp << 23) | man
                for operands in product_sets:
                    out.append(on_real_unit(KIND_ADDEND_SWEEP, *operands, e, e ^ 0x80000000))

    # ties to even and a sticky bit past the tie
    two_m12 = half_pow2(-12)
    two_m13 = half_pow2(-13)
    for e in (ONE32, ONE32 + 1, ONE32 | 0x80000000, (ONE32 + 1) | 0x80000000):
        for negate_ab in (0, 1):
            for c, d in ((ZERO16, ZERO16), (MIN_SUB16, MIN_SUB16)):
                for negate_cd in (0, 1):
                    out += both_units(KIND_TIE, two_m12, two_m12, negate_ab, c, d, negate_cd, e)
                    out += both_units(KIND_TIE, two_m12, two_m13, negate_ab, c, d, negate_cd, e)
    # tie at the smallest normal binade of a product sum
    for e in (single_pow2(-48), single_pow2(-49) | 0x80000000, single_pow2(-72) + 1):
        out += both_units(KIND_TIE, MIN_SUB16, MIN_SUB16, 0, MIN_SUB16, 0x0002, 1, e)

    # addend at the edges of the sum window
    rng = random.Random(11)
    for exp in list(range(60, 90)) + list(range(175, 195)):
        for _ in range(12):
            e = (rng.getrandbits(1) << 31) | (exp << 23) | rng.getrandbits(23)
            a, b, c, d = (rand_finite16(rng) for _ in range(4))
            out += both_units(KIND_WINDOW_EDGE, a, b, rng.getrandbits(1), c, d, rng.getrandbits(1),
                              e, rand_finite32(rng))
    for exp in range(60, 90):
        for _ in range(12):
            man = rng.getrandbits(23)
            e = (rng.getrandbits(1) << 31) | (exp << 23) | man
            out += both_units(KIND_WINDOW_EDGE, MIN_SUB16, rng.randrange(1, 0x400),
                              rng.getrandbits(1), ZERO16, ZERO16, 0, e)
    return out


# ---------------------------------------------------------------------------
# RANDOM OPERANDS
# ---------------------------------------------------------------------------
def rand_finite16(rng):
    return (rng.getrandbits(1) << 15) | (rng.randrange(0, 0x1F) << 10) | rng.getrandbits(10)


def rand_finite32(rng):
    return (rng.getrandbits(1) << 31) | (rng.randrange(0, 0xFF) << 23) | rng.getrandbits(23)


def rand16(rng):
    sign = rng.getrandbits(1) << 15
    pick = rng.random()
    if pick < 0.30:
        return rng.getrandbits(16)
    if pick < 0.42:
        return sign | rng.randrange(1, 0x400)
    if pick < 0.48:
        return sign
    if pick < 0.51:
        return sign | INF16
    if pick < 0.54:
        return sign | INF16 | rng.randrange(1, 0x400)
    if pick < 0.64:
        return sign | (rng.randrange(27, 31) << 10) | rng.getrandbits(10)
    if pick < 0.74:
        return sign | (rng.randrange(1, 4) << 10) | rng.getrandbits(10)
    return sign | (rng.randrange(8, 23) << 10) | rng.getrandbits(10)


def product_sum(operands):
    """Exact sum of the two products of one unit in units of 2^-149, or None."""
    a, b, negate_ab, c, d, negate_cd = operands
    total = 0
    for term in (product(a, b, negate_ab), product(c, d, negate_cd)):
        if term[0] != "fin":
            return None
        scaled = term[2] << PRODUCT_SCALE
        total += -scaled if term[1] else scaled
    return total


def rand32(rng, operands):
    sign = rng.getrandbits(1) << 31
    pick = rng.random()
    if pick < 0.15:
        return rng.getrandbits(32)
    if pick < 0.22:
        return sign | rng.randrange(1, 0x800000)
    if pick < 0.27:
        return sign
    if pick < 0.29:
        return sign | INF32
    if pick < 0.31:
        return sign | INF32 | rng.randrange(1, 0x800000)
    if pick < 0.36:
        return sign | (rng.choice((74, 75, 76, 77, 183, 184, 185, 186, 254)) << 23) | \
            rng.getrandbits(23)
    total = product_sum(operands)
    if not total:
        return rand_finite32(rng)
    if pick < 0.70:
        # addend near the product sum, from far below to far above it
        exp = total.bit_length() - 24 + 1 + rng.randrange(-70, 40)
        exp = min(max(exp, 0), 254)
        return sign | (exp << 23) | rng.getrandbits(23)
    # addend that cancels the product sum to a few ulps
    near = round32(0 if total < 0 else 1, abs(total))
    return (near + rng.randrange(-3, 4)) & 0xFFFFFFFF


def random_vectors(seed, count, kind):
    rng = random.Random(seed)
    out = []
    for _ in range(count):
        opc = rng.choice(OPCODES)
        x = rand16(rng) | (rand16(rng) << 16)
        y = rand16(rng) | (rand16(rng) << 16)
        units = lane_units(opc, x, y)
        if kind == KIND_RANDOM_CANCEL:
            e = 0
            for part, operands in enumerate(units):
                total = product_sum(operands)
                if total:
                    near = round32(0 if total < 0 else 1, abs(total))
                    near = (near + rng.randrange(-2, 3)) & 0xFFFFFFFF
                else:
                    near = rand_finite32(rng)
                e |= near << (32 * part)
        else:
            e = rand32(rng, units[0]) | (rand32(rng, units[1]) << 32)
        out.append(vector(kind, opc, x, y, e))
    return out


# ---------------------------------------------------------------------------
# SOFTFLOAT COMPARISON
# ---------------------------------------------------------------------------
# Each lane operation puts one general a*b + e on one real unit, with a
# second product of -0 that leaves mulAdd unchanged. The other unit is
# checked against the exact reference.
def muladd_case(variant, a, b):
    """Opcode, x, y and the unit (0 real, 1 imaginary) that computes mulAdd(a, b, e)."""
    if variant == 0:
        return LOP_MAC, a | (ZERO16 << 16), b | (ZERO16 << 16), 0
    if variant == 1:
        return LOP_MACC, a | (NEG_ZERO16 << 16), b | (ZERO16 << 16), 0
    if variant == 2:
        return LOP_NMACC, negate16(a) | (ZERO16 << 16), b | (ZERO16 << 16), 0
    if variant == 3:
        return LOP_MACC, negate16(a) | (NEG_ZERO16 << 16), ZERO16 | (b << 16), 1
    return LOP_MAC, NEG_ZERO16 | (a << 16), b | (ZERO16 << 16), 1


def muladd_chunk(args):
    seed, count = args
    import softfloatpy as sf

    rng = random.Random(seed)
    out = []
    disagreements = []
    for _ in range(count):
        a = rand16(rng)
        b = rand16(rng)
        e = rand32(rng, (a, b, 0, NEG_ZERO16, ZERO16, 0))
        other_e = rand32(rng, (a, b, 0, ZERO16, ZERO16, 0))
        opc, x, y, imag = muladd_case(rng.randrange(5), a, b)
        shift = 32 * imag
        e_lane = (e << shift) | (other_e << (32 - shift))
        value, status = lane_op(opc, x, y, e_lane)
        fa = sf.Float16.from_bytes(a.to_bytes(2, "big")).to_f32()
        fb = sf.Float16.from_bytes(b.to_bytes(2, "big")).to_f32()
        fe = sf.Float32.from_bytes(e.to_bytes(4, "big"))
        soft = int.from_bytes(sf.f32_mul_add(fa, fb, fe).to_bytes(), "big")
        if (soft & 0x7F800000) == 0x7F800000 and (soft & 0x7FFFFF):
            soft = QNAN32
        model = (value >> shift) & 0xFFFFFFFF
        if model != soft:
            disagreements.append((a, b, e, soft, model))
        value = (value & ~(0xFFFFFFFF << shift)) | (soft << shift)
        out.append((KIND_MULADD, opc, x, y, e_lane, value, status))
    return out, disagreements


def muladd_vectors(seed, count, jobs):
    chunk = 20000
    tasks = [(seed * 1000003 + index, min(chunk, count - start))
             for index, start in enumerate(range(0, count, chunk))]
    with multiprocessing.Pool(jobs) as pool:
        parts = pool.map(muladd_chunk, tasks)
    out = []
    disagreements = []
    for vectors, bad in parts:
        out += vectors
        disagreements += bad
    return out, disagreements


def random_parallel(seed, count, kind, jobs):
    chunk = 20000
    tasks = [(seed * 7919 + index, min(chunk, count - start), kind)
             for index, start in enumerate(range(0, count, chunk))]
    with multiprocessing.Pool(jobs) as pool:
        parts = pool.starmap(random_vectors, tasks)
    return [v for part in parts for v in part]


# ---------------------------------------------------------------------------
# OUTPUT
# ---------------------------------------------------------------------------
def write(path, vectors):
    with open(path, "w") as handle:
        handle.write(f"{len(vectors):08x}\n")
        for kind, opc, x, y, e, value, status in vectors:
            handle.write(f"{kind:02x} {opc:x} {x:08x} {y:08x} {e:016x} {value:016x} {status:x}\n")


def main():
    parser = argparse.ArgumentParser(
        description="Lane vectors for tb_cfma from an exact reference of the lane arithmetic.")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=300000, help="random operations")
    parser.add_argument("--cancel", type=int, default=100000, help="cancelling random operations")
    parser.add_argument("--muladd", type=int, default=1000000, help="softfloat mulAdd cases")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()

    if importlib.util.find_spec("softfloatpy") is None:
        sys.exit("gen_cfma_vectors: softfloatpy is not installed (pip install softfloatpy)")

    os.makedirs(args.out, exist_ok=True)
    directed_set = directed()
    random_set = random_parallel(args.seed, args.random, KIND_RANDOM, args.jobs)
    random_set += random_parallel(args.seed + 1, args.cancel, KIND_RANDOM_CANCEL, args.jobs)
    muladd_set, disagreements = muladd_vectors(args.seed, args.muladd, args.jobs)
    for a, b, e, soft, model in disagreements[:20]:
        print(f"gen_cfma_vectors: reference disagrees with softfloat mulAdd: a={a:04x} b={b:04x} "
              f"e={e:08x} softfloat={soft:08x} reference={model:08x}")
    write(os.path.join(args.out, "directed.txt"), directed_set)
    write(os.path.join(args.out, "random.txt"), random_set)
    write(os.path.join(args.out, "muladd.txt"), muladd_set)
    print(f"gen_cfma_vectors: {len(directed_set)} directed, {len(random_set)} random, "
          f"{len(muladd_set)} mulAdd vectors, {len(disagreements)} reference disagreements")
    if disagreements:
        sys.exit(1)


if __name__ == "__main__":
    main()
