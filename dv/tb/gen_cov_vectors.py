#!/usr/bin/env python3
"""Exact reference vectors for the hk_cov testbenches.

Writes, for the production size, the proof size and the 8-element
subarray that hk_cov is laid out with, the covariance cases
(cov_<size>.txt) read by tb_cov, tb_cov_proof and tb_cov_sub8, and the
adder and load-multiply cases (fp.txt) read by tb_cov_fp. Every value is
computed with integers and fractions from the specification's definitions,
and every case is also run through the transaction model in dv/model,
whose disagreement stops the generator.

Case format, one item per line, hexadecimal unless noted:
  count (decimal)
  index kind lambda flags tag cell name   (kind 0 row, 1 scripted matrix)
  row words, im in the upper half          (kind 0 only)
  raw re im status, element order          (accumulated or scripted)
  e (decimal) floor flags
  normalized re im, element order
"""

import argparse
import os
import random
import sys
from fractions import Fraction

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
sys.dont_write_bytecode = True
from hakea import request as model_request  # noqa: E402
from hakea.params import Params  # noqa: E402

SIZES = {"prod": {"row": 48, "m": 16}, "proof": {"row": 8, "m": 4},
         "sub8": {"row": 48, "m": 8}}

QNAN32 = 0x7FC00000
FLOOR_MIN32 = 0x31800000  # loading floor lower limit, 2^-28


# NUMBER FORMATS
class Val:
    """A decoded IEEE value: kind is 'nan', 'inf' or 'fin', sign 0 or 1."""

    __slots__ = ("kind", "sign", "mag")

    def __init__(self, kind, sign=0, mag=Fraction(0)):
        self.kind = kind
        self.sign = sign
        self.mag = mag

    def signed(self):
        return -self.mag if self.sign else self.mag


def dec16(bits):
    sign = (bits >> 15) & 1
    exp = (bits >> 10) & 0x1F
    man = bits & 0x3FF
    if exp == 0x1F:
        return Val("nan") if man else Val("inf", sign)
    if exp == 0:
        return Val("fin", sign, Fraction(man, 1 << 24))
    return Val("fin", sign, Fraction(man | 0x400, 1) * Fraction(2) ** (exp - 25))


def dec32(bits):
    sign = (bits >> 31) & 1
    exp = (bits >> 23) & 0xFF
    man = bits & 0x7FFFFF
    if exp == 0xFF:
        return Val("nan") if man else Val("inf", sign)
    if exp == 0:
        return Val("fin", sign, Fraction(man, 1 << 149))
    return Val("fin", sign, Fraction(man | 0x800000, 1) * Fraction(2) ** (exp - 150))


def floor_log2(mag):
    """floor(log2(mag)) for a positive Fraction."""
    e = mag.numerator.bit_length() - mag.denominator.bit_length()
    if Fraction(2) ** e > mag:
        e -= 1
    if Fraction(2) ** (e + 1) <= mag:
        e += 1
    return e


def round_half_even(q):
    fl = q.numerator // q.denominator
    rem = q - fl
    if rem > Fraction(1, 2) or (rem == Fraction(1, 2) and fl % 2 == 1):
        fl += 1
    return fl


def rne32(sign, mag):
    """Round a non-negative exact magnitude with a sign to binary32 bits."""
    if mag == 0:
        return sign << 31
    e = floor_log2(mag)
    if e < -126:
        q = round_half_even(mag * Fraction(2) ** 149)
        return (sign << 31) | q  # q = 2^23 lands on the smallest normal
    q = round_half_even(mag / Fraction(2) ** (e - 23))
    if q == 1 << 24:
        q >>= 1
        e += 1
    if e > 127:
        return (sign << 31) | 0x7F800000
    return (sign << 31) | ((e + 127) << 23) | (q & 0x7FFFFF)


def is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) != 0


