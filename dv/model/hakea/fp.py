"""Exact binary16 and binary32 arithmetic on integers."""

import math

F16_QNAN = 0x7E00
F16_PINF = 0x7C00
F16_NINF = 0xFC00
F32_QNAN = 0x7FC00000
F32_PINF = 0x7F800000
F32_NINF = 0xFF800000
F32_NZERO = 0x80000000
F32_MIN_NORMAL = 0x00800000
F32_FLOOR_MIN = 0x31800000  # 2^-28, lower limit of the loading floor and of a pivot

ZERO, FINITE, INF, NAN = 0, 1, 2, 3

# A finite value is an integer times its format's quantum, so a sum of
# products is an exact integer before its one rounding.
F16_UNIT = -24  # exponent of the binary16 quantum
F32_UNIT = -149  # exponent of the binary32 quantum


# CLASSIFICATION AND DECODE

def f16_class(h):
    exp = (h >> 10) & 0x1F
    man = h & 0x3FF
    if exp == 0x1F:
        return NAN if man else INF
    if exp == 0 and man == 0:
        return ZERO
    return FINITE


def f32_class(x):
    exp = (x >> 23) & 0xFF
    man = x & 0x7FFFFF
    if exp == 0xFF:
        return NAN if man else INF
    if exp == 0 and man == 0:
        return ZERO
    return FINITE


def f16_is_nan(h):
    return (h & 0x7C00) == 0x7C00 and (h & 0x3FF) != 0


def f32_is_nan(x):
    return (x & 0x7F800000) == 0x7F800000 and (x & 0x7FFFFF) != 0


def f32_is_finite(x):
    return (x & 0x7F800000) != 0x7F800000


def f16_is_finite(h):
    return (h & 0x7C00) != 0x7C00


def f16_mag(h):
    """Magnitude of a finite binary16 value in units of 2^-24."""
    exp = (h >> 10) & 0x1F
    man = h & 0x3FF
    if exp == 0:
        return man
    return (man | 0x400) << (exp - 1)


def f32_mag(x):
    """Magnitude of a finite binary32 value in units of 2^-149."""
    exp = (x >> 23) & 0xFF
    man = x & 0x7FFFFF
    if exp == 0:
        return man
    return (man | 0x800000) << (exp - 1)


def _build_f16_table():
    table = []
    for h in range(0x10000):
        if (h & 0x7C00) == 0x7C00:
            table.append(None)
        else:
            mag = f16_mag(h)
            table.append(-mag if h & 0x8000 else mag)
    return table


# signed integer value of every finite binary16 code in units of 2^-24, None otherwise
F16_INT = _build_f16_table()


def f32_int(x):
    """Signed integer value of a finite binary32 value in units of 2^-149."""
    mag = f32_mag(x)
    return -mag if x & 0x80000000 else mag


# ROUNDING

def round_f32_units(value):
    """RNE32 of a nonzero signed integer in units of 2^-149."""
    sign = 0x80000000 if value < 0 else 0
    mag = -value if value < 0 else value
    width = mag.bit_length()
    if width <= 24:
        return sign | mag
    shift = width - 24
    kept = mag >> shift
    rest = mag - (kept << shift)
    half = 1 << (shift - 1)
    if rest > half or (rest == half and (kept & 1)):
        kept += 1
    bits = (shift << 23) + kept
    if bits >= F32_PINF:
        return sign | F32_PINF
    return sign | bits


def _round_mag(mag, exp2, quantum_min, precision, inf_bits, exp_shift):
    """Round mag * 2^exp2 (mag > 0) to a binary format; returns magnitude bits."""
    top = mag.bit_length() - 1 + exp2
    quantum = max(top - (precision - 1), quantum_min)
    shift = quantum - exp2
    if shift <= 0:
        kept = mag << (-shift)
    else:
        kept = mag >> shift
        rest = mag - (kept << shift)
        half = 1 << (shift - 1)
        if rest > half or (rest == half and (kept & 1)):
            kept += 1
    # one formula covers subnormals, normals and the rounding carry
    bits = ((quantum - quantum_min) << exp_shift) + kept
    if bits >= inf_bits:
        return inf_bits
    return bits


def round_f32(negative, mag, exp2):
    """RNE32 of (-1)^negative * mag * 2^exp2. A zero magnitude keeps the sign."""
    sign = 0x80000000 if negative else 0
    if mag == 0:
        return sign
    return sign | _round_mag(mag, exp2, F32_UNIT, 24, F32_PINF, 23)


