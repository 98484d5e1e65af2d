"""Lane real unit and the six complex lane operations."""

from .fp import (F16_INT, F32_NINF, F32_NZERO, F32_PINF, F32_QNAN, INF,
                 NAN, ZERO, f16_class, f32_class, f32_int, round_f32_units)

LOP_MAC, LOP_MACC, LOP_NMACC, LOP_SQMAG, LOP_SCALE, LOP_SCALE2 = range(6)

OPCODE_NAMES = ["MAC", "MACC", "NMACC", "SQMAG", "SCALE", "SCALE2"]

# status bits of a lane result
ST_INVALID = 1
ST_NAN = 2

_PRODUCT_SHIFT = 101  # 2^-48 products to the 2^-149 unit


def _special(a, b, c, d, e, s1, s2):
    """Real unit when some operand is infinite or NaN."""
    invalid = False
    nan = False
    pos_inf = False
    neg_inf = False
    for x, y, s in ((a, b, s1), (c, d, s2)):
        cx = f16_class(x)
        cy = f16_class(y)
        if cx == NAN or cy == NAN:
            nan = True
            continue
        if (cx == INF and cy == ZERO) or (cx == ZERO and cy == INF):
            invalid = True
            nan = True
            continue
        if cx == INF or cy == INF:
            negative = ((x >> 15) ^ (y >> 15) ^ (1 if s < 0 else 0)) & 1
            if negative:
                neg_inf = True
            else:
                pos_inf = True
    ce = f32_class(e)
    if ce == NAN:
        nan = True
    elif ce == INF:
        if e & 0x80000000:
            neg_inf = True
        else:
            pos_inf = True
    if pos_inf and neg_inf:
        invalid = True
        nan = True
    status = ST_INVALID if invalid else 0
    if nan:
        return F32_QNAN, status | ST_NAN
    if pos_inf:
        return F32_PINF, status
    return F32_NINF, status


def real_unit(a, b, c, d, e, s1, s2):
    """RNE32(s1*a*b + s2*c*d + e), returns (bits, status)."""
    ka = F16_INT[a]
    kb = F16_INT[b]
    kc = F16_INT[c]
    kd = F16_INT[d]
    if ka is None or kb is None or kc is None or kd is None or (e & 0x7F800000) == 0x7F800000:
        return _special(a, b, c, d, e, s1, s2)
    p1 = ka * kb
    p2 = kc * kd
    products = (p1 if s1 > 0 else -p1) + (p2 if s2 > 0 else -p2)
    total = (products << _PRODUCT_SHIFT) + f32_int(e)
    if total:
        return round_f32_units(total), 0
    # exact zero: -0 only when every term is a zero of negative sign
    if p1 == 0 and p2 == 0 and (e & 0x7FFFFFFF) == 0 and (e & 0x80000000):
        neg1 = ((a >> 15) ^ (b >> 15) ^ (1 if s1 < 0 else 0)) & 1
        neg2 = ((c >> 15) ^ (d >> 15) ^ (1 if s2 < 0 else 0)) & 1
        if neg1 and neg2:
            return F32_NZERO, 0
    return 0, 0


_POS_ZERO = 0


def lane_op(opc, x, y, e):
    """One complex lane operation.

    x and y are (re, im) binary16 pairs, e a (re, im) binary32 pair. Returns
    ((re, im), status) with status the OR of the two real units' bits.
    """
    xr, xi = x
    yr, yi = y
    er, ei = e
    z = _POS_ZERO
    if opc == LOP_MACC:
        re, st_re = real_unit(xr, yr, xi, yi, er, 1, 1)
        im, st_im = real_unit(xi, yr, xr, yi, ei, 1, -1)
    elif opc == LOP_NMACC:
        re, st_re = real_unit(xr, yr, xi, yi, er, -1, -1)
        im, st_im = real_unit(xi, yr, xr, yi, ei, -1, 1)
    elif opc == LOP_MAC:
        re, st_re = real_unit(xr, yr, xi, yi, er, 1, -1)
        im, st_im = real_unit(xr, yi, xi, yr, ei, 1, 1)
    elif opc == LOP_SQMAG:
        re, st_re = real_unit(xr, xr, xi, xi, er, 1, 1)
        im, st_im = real_unit(z, z, z, z, ei, 1, 1)
    elif opc == LOP_SCALE:
        re, st_re = real_unit(xr, yr, z, z, er, 1, 1)
        im, st_im = real_unit(xi, yr, z, z, ei, 1, 1)
    elif opc == LOP_SCALE2:
        re, st_re = real_unit(xr, yr, xr, yi, er, 1, 1)
        im, st_im = real_unit(xi, yr, xi, yi, ei, 1, 1)
    else:
        raise ValueError("bad opcode %r" % (opc,))
    return (re, im), st_re | st_im


def pack_cf16(value):
    return (value[1] << 16) | value[0]


def unpack_cf16(word):
    return (word & 0xFFFF, (word >> 16) & 0xFFFF)


def pack_cf32(value):
    return (value[1] << 32) | value[0]


def unpack_cf32(word):
    return (word & 0xFFFFFFFF, (word >> 32) & 0xFFFFFFFF)