# LANE REAL UNIT
def real_unit(a, b, c, d, e, s1, s2):
    """a..d binary16 bits, e binary32 bits, s1 and s2 +1 or -1.

    Returns (bits, invalid, overflow, nan)."""
    terms = []
    nan = False
    invalid = False
    for x, y, s in ((a, b, s1), (c, d, s2)):
        vx, vy = dec16(x), dec16(y)
        psign = vx.sign ^ vy.sign ^ (1 if s < 0 else 0)
        if vx.kind == "nan" or vy.kind == "nan":
            nan = True
            continue
        if vx.kind == "inf" or vy.kind == "inf":
            other = vy if vx.kind == "inf" else vx
            if other.kind == "fin" and other.mag == 0:
                nan = True
                invalid = True
                continue
            terms.append(Val("inf", psign))
            continue
        terms.append(Val("fin", psign, vx.mag * vy.mag))
    ve = dec32(e)
    if ve.kind == "nan":
        nan = True
    else:
        terms.append(ve)
    inf_signs = {t.sign for t in terms if t.kind == "inf"}
    if len(inf_signs) == 2:
        invalid = True
        nan = True
    if nan:
        return QNAN32, invalid, False, True
    if inf_signs:
        return (inf_signs.pop() << 31) | 0x7F800000, False, False, False
    total = sum(t.signed() for t in terms)
    if total == 0:
        neg = all(t.sign == 1 and t.mag == 0 for t in terms) and len(terms) == 3
        return (1 << 31) if neg else 0, False, False, False
    bits = rne32(1 if total < 0 else 0, abs(total))
    overflow = (bits & 0x7FFFFFFF) == 0x7F800000
    return bits, False, overflow, False


def macc(x, y, e):
    """LOP_MACC: e + x*conj(y). x, y complex binary16 (re, im), e (re, im)."""
    xr, xi = x
    yr, yi = y
    er, ei = e
    re = real_unit(xr, yr, xi, yi, er, 1, 1)
    im = real_unit(xi, yr, xr, yi, ei, 1, -1)
    # The lane status has no overflow bit, because finite terms cannot reach
    # the overflow threshold. A case that did would disprove that.
    if re[2] or im[2]:
        sys.exit(f"gen_cov_vectors: finite terms overflow: x={x} y={y} e={e}")
    status = (re[1] or im[1], re[3] or im[3])
    return (re[0], im[0]), status


# AVERAGING, LOADING AND SCALING
def add32(p, q, k):
    """ADD(p, q, k) = RNE32((p + q) * 2^k) with the IEEE zero and NaN rules."""
    vp, vq = dec32(p), dec32(q)
    if vp.kind == "nan" or vq.kind == "nan":
        return QNAN32
    if vp.kind == "inf" and vq.kind == "inf":
        return QNAN32 if vp.sign != vq.sign else (vp.sign << 31) | 0x7F800000
    if vp.kind == "inf":
        return (vp.sign << 31) | 0x7F800000
    if vq.kind == "inf":
        return (vq.sign << 31) | 0x7F800000
    total = vp.signed() + vq.signed()
    if total == 0:
        return (1 << 31) if (vp.sign and vq.sign and vp.mag == 0 and vq.mag == 0) else 0
    return rne32(1 if total < 0 else 0, abs(total) * Fraction(2) ** k)


def load32(lam, t, log2m):
    """Ld = RNE32(lambda * T * 2^-log2(M)), binary16 lambda, binary32 T."""
    vl, vt = dec16(lam), dec32(t)
    if vl.kind == "nan" or vt.kind == "nan":
        return QNAN32
    sign = vl.sign ^ vt.sign
    if vl.kind == "inf" or vt.kind == "inf":
        other = vt if vl.kind == "inf" else vl
        if other.kind == "fin" and other.mag == 0:
            return QNAN32
        return (sign << 31) | 0x7F800000
    return rne32(sign, vl.mag * vt.mag / Fraction(2) ** log2m)


def numeric_key(v):
    """Orders non-NaN values numerically, -0 equal to +0."""
    if v.kind == "inf":
        return (2 if v.sign == 0 else 0, Fraction(0))
    return (1, v.signed())


def elem_index(m, n, size_m):
    return m * size_m - (m * (m - 1)) // 2 + (n - m)