def round_f16(negative, mag, exp2):
    """RNE16 of (-1)^negative * mag * 2^exp2. A zero magnitude keeps the sign."""
    sign = 0x8000 if negative else 0
    if mag == 0:
        return sign
    return sign | _round_mag(mag, exp2, F16_UNIT, 11, F16_PINF, 10)


def round_ratio_f32(negative, num, den, exp2):
    """RNE32 of (-1)^negative * num / den * 2^exp2 for positive integers."""
    # enough quotient bits that the sticky bit sits below the rounding point
    extra = max(0, 27 - (num.bit_length() - den.bit_length()))
    quotient, remainder = divmod(num << extra, den)
    sticky = 1 if remainder else 0
    return round_f32(negative, (quotient << 1) | sticky, exp2 - extra - 1)


# CONVERSIONS

def f16_to_f32(h):
    """F: binary16 widened to binary32, exact, canonical NaN."""
    cls = f16_class(h)
    negative = bool(h & 0x8000)
    if cls == NAN:
        return F32_QNAN
    if cls == INF:
        return F32_NINF if negative else F32_PINF
    return round_f32(negative, f16_mag(h), F16_UNIT)


def f32_to_f16(x):
    """H: binary32 rounded to binary16, canonical NaN."""
    cls = f32_class(x)
    negative = bool(x & 0x80000000)
    if cls == NAN:
        return F16_QNAN
    if cls == INF:
        return F16_NINF if negative else F16_PINF
    return round_f16(negative, f32_mag(x), F32_UNIT)


def cf32_to_cf16(value):
    """Hc on a (re, im) pair."""
    return (f32_to_f16(value[0]), f32_to_f16(value[1]))


def cf16_to_cf32(value):
    return (f16_to_f32(value[0]), f16_to_f32(value[1]))


def f16_to_fraction(h):
    from fractions import Fraction
    if not f16_is_finite(h):
        raise ValueError("not finite")
    return Fraction(F16_INT[h], 1 << 24)


def f32_to_fraction(x):
    from fractions import Fraction
    if not f32_is_finite(x):
        raise ValueError("not finite")
    return Fraction(f32_int(x), 1 << 149)


def fraction_to_f32(value):
    """RNE32 of an exact rational (zero gives +0)."""
    if value == 0:
        return 0
    negative = value < 0
    value = abs(value)
    return round_ratio_f32(negative, value.numerator, value.denominator, 0)


def fraction_to_f16(value):
    if value == 0:
        return 0
    negative = value < 0
    value = abs(value)
    num, den = value.numerator, value.denominator
    extra = max(0, 14 - (num.bit_length() - den.bit_length()))
    quotient, remainder = divmod(num << extra, den)
    return round_f16(negative, (quotient << 1) | (1 if remainder else 0), -extra - 1)


def f32_to_float(x):
    """Python float of a binary32 code (for reporting and the float reference only)."""
    cls = f32_class(x)
    if cls == NAN:
        return math.nan
    if cls == INF:
        return -math.inf if x & 0x80000000 else math.inf
    return math.ldexp(f32_int(x), F32_UNIT)


def f16_to_float(h):
    cls = f16_class(h)
    if cls == NAN:
        return math.nan
    if cls == INF:
        return -math.inf if h & 0x8000 else math.inf
    return math.ldexp(F16_INT[h], F16_UNIT)


def float_to_f16(value):
    """RNE16 of a Python float (stimulus generation only)."""
    from fractions import Fraction
    if math.isnan(value):
        return F16_QNAN
    if math.isinf(value):
        return F16_NINF if value < 0 else F16_PINF
    if value == 0:
        return 0x8000 if math.copysign(1.0, value) < 0 else 0
    return fraction_to_f16(Fraction(value))


def float_to_f32(value):
    from fractions import Fraction
    if math.isnan(value):
        return F32_QNAN
    if math.isinf(value):
        return F32_NINF if value < 0 else F32_PINF
    if value == 0:
        return F32_NZERO if math.copysign(1.0, value) < 0 else 0
    return fraction_to_f32(Fraction(value))


def f32_sort_key(x):
    """Exact numeric order of a non-NaN binary32 value (+0 equals -0)."""
    cls = f32_class(x)
    if cls == INF:
        big = 1 << 400
        return -big if x & 0x80000000 else big
    return f32_int(x)


# SCALAR OPERATIONS OF THE SPECIFICATION

def add_scaled(p, q, k):
    """ADD(p, q, k) = RNE32((p + q) * 2^k)."""
    cls_p = f32_class(p)
    cls_q = f32_class(q)
    if cls_p == NAN or cls_q == NAN:
        return F32_QNAN
    if cls_p == INF or cls_q == INF:
        if cls_p == INF and cls_q == INF and (p ^ q) & 0x80000000:
            return F32_QNAN
        return p if cls_p == INF else q
    total = f32_int(p) + f32_int(q)
    if total == 0:
        if cls_p == ZERO and cls_q == ZERO and (p & 0x80000000) and (q & 0x80000000):
            return F32_NZERO
        return 0
    return round_f32(total < 0, abs(total), F32_UNIT + k)


def mul_f16_f32_scaled(h, x, k):
    """RNE32(h * x * 2^k) for binary16 h and binary32 x, one rounding."""
    cls_h = f16_class(h)
    cls_x = f32_class(x)
    negative = bool((h >> 15) ^ (x >> 31))
    if cls_h == NAN or cls_x == NAN:
        return F32_QNAN
    if cls_h == INF or cls_x == INF:
        if cls_h == ZERO or cls_x == ZERO:
            return F32_QNAN
        return F32_NINF if negative else F32_PINF
    return round_f32(negative, f16_mag(h) * f32_mag(x), F16_UNIT + F32_UNIT + k)


def scale_f32(x, k):
    """RNE32(x * 2^k)."""
    cls = f32_class(x)
    if cls == NAN:
        return F32_QNAN
    if cls in (INF, ZERO):
        return x
    return round_f32(bool(x & 0x80000000), f32_mag(x), F32_UNIT + k)


def recip(x):
    """RECIP: correctly rounded binary32 1/x."""
    cls = f32_class(x)
    negative = bool(x & 0x80000000)
    if cls == NAN:
        return F32_QNAN
    if cls == ZERO:
        return F32_NINF if negative else F32_PINF
    if cls == INF:
        return F32_NZERO if negative else 0
    # 1 / (mag * 2^-149) = 2^149 / mag
    return round_ratio_f32(negative, 1, f32_mag(x), -F32_UNIT)


def rsqrt(x):
    """RSQRT: correctly rounded binary32 1/sqrt(x), by an exact integer square root."""
    cls = f32_class(x)
    negative = bool(x & 0x80000000)
    if cls == NAN:
        return F32_QNAN
    if cls == ZERO:
        return F32_NINF if negative else F32_PINF
    if negative:
        return F32_QNAN
    if cls == INF:
        return 0
    mag = f32_mag(x)
    exp2 = F32_UNIT
    if exp2 & 1:
        mag <<= 1
        exp2 -= 1
    # 1/sqrt(mag * 2^exp2) = 2^(-exp2/2) / sqrt(mag). With t fraction bits,
    # floor(2^t / sqrt(mag)) = isqrt(floor(2^(2t) / mag)).
    frac_bits = 30 + (mag.bit_length() + 1) // 2
    root = math.isqrt((1 << (2 * frac_bits)) // mag)
    exact = root * root * mag == (1 << (2 * frac_bits))
    return round_f32(False, (root << 1) | (0 if exact else 1), -exp2 // 2 - frac_bits - 1)


def f32_floor_log2(x):
    """floor(log2(x)) of a finite positive binary32 value."""
    return f32_mag(x).bit_length() - 1 + F32_UNIT


def sub_to_f16(x, y):
    """RNE16(x - y) for binary32 x and y, exact difference, IEEE special cases."""
    cls_x = f32_class(x)
    cls_y = f32_class(y)
    if cls_x == NAN or cls_y == NAN:
        return F16_QNAN
    if cls_x == INF or cls_y == INF:
        if cls_x == INF and cls_y == INF and not ((x ^ y) & 0x80000000):
            return F16_QNAN
        if cls_x == INF:
            return F16_NINF if x & 0x80000000 else F16_PINF
        return F16_PINF if y & 0x80000000 else F16_NINF
    diff = f32_int(x) - f32_int(y)
    if diff == 0:
        # x - y of two zeros is -0 only for -0 - (+0)
        if cls_x == ZERO and cls_y == ZERO and (x & 0x80000000) and not (y & 0x80000000):
            return 0x8000
        return 0
    return round_f16(diff < 0, abs(diff), F32_UNIT)