def normalize(raw, lam, size_m):
    """Steps 1 to 7. raw maps (m, n), m <= n, to (re, im) bits.

    Returns (matrix dict, e, floor, scale_invalid)."""
    log2m = size_m.bit_length() - 1

    def mirror(i):
        return size_m - 1 - i

    d = [add32(raw[(m, m)][0], raw[(mirror(m), mirror(m))][0], -1) for m in range(size_m)]
    trace = 0
    for m in range(size_m):
        trace = add32(trace, d[m], 0)
    load = load32(lam, trace, log2m)
    loaded = [add32(d[m], load, 0) for m in range(size_m)]
    if any(is_nan32(v) for v in loaded):
        g = None
    else:
        g = max((dec32(v) for v in loaded), key=numeric_key)
    if g is not None and g.kind == "fin" and g.signed() > 0:
        e = floor_log2(g.mag)
        scale_invalid = False
    else:
        e = 0
        scale_invalid = True
    fl = add32(load, 0, -e)
    vf = dec32(fl)
    if vf.kind != "fin" or vf.sign or vf.mag < Fraction(2) ** -28:
        fl = FLOOR_MIN32
    out = {}
    for m in range(size_m):
        for n in range(m, size_m):
            pm, pn = mirror(n), mirror(m)
            if m == n:
                out[(m, n)] = (add32(d[m], load, -e), 0)
            else:
                out[(m, n)] = (
                    add32(raw[(m, n)][0], raw[(pm, pn)][0], -(e + 1)),
                    add32(raw[(m, n)][1], raw[(pm, pn)][1], -(e + 1)),
                )
    return out, e, fl, scale_invalid


def normalize_in_place_wrong(raw, lam, size_m):
    """The ordering fault the mirror steps avoid: each element averaged in
    row-major order with its partner's current, possibly averaged, value."""
    good, e, _, _ = normalize(raw, lam, size_m)
    cur = dict(raw)
    for m in range(size_m):
        for n in range(m, size_m):
            if m == n:
                cur[(m, n)] = good[(m, n)]
                continue
            partner = (size_m - 1 - n, size_m - 1 - m)
            cur[(m, n)] = tuple(
                add32(cur[(m, n)][i], cur[partner][i], -(e + 1)) for i in range(2))
    return cur


# CASE GENERATION
def f16_bits(rng, kind):
    sign = rng.getrandbits(1)
    if kind == "moderate":
        exp = rng.randint(11, 19)
    elif kind == "wide":
        exp = rng.randint(0, 30)
    elif kind == "subnormal":
        return (sign << 15) | rng.randint(1, 0x3FF)
    elif kind == "large":
        exp = rng.randint(27, 30)
    else:
        raise ValueError(kind)
    return (sign << 15) | (exp << 10) | rng.getrandbits(10)


def f32_bits(rng, lo, hi):
    exp = rng.randint(lo, hi)
    return (rng.getrandbits(1) << 31) | (exp << 23) | rng.getrandbits(23)


def accumulate(row, size):
    m_len, s_len = size["m"], size["row"] - size["m"] + 1
    raw = {}
    status = [False, False]
    for m in range(m_len):
        for n in range(m, m_len):
            acc = (0, 0)
            for s in range(s_len):
                acc, st = macc(row[s + m], row[s + n], acc)
                status = [a or b for a, b in zip(status, st)]
            raw[(m, n)] = acc
    return raw, status


def row_case(rng, size, kind):
    return [(f16_bits(rng, kind), f16_bits(rng, kind)) for _ in range(size["row"])]


def make_cases(size_name, rng):
    size = SIZES[size_name]
    m_len = size["m"]
    cases = []

    def add_row(name, row, lam):
        raw, status = accumulate(row, size)
        cases.append({"name": name, "kind": "row", "row": row, "lam": lam,
                      "raw": raw, "status": status})

    def add_raw(name, raw, lam, status_map=None):
        status_map = status_map or {}
        status = [False, False]
        for st in status_map.values():
            status = [a or b for a, b in zip(status, st)]
        cases.append({"name": name, "kind": "raw", "raw": raw, "lam": lam,
                      "status": status, "status_map": status_map})

    # rows through the lane model
    add_row("row_moderate", row_case(rng, size, "moderate"), 0x2E66)
    add_row("row_moderate_2", row_case(rng, size, "moderate"), 0x3C00)
    add_row("row_wide", row_case(rng, size, "wide"), 0x1C00)
    add_row("row_subnormal", row_case(rng, size, "subnormal"), 0x3800)
    add_row("row_large", row_case(rng, size, "large"), 0x2000)
    add_row("row_zero", [(0, 0)] * size["row"], 0x3C00)
    add_row("row_zero_negative", [(0x8000, 0x8000)] * size["row"], 0x3C00)
    row = row_case(rng, size, "moderate")
    row[size["row"] // 2] = (0x7E00, row[size["row"] // 2][1])
    add_row("row_nan", row, 0x2E66)
    row = row_case(rng, size, "moderate")
    row[1] = (row[1][0], 0xFC00)
    add_row("row_inf", row, 0x2E66)
    row = row_case(rng, size, "moderate")
    row[0] = (0x7C00, 0x0000)
    row[3] = (0x0000, 0x7C00)
    add_row("row_inf_zero", row, 0x2E66)
    add_row("row_lambda_negative", row_case(rng, size, "moderate"), 0xBC00)
    add_row("row_lambda_nan", row_case(rng, size, "moderate"), 0x7E00)
    add_row("row_lambda_subnormal", row_case(rng, size, "moderate"), 0x0001)

    # scripted raw matrices
    def random_raw(lo, hi, diag_positive=True):
        raw = {}
        for m in range(m_len):
            for n in range(m, m_len):
                re = f32_bits(rng, lo, hi)
                im = f32_bits(rng, lo, hi)
                if m == n and diag_positive:
                    re &= 0x7FFFFFFF
                raw[(m, n)] = (re, im)
        return raw

    raw = random_raw(100, 150)
    wrong = normalize_in_place_wrong(raw, 0x2E66, m_len)
    good = normalize(raw, 0x2E66, m_len)[0]
    assert wrong != good, "mirror case must separate the two orders"
    add_raw("raw_mirror_order", raw, 0x2E66)
    add_raw("raw_wide", random_raw(1, 254), 0x3555)

    raw = random_raw(1, 20)
    for m in range(m_len):
        raw[(m, m)] = (rng.randint(1, 0x7FFFFF), raw[(m, m)][1])
    add_raw("raw_subnormal_g", raw, 0x0400)

    raw = random_raw(1, 3)
    for m in range(m_len):
        raw[(m, m)] = (rng.randint(1, 0x3FF), raw[(m, m)][1])
    add_raw("raw_subnormal_g_tiny", raw, 0x0001)

    raw = random_raw(250, 254)
    add_raw("raw_huge_g", raw, 0x3C00)
    raw = random_raw(252, 254)
    for m in range(m_len):
        raw[(m, m)] = (0x7F7FFFFF, raw[(m, m)][1])
    add_raw("raw_g_overflow", raw, 0x7BFF)

    raw = random_raw(110, 140, diag_positive=False)
    for m in range(m_len):
        raw[(m, m)] = (raw[(m, m)][0] | 0x80000000, raw[(m, m)][1])
    add_raw("raw_negative_diagonal", raw, 0x2E66)

    raw = random_raw(110, 140)
    raw[(0, 1)] = (QNAN32, raw[(0, 1)][1])
    raw[(1, m_len - 1)] = (raw[(1, m_len - 1)][0], 0xFF800000)
    add_raw("raw_nan_off_diagonal", raw, 0x2E66)

    raw = random_raw(110, 140)
    raw[(0, 0)] = (0x7F800000, raw[(0, 0)][1])
    add_raw("raw_inf_diagonal", raw, 0x2E66)

    raw = random_raw(110, 140)
    for key in raw:
        if rng.random() < 0.3:
            raw[key] = (raw[key][0] & 0x80000000, raw[key][1] & 0x80000000)
    add_raw("raw_signed_zeros", raw, 0x2E66)

    # the trace cancels to 2^-3 while G stays near 2^20, so Fl is 2^-31
    raw = random_raw(110, 140)
    for m in range(m_len):
        raw[(m, m)] = (0, raw[(m, m)][1])
    for m in (0, m_len - 1):
        raw[(m, m)] = (0x49800000, raw[(m, m)][1])
    for m in (1, m_len - 2):
        raw[(m, m)] = (0xC97FFFFF, raw[(m, m)][1])
    add_raw("raw_floor_clamped", raw, 0x2C00)

    raw = random_raw(110, 140)
    add_raw("raw_lambda_inf", raw, 0x7C00)
    add_raw("raw_lambda_zero", random_raw(110, 140), 0x8000)
    add_raw("raw_floor_tiny", random_raw(200, 210), 0x0001)

    status_map = {}
    elems = [(m, n) for m in range(m_len) for n in range(m, m_len)]
    status_map[rng.choice(elems)] = (True, False)
    add_raw("raw_status_invalid", random_raw(110, 140), 0x2E66, status_map)
    add_raw("raw_status_nan", random_raw(110, 140), 0x2E66,
            {rng.choice(elems): (False, True)})

    for i in range(4):
        add_raw(f"raw_random_{i}", random_raw(90, 170), rng.getrandbits(15))

    for case in cases:
        case["flags_in"] = rng.getrandbits(2)
        case["tag"] = rng.getrandbits(16)
        case["cell"] = rng.getrandbits(16)
        out, e, fl, scale_invalid = normalize(case["raw"], case["lam"], m_len)
        case["out"], case["e"], case["floor"] = out, e, fl
        inv, nan = case["status"]
        case["flags_out"] = case["flags_in"] | (scale_invalid << 4) | (inv << 5) | (nan << 7)
    return cases


# CROSS-CHECK AGAINST THE TRANSACTION MODEL
def model_check(size_name, cases):
    """Stop on any case where the model's covariance or normalization differs."""
    size = SIZES[size_name]
    m_len = size["m"]
    params = Params(row_len=size["row"], sub_len=m_len, lanes=8, angles=128, queue_depth=32)
    for case in cases:
        raw = case["raw"]
        if case["kind"] == "row":
            matrix, status = model_request.covariance(case["row"], params)
            status_pair = (bool(status & 1), bool(status & 2))
            if status_pair != tuple(case["status"]):
                sys.exit(f"gen_cov_vectors: model lane status differs in {size_name} {case['name']}")
            for (m, n), value in raw.items():
                if tuple(matrix[m][n]) != value:
                    sys.exit(f"gen_cov_vectors: model differs on R({m},{n}) "
                             f"in {size_name} {case['name']}")
        matrix = [[raw.get((m, n)) for n in range(m_len)] for m in range(m_len)]
        out, e, fl, flags, _ = model_request.forward_backward(matrix, case["lam"], params)
        scale_invalid = bool(flags & model_request.FLAG_SCALE_INVALID)
        if (e, fl, scale_invalid) != (case["e"], case["floor"], bool(case["flags_out"] & 0x10)):
            sys.exit(f"gen_cov_vectors: model differs on the exponent, floor or flags "
                     f"in {size_name} {case['name']}")
        for (m, n), value in case["out"].items():
            if tuple(out[m][n]) != value:
                sys.exit(f"gen_cov_vectors: model differs on An({m},{n}) "
                         f"in {size_name} {case['name']}")


def write_cov(path, size_name, cases):
    size = SIZES[size_name]
    m_len = size["m"]
    order = [(m, n) for m in range(m_len) for n in range(m, m_len)]
    assert [elem_index(m, n, m_len) for m, n in order] == list(range(len(order)))
    with open(path, "w", encoding="ascii") as out:
        out.write(f"{len(cases)}\n")
        for num, case in enumerate(cases):
            kind = 0 if case["kind"] == "row" else 1
            out.write(f"{num} {kind} {case['lam']:04x} {case['flags_in']:x} "
                      f"{case['tag']:04x} {case['cell']:04x} {case['name']}\n")
            if kind == 0:
                for re, im in case["row"]:
                    out.write(f"{(im << 16) | re:08x}\n")
            status_map = case.get("status_map", {})
            for key in order:
                st = status_map.get(key, (False, False))
                code = (st[0] << 1) | st[1]
                out.write(f"{case['raw'][key][0]:08x} {case['raw'][key][1]:08x} {code:x}\n")
            out.write(f"{case['e']} {case['floor']:08x} {case['flags_out']:02x}\n")
            for key in order:
                out.write(f"{case['out'][key][0]:08x} {case['out'][key][1]:08x}\n")


# ADDER AND LOAD-MULTIPLY VECTORS
def fp_vectors(rng, count):
    adds = []
    specials = [0, 0x80000000, 0x7F800000, 0xFF800000, QNAN32, 0x7FA00001,
                0x00000001, 0x80000001, 0x007FFFFF, 0x00800000, 0x7F7FFFFF, 0xFF7FFFFF]
    for a in specials:
        for b in specials:
            for k in (-1, 0, 1, -149, 149):
                adds.append((a, b, k))
    for _ in range(count):
        mode = rng.randrange(6)
        if mode == 0:
            a = rng.getrandbits(32)
            b = rng.getrandbits(32)
        elif mode == 1:
            a = f32_bits(rng, 1, 254)
            exp = max(1, min(254, ((a >> 23) & 0xFF) + rng.randint(-3, 3)))
            b = (rng.getrandbits(1) << 31) | (exp << 23) | rng.getrandbits(23)
        elif mode == 2:
            a = f32_bits(rng, 1, 254)
            b = (a ^ 0x80000000) + rng.randint(-4, 4)
            b &= 0xFFFFFFFF
        elif mode == 3:
            a = rng.getrandbits(32) & 0x807FFFFF
            b = rng.getrandbits(32) & 0x80FFFFFF
        elif mode == 4:
            a = f32_bits(rng, 1, 254)
            exp = max(1, min(254, ((a >> 23) & 0xFF) - rng.randint(20, 40)))
            b = (rng.getrandbits(1) << 31) | (exp << 23) | rng.getrandbits(23)
        else:
            a = f32_bits(rng, 100, 154)
            b = f32_bits(rng, 100, 154)
        k = rng.choice([0, -1, rng.randint(-160, 160), rng.randint(-130, -120),
                        rng.randint(120, 130)])
        adds.append((a, b, k))
    muls = []
    specials16 = [0, 0x8000, 0x7C00, 0xFC00, 0x7E00, 0x0001, 0x03FF, 0x0400, 0x7BFF, 0xFBFF,
                  0x3C00]
    for lam in specials16:
        for t in specials:
            muls.append((lam, t))
    for _ in range(count):
        lam = rng.getrandbits(16)
        mode = rng.randrange(3)
        if mode == 0:
            t = rng.getrandbits(32)
        elif mode == 1:
            t = rng.getrandbits(32) & 0x80FFFFFF
        else:
            t = f32_bits(rng, 100, 154)
        muls.append((lam, t))
    return adds, muls


def write_fp(path, rng, count):
    adds, muls = fp_vectors(rng, count)
    with open(path, "w", encoding="ascii") as out:
        out.write(f"{len(adds)} {len(muls)}\n")
        for a, b, k in adds:
            out.write(f"{a:08x} {b:08x} {k} {add32(a, b, k):08x}\n")
        for size_name in ("prod", "proof"):
            log2m = SIZES[size_name]["m"].bit_length() - 1
            for lam, t in muls:
                out.write(f"{lam:04x} {t:08x} {load32(lam, t, log2m):08x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--fp-count", type=int, default=20000)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = random.Random(args.seed)
    for size_name in ("prod", "proof"):
        cases = make_cases(size_name, rng)
        model_check(size_name, cases)
        write_cov(os.path.join(args.out, f"cov_{size_name}.txt"), size_name, cases)
    write_fp(os.path.join(args.out, "fp.txt"), rng, args.fp_count)
    # The layout size draws last, so the sets above keep their values.
    cases = make_cases("sub8", rng)
    model_check("sub8", cases)
    write_cov(os.path.join(args.out, "cov_sub8.txt"), "sub8", cases)


if __name__ == "__main__":
    main()
