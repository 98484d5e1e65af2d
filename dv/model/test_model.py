#!/usr/bin/env python3
"""Self-tests of the transaction model. Run with python3 -m pytest or as a script."""

import math
import os
import sys
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hakea import capon_ref, fp, host, iqc, iqsignal, lane, operands, request, scenario  # noqa: E402
from hakea.params import PRODUCTION, PROOF  # noqa: E402

try:
    import softfloatpy as sf
except ImportError:  # a missing cross-check library fails the tests that need it
    sf = None

RANDOM_CASES = 20000


def need_softfloat():
    assert sf is not None, "softfloatpy is not installed (pip install softfloatpy)"


def sf32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def sf16(bits):
    return sf.Float16.from_bytes(bits.to_bytes(2, "big"))


def bits32(value):
    return int.from_bytes(value.to_bytes(), "big")


def bits16(value):
    return int.from_bytes(value.to_bytes(), "big")


def same_f32(a, b):
    """Equal codes, or both NaN."""
    return a == b or (fp.f32_is_nan(a) and fp.f32_is_nan(b))


# FORMAT CONVERSIONS

def test_f16_widen_and_narrow_every_code():
    need_softfloat()
    for h in range(0x10000):
        wide = fp.f16_to_f32(h)
        if fp.f16_is_nan(h):
            assert wide == fp.F32_QNAN
            assert fp.f32_to_f16(wide) == fp.F16_QNAN
            continue
        assert wide == bits32(sf.f16_to_f32(sf16(h))), hex(h)
        assert fp.f32_to_f16(wide) == h, hex(h)


def test_f32_to_f16_against_softfloat():
    need_softfloat()
    rng = np.random.default_rng(1)
    for _ in range(RANDOM_CASES):
        x = operands.f32_by_class(rng, [0.05, 0.1, 0.2, 0.55, 0.1, 0.0])
        if rng.random() < 0.3:
            x = (x & 0x807FFFFF) | (int(rng.integers(100, 145)) << 23)
        got = fp.f32_to_f16(x)
        want = bits16(sf.f32_to_f16(sf32(x)))
        assert got == want or (fp.f16_is_nan(got) and fp.f16_is_nan(want)), hex(x)


def test_rounding_boundaries():
    # largest binary32 and the overflow threshold 2^128 * (1 - 2^-25)
    assert fp.fraction_to_f32(Fraction(2) ** 128 * (1 - Fraction(1, 2 ** 24))) == 0x7F7FFFFF
    assert fp.fraction_to_f32(Fraction(2) ** 128 * (1 - Fraction(1, 2 ** 25))) == fp.F32_PINF
    below = Fraction(2) ** 128 * (1 - Fraction(1, 2 ** 25)) - Fraction(1, 2 ** 200)
    assert fp.fraction_to_f32(below) == 0x7F7FFFFF
    # half the smallest subnormal rounds to zero (even), a little more rounds up
    tiny = Fraction(1, 2 ** 150)
    assert fp.fraction_to_f32(tiny) == 0
    assert fp.fraction_to_f32(tiny * 3) == 2
    assert fp.fraction_to_f32(tiny + Fraction(1, 2 ** 200)) == 1
    # subnormal to normal carry
    assert fp.fraction_to_f32(Fraction(2 ** 24 - 1, 2 ** 150)) == 0x00800000
    # binary16 overflow threshold 65520
    assert fp.fraction_to_f16(Fraction(65519)) == 0x7BFF
    assert fp.fraction_to_f16(Fraction(65520)) == 0x7C00
    assert fp.fraction_to_f16(Fraction(2 ** 11 - 1, 2 ** 25)) == 0x0400


# REAL UNIT

def test_real_unit_against_softfloat_muladd():
    """One product -0 leaves mulAdd(a, b, e) unchanged, including the sign of zero."""
    need_softfloat()
    rng = np.random.default_rng(2)
    checked = 0
    for case in range(RANDOM_CASES * 2):
        a = operands.f16_by_class(rng)
        b = operands.f16_by_class(rng)
        e = operands.f32_by_class(rng)
        if case % 4 == 0 and fp.f16_is_finite(a) and fp.f16_is_finite(b):
            # exact cancellation of the product by the addend
            p = Fraction(fp.F16_INT[a] * fp.F16_INT[b], 2 ** 48)
            e = fp.fraction_to_f32(-p) if p else (0x80000000 if rng.random() < 0.5 else 0)
        got, status = lane.real_unit(a, b, 0x8000, 0x0000, e, 1, 1)
        sf.set_exception_flags(0)
        want = sf.f32_mul_add(sf.f16_to_f32(sf16(a)), sf.f16_to_f32(sf16(b)), sf32(e))
        flags = sf.get_exception_flags()
        want = bits32(want)
        assert same_f32(got, want), (hex(a), hex(b), hex(e), hex(got), hex(want))
        if fp.f32_is_nan(got):
            assert got == fp.F32_QNAN
        nan_operand = fp.f16_is_nan(a) or fp.f16_is_nan(b) or fp.f32_is_nan(e)
        if not nan_operand:
            assert bool(status & lane.ST_INVALID) == bool(flags & sf.ExceptionFlag.INVALID)
        assert bool(status & lane.ST_NAN) == fp.f32_is_nan(got)
        # the lane status has no overflow bit, and SoftFloat never raises one here
        assert not flags & sf.ExceptionFlag.OVERFLOW, (hex(a), hex(b), hex(e))
        checked += 1
    assert checked == RANDOM_CASES * 2


def exact_real_unit(a, b, c, d, e, s1, s2):
    """Independent evaluation with Fractions and the specification's rules."""
    terms = []
    for x, y, s in ((a, b, s1), (c, d, s2)):
        fx, fy = fp.f16_to_float(x), fp.f16_to_float(y)
        if math.isnan(fx) or math.isnan(fy):
            return "nan"
        if (math.isinf(fx) and fy == 0) or (math.isinf(fy) and fx == 0):
            return "nan"
        if math.isinf(fx) or math.isinf(fy):
            terms.append(("inf", s * math.copysign(1, fx) * math.copysign(1, fy)))
        else:
            negative = (s < 0) ^ bool(x >> 15) ^ bool(y >> 15)
            terms.append(("fin", fp.f16_to_fraction(x) * fp.f16_to_fraction(y) * s, negative))
    fe = fp.f32_to_float(e)
    if math.isnan(fe):
        return "nan"
    if math.isinf(fe):
        terms.append(("inf", math.copysign(1, fe)))
    else:
        terms.append(("fin", fp.f32_to_fraction(e), bool(e >> 31)))
    signs = {t[1] for t in terms if t[0] == "inf"}
    if len(signs) == 2:
        return "nan"
    if signs:
        return fp.F32_PINF if signs.pop() > 0 else fp.F32_NINF
    total = sum(t[1] for t in terms)
    if total == 0:
        all_negative_zero = all(t[1] == 0 and t[2] for t in terms)
        return 0x80000000 if all_negative_zero else 0
    return fp.fraction_to_f32(total)


def test_real_unit_two_products_exact():
    rng = np.random.default_rng(3)
    for case in range(RANDOM_CASES):
        a, b, c, d = (operands.f16_by_class(rng) for _ in range(4))
        e = operands.f32_by_class(rng)
        s1 = 1 if rng.random() < 0.5 else -1
        s2 = 1 if rng.random() < 0.5 else -1
        if case % 5 == 0:
            # second product cancels the first
            c, d, s2 = a, b, -s1
            if case % 10 == 0:
                e = 0x80000000 if rng.random() < 0.5 else 0
        got, _ = lane.real_unit(a, b, c, d, e, s1, s2)
        want = exact_real_unit(a, b, c, d, e, s1, s2)
        if want == "nan":
            assert got == fp.F32_QNAN
        else:
            assert got == want, (hex(a), hex(b), hex(c), hex(d), hex(e), s1, s2)


def test_zero_sign_rule():
    nz, pz = 0x8000, 0x0000
    # all three terms negative zeros
    assert lane.real_unit(nz, pz, nz, pz, 0x80000000, 1, 1)[0] == 0x80000000
    assert lane.real_unit(pz, pz, pz, pz, 0x80000000, -1, -1)[0] == 0x80000000
    # one positive zero term
    assert lane.real_unit(nz, pz, pz, pz, 0x80000000, 1, 1)[0] == 0
    # exact cancellation of nonzero terms gives +0
    one = 0x3C00
    assert lane.real_unit(one, one, one, one, 0x80000000, 1, -1)[0] == 0
    assert lane.real_unit(one, one, pz, pz, 0xBF800000, 1, 1)[0] == 0


def test_status_bits():
    inf, zero, one, nan = 0x7C00, 0x0000, 0x3C00, 0x7E00
    assert lane.real_unit(inf, zero, zero, zero, 0, 1, 1) == (fp.F32_QNAN, lane.ST_INVALID | lane.ST_NAN)
    assert lane.real_unit(inf, one, inf, one, 0, 1, -1) == (fp.F32_QNAN, lane.ST_INVALID | lane.ST_NAN)
    assert lane.real_unit(nan, one, zero, zero, 0, 1, 1) == (fp.F32_QNAN, lane.ST_NAN)
    assert lane.real_unit(inf, one, zero, zero, fp.F32_NINF, 1, 1)[1] == lane.ST_INVALID | lane.ST_NAN
    assert lane.real_unit(inf, one, zero, zero, 0x7F7FFFFF, 1, 1) == (fp.F32_PINF, 0)
    # products cannot push a finite addend past the overflow threshold
    assert lane.real_unit(0x7BFF, 0x7BFF, 0x7BFF, 0x7BFF, 0x7F7FFFFF, 1, 1) == (0x7F7FFFFF, 0)


def test_lane_opcodes_against_complex_arithmetic():
    rng = np.random.default_rng(4)

    def frac(h):
        return fp.f16_to_fraction(h)

    for _ in range(3000):
        x = (operands.f16_finite(rng), operands.f16_finite(rng))
        y = (operands.f16_finite(rng), operands.f16_finite(rng))
        e = (operands.f32_by_class(rng, [0.1, 0.1, 0.8, 0, 0, 0]),
             operands.f32_by_class(rng, [0.1, 0.1, 0.8, 0, 0, 0]))
        xr, xi, yr, yi = frac(x[0]), frac(x[1]), frac(y[0]), frac(y[1])
        er, ei = fp.f32_to_fraction(e[0]), fp.f32_to_fraction(e[1])
        expect = {
            lane.LOP_MAC: (er + xr * yr - xi * yi, ei + xr * yi + xi * yr),
            lane.LOP_MACC: (er + xr * yr + xi * yi, ei + xi * yr - xr * yi),
            lane.LOP_NMACC: (er - xr * yr - xi * yi, ei - xi * yr + xr * yi),
            lane.LOP_SQMAG: (er + xr * xr + xi * xi, ei),
            lane.LOP_SCALE: (er + xr * yr, ei + xi * yr),
            lane.LOP_SCALE2: (er + xr * (yr + yi), ei + xi * (yr + yi)),
        }
        for opc, (want_re, want_im) in expect.items():
            (got_re, got_im), _ = lane.lane_op(opc, x, y, e)
            if want_re != 0:
                assert got_re == fp.fraction_to_f32(want_re), lane.OPCODE_NAMES[opc]
            if want_im != 0:
                assert got_im == fp.fraction_to_f32(want_im), lane.OPCODE_NAMES[opc]


# SPECIAL FUNCTIONS

def is_correctly_rounded(r, exact_square_recip=None, exact_value=None):
    """r is RNE of v, where v > 0 is given exactly or as 1/sqrt of exact_square_recip."""
    rv = fp.f32_to_fraction(r)
    below = fp.f32_to_fraction(r - 1) if (r & 0x7FFFFFFF) else Fraction(0)
    above = fp.f32_to_fraction(r + 1) if (r + 1) & 0x7F800000 != 0x7F800000 else Fraction(2) ** 128
    low = (below + rv) / 2
    high = (rv + above) / 2
    even = (r & 1) == 0
    if exact_value is not None:
        v = exact_value
        inside_low = v > low or (v == low and even)
        inside_high = v < high or (v == high and even)
        return inside_low and inside_high
    x = exact_square_recip  # compare 1/sqrt(x) with the bounds through squares
    inside_low = low * low * x < 1 or (low * low * x == 1 and even) or low == 0
    inside_high = high * high * x > 1 or (high * high * x == 1 and even)
    return inside_low and inside_high


def test_recip_against_softfloat_and_exact():
    need_softfloat()
    rng = np.random.default_rng(5)
    one = sf32(0x3F800000)
    for _ in range(RANDOM_CASES):
        x = operands.f32_by_class(rng, [0.02, 0.2, 0.4, 0.3, 0.06, 0.02])
        got = fp.recip(x)
        want = bits32(sf.f32_div(one, sf32(x)))
        assert same_f32(got, want), hex(x)
        if fp.f32_class(x) == fp.FINITE and fp.f32_is_finite(got) and got & 0x7FFFFFFF:
            assert is_correctly_rounded(got & 0x7FFFFFFF,
                                        exact_value=1 / abs(fp.f32_to_fraction(x))), hex(x)


def test_rsqrt_exact_every_class():
    rng = np.random.default_rng(6)
    assert fp.rsqrt(0) == fp.F32_PINF
    assert fp.rsqrt(0x80000000) == fp.F32_NINF
    assert fp.rsqrt(fp.F32_PINF) == 0
    assert fp.rsqrt(fp.F32_NINF) == fp.F32_QNAN
    assert fp.rsqrt(0xBF800000) == fp.F32_QNAN
    assert fp.rsqrt(0x80000001) == fp.F32_QNAN
    assert fp.rsqrt(0x7FA00000) == fp.F32_QNAN
    assert fp.rsqrt(0x3E800000) == 0x40000000  # 1/sqrt(0.25) = 2
    cases = [0x00000001, 0x00000002, 0x00000003, 0x007FFFFF, 0x00800000, 0x7F7FFFFF,
             0x3F800000, 0x40800000, 0x3F7FFFFF]
    cases += [operands.f32_by_class(rng, [0, 0.3, 0.4, 0.3, 0, 0]) & 0x7FFFFFFF
              for _ in range(RANDOM_CASES)]
    for x in cases:
        r = fp.rsqrt(x)
        assert fp.f32_class(r) == fp.FINITE
        assert is_correctly_rounded(r, exact_square_recip=fp.f32_to_fraction(x)), hex(x)
        # float64 agrees except within a hair of a rounding boundary
        approx = fp.float_to_f32(1.0 / math.sqrt(fp.f32_to_float(x)))
        assert abs(approx - r) <= 1


def test_add_scaled_rules():
    assert fp.add_scaled(0x3F800000, 0xBF800000, 0) == 0
    assert fp.add_scaled(0x80000000, 0x80000000, 5) == 0x80000000
    assert fp.add_scaled(0x80000000, 0, 5) == 0
    assert fp.add_scaled(fp.F32_PINF, fp.F32_NINF, 0) == fp.F32_QNAN
    assert fp.add_scaled(fp.F32_PINF, 0x3F800000, -3) == fp.F32_PINF
    assert fp.add_scaled(0x7FA00000, 0, 0) == fp.F32_QNAN
    assert fp.add_scaled(0x3F800000, 0x3F800000, -1) == 0x3F800000
    assert fp.add_scaled(0x7F000000, 0x7F000000, 0) == fp.F32_PINF
    assert fp.add_scaled(0x00000001, 0x00000002, -1) == 0x00000002  # 1.5 ulp ties to even
    assert fp.add_scaled(0x00000001, 0x00000000, 200) == fp.fraction_to_f32(Fraction(2) ** 51)


# REQUEST PATH

def easy_request(seed, params=PRODUCTION, lam=0.05):
    rng = np.random.default_rng(seed)
    row, _ = scenario.two_target_row(rng, params, snr_db=10.0)
    return request.RequestInput(row=row, cal=request.identity_cal(params),
                                steer=scenario.steering_words(params),
                                lam=fp.float_to_f16(lam), cell=3, tag=9)


def test_capon_reference_against_bit_exact_easy_cases():
    for params in (PRODUCTION, PROOF):
        for seed in range(3):
            inp = easy_request(seed, params)
            result = request.run_request(inp, params, keep_trace=True)
            assert result.flags == 0
            ref = capon_ref.capon_reference(inp.row, inp.cal, inp.steer, inp.lam, params)
            model_d = np.array([fp.f32_to_float(v) for v in result.trace["d"]])
            ref_d = ref["d"] * 2.0 ** result.scale_exp
            assert np.max(np.abs(model_d / ref_d - 1)) < 0.02
            assert result.angles[:2] == ref["angles"][:2]
            for angle, power in zip(result.angles, result.powers):
                ref_power = ref["powers"][ref["angles"].index(angle)]
                assert abs(fp.f32_to_float(power) / ref_power - 1) < 0.02


def test_covariance_chain_against_exact_sums():
    """Each step of a chain is one rounding of the exact value."""
    inp = easy_request(11)
    x, _ = request.calibrate_row(inp.row, inp.cal)
    matrix, _ = request.covariance(x, PRODUCTION)
    for m, n in ((0, 0), (0, 15), (3, 7), (15, 15)):
        acc = (Fraction(0), Fraction(0))
        bits = (0, 0)
        for s in range(PRODUCTION.snapshots):
            a = x[s + m]
            b = x[s + n]
            ar, ai = fp.f16_to_fraction(a[0]), fp.f16_to_fraction(a[1])
            br, bi = fp.f16_to_fraction(b[0]), fp.f16_to_fraction(b[1])
            acc = (fp.f32_to_fraction(bits[0]) + ar * br + ai * bi,
                   fp.f32_to_fraction(bits[1]) + ai * br - ar * bi)
            bits = (fp.fraction_to_f32(acc[0]), fp.fraction_to_f32(acc[1]))
        assert matrix[m][n] == bits


def test_forward_backward_pairs_and_normalization():
    inp = easy_request(12)
    front = request.run_front(inp)
    an = front["An"]
    size = PRODUCTION.sub_len
    for m in range(size):
        for n in range(m, size):
            assert an[m][n] == an[size - 1 - n][size - 1 - m]
        assert an[m][m][1] == 0
    largest = max(fp.f32_to_float(an[m][m][0]) for m in range(size))
    assert 1.0 <= largest < 2.0
    assert front["e"] == fp.f32_floor_log2(front["fb"]["largest"])


def test_directed_flags():
    base = easy_request(13)
    nan_row = list(base.row)
    nan_row[5] = (nan_row[5] & 0xFFFF0000) | 0x7D00
    result = request.run_request(request.RequestInput(
        row=nan_row, cal=base.cal, steer=base.steer, lam=base.lam))
    assert result.flags & request.FLAG_ROW_NONFINITE
    assert result.flags & request.FLAG_LANE_NAN

    zero = request.run_request(request.RequestInput(
        row=[0] * 48, cal=base.cal, steer=base.steer, lam=base.lam))
    assert zero.flags & request.FLAG_SCALE_INVALID
    assert zero.flags & request.FLAG_PIVOT_CLAMP
    assert zero.scale_exp == 0

    negative = request.run_request(request.RequestInput(
        row=base.row, cal=base.cal, steer=base.steer, lam=fp.float_to_f16(-0.5)))
    assert negative.flags & request.FLAG_PIVOT_CLAMP

    err = request.run_request(request.RequestInput(
        row=base.row, cal=base.cal, steer=base.steer, lam=base.lam, read_error=True))
    clean = request.run_request(base)
    assert err.flags == clean.flags | request.FLAG_READ_ERROR
    assert err.powers == clean.powers


def test_directed_clamp_row_is_finite():
    from hakea import gen_request
    for params in (PRODUCTION, PROOF):
        words, lam = gen_request.clamped_tone(params)
        result = request.run_request(request.RequestInput(
            row=list(words), cal=request.identity_cal(params),
            steer=scenario.steering_words(params), lam=lam), params)
        assert result.flags == request.FLAG_PIVOT_CLAMP and result.count > 0


def test_calibration_rounding():
    # subnormal product rounding up to the smallest normal
    assert request.calibrate((0x03FF, 0), (0x3C01, 0)) == (0x0400, 0)
    # exact cancellation gives +0, negative zeros give -0
    assert request.calibrate((0x3C00, 0x3C00), (0x3C00, 0x3C00))[0] == 0
    assert request.calibrate((0x8000, 0x0000), (0x0000, 0x0000))[0] == 0x8000
    assert request.calibrate((0x7BFF, 0), (0x7BFF, 0)) == (0x7C00, 0)
    assert request.calibrate((0x7C00, 0), (0, 0x3C00)) == (0x7E00, 0x7C00)


def test_peak_rule():
    dens = [fp.float_to_f32(v) for v in (1.0, 2.0, 2.0, 0.5, 0.5, 3.0, 1.0, 1.0)]
    angles, _, flags = request.find_peaks(dens, 0, PROOF)
    assert angles == [3, 0, 6] and flags == 0
    dens[1] = fp.F32_QNAN
    angles, _, flags = request.find_peaks(dens, 0, PROOF)
    assert flags == request.FLAG_DEN_NAN
    assert angles == [3, 0, 6]
    dens = [0x80000000, 0, 0x3F800000, 0x3F800000]
    angles, powers, _ = request.find_peaks(dens, 0, PROOF)
    assert angles == [0] and powers == [fp.F32_NINF]


def test_record_layout():
    record = request.pack_record(0x1234, 0xBEEF, 0xA5, [7, 100], [0x3F800000, 0x40000000], -3)
    data = record.to_bytes(32, "little")
    assert data[0:2] == bytes([0x34, 0x12])
    assert data[2:4] == bytes([0xEF, 0xBE])
    assert data[4] == 0xA5 and data[5] == 2
    assert data[6:8] == (-3 & 0xFFFF).to_bytes(2, "little")
    assert data[8:10] == (7).to_bytes(2, "little")
    assert data[12:16] == b"\xff\xff\xff\xff"
    assert data[16:20] == (0x3F800000).to_bytes(4, "little")
    assert data[24:32] == bytes(8)
    fields = request.unpack_record(record)
    assert fields["scale_exp"] == -3 and fields["angles"][2] == 0xFFFF


# PRECISION SPOT CHECK

def test_precision_trial_hits():
    from hakea import precision
    for index in range(3):
        outcome = precision.run_trial(index)
        assert outcome["split"]["hit"], outcome["split"]["reason"]


# CORRECTOR

def test_solver_matches_float_estimate():
    rng = np.random.default_rng(8)
    for gain, delta in ((1.528, 30.0), (1.0, 0.0), (0.7, -20.0), (1.9, 38.0)):
        x_i, x_q = iqsignal.impair(iqsignal.clean_signal(rng, 1 << 14), gain, delta, 50, -20)
        reason, coef, _ = iqc.solve_channel(iqsignal.moment_sums(x_i, x_q), 14)
        assert reason == iqc.REJ_NONE
        var_i, var_q = np.var(x_i), np.var(x_q)
        cov = np.mean(x_i * x_q) - np.mean(x_i) * np.mean(x_q)
        det = var_i * var_q - cov * cov
        assert abs(coef.c_iq - (-cov / math.sqrt(det)) * 16384) <= 1
        assert abs(coef.c_qq - (var_i / math.sqrt(det)) * 16384) <= 1
        assert abs(coef.c_iq / 16384 - math.tan(math.radians(delta))) < 0.02


def test_solver_rejects():
    n = 1 << 14
    assert iqc.solve_channel((5 * n, 7 * n, 25 * n, 49 * n, 35 * n), 14)[0] == iqc.REJ_ZERO_VAR
    # var_Q = 4.2 var_I and var_Q = var_I / 4.2
    assert iqc.solve_channel((0, 0, 100 * n, 420 * n, 0), 14)[0] == iqc.REJ_GAIN
    assert iqc.solve_channel((0, 0, 420 * n, 100 * n, 0), 14)[0] == iqc.REJ_GAIN
    # exactly 4 is accepted
    assert iqc.solve_channel((0, 0, 100 * n, 400 * n, 0), 14)[0] == iqc.REJ_NONE
    # fully correlated I and Q
    assert iqc.solve_channel((0, 0, 100 * n, 100 * n, 100 * n), 14)[0] == iqc.REJ_DET
    # 45 degrees
    assert iqc.solve_channel((0, 0, 100 * n, 100 * n, 70 * n), 14)[0] == iqc.REJ_PHASE
    reason, coef, _ = iqc.solve_channel((3 * n + 2 ** 13, -3 * n - 2 ** 13, 100 * n, 100 * n, 0), 14)
    assert reason == iqc.REJ_NONE and coef.dc_i == 4 and coef.dc_q == -3


def test_correction_vectorized_matches_scalar():
    rng = np.random.default_rng(9)
    coef = iqc.Coef(-9000, 20000, 100, -250)
    x_i = rng.integers(-32768, 32768, size=5000)
    x_q = rng.integers(-32768, 32768, size=5000)
    y_i, y_q = iqsignal.correct_array(coef, x_i, x_q)
    for k in range(5000):
        assert (y_i[k], y_q[k]) == iqc.correct(coef, int(x_i[k]), int(x_q[k]))


def test_corrector_latency_and_discard():
    model = iqc.Corrector()
    for cycle in range(40):
        model.step(1, cycle % 16, cycle, -cycle, 0, 1)
    assert [b.cycle for b in model.beats[:3]] == [4, 5, 6]
    assert model.beats[0].tdata == 0 and model.beats[1].tdata == 0xFFFF0001
    model = iqc.Corrector()
    ready = [1] * 10 + [0] * 3 + [1] * 20
    for cycle, r in enumerate(ready):
        model.step(1 if cycle < 20 else 0, cycle % 16, cycle, 0, 0, r)
    # beat of sample 6 is held in cycles 10 to 12, samples 7, 8 and 9 arrive then
    assert model.discards == 3
    accepted = [b.tdata & 0xFFFF for b in model.beats]
    assert accepted == [s for s in range(20) if s not in (7, 8, 9)]
    held = [b.cycle for b in model.beats if b.tdata & 0xFFFF == 6]
    assert held == [13]


def test_corrector_same_cycle_accept_replaces():
    model = iqc.Corrector()
    ready = [0] * 6 + [1] * 10
    for cycle, r in enumerate(ready):
        model.step(1 if cycle < 4 else 0, cycle, cycle, 0, 0, r)
    # sample 0 is held in cycles 4 and 5, so samples 1 and 2 are discarded; sample 3
    # arrives in cycle 6 while sample 0 is accepted and takes its place
    assert model.discards == 2
    assert [(b.cycle, b.tdata) for b in model.beats] == [(6, 0), (7, 3)]


def small_window_model(wlog):
    model = iqc.Corrector(strict=False)
    model.write_ctrl(iqc.ctrl_word(True, True, 14))
    model.wlog = wlog  # below the register range, for a short test only
    return model


def test_window_restart_on_sequence_error():
    model = small_window_model(2)
    frames = [list(range(16))] * 3
    frames.append([0, 1, 2] + list(range(4, 16)))  # sequence error on channel 4
    frames += [list(range(16))] * 4
    sample = 0
    for frame in frames:
        for chan in frame:
            model.step(1, chan, sample % 50, (sample * 3) % 41, 0, 1)
            sample += 1
    assert model.seq_errors == 1
    assert len(model.solved) == 1
    # the solved window is the four whole frames after the error
    assert model.solved[0].end_cycle == sample - 1


def test_swap_only_at_chirp_on_channel_zero():
    model = small_window_model(1)
    rng = np.random.default_rng(3)
    for frame in range(6):
        for chan in range(16):
            chirp = 1 if (frame == 4 and chan == 3) else 0
            model.step(1, chan, int(rng.integers(-900, 900)), int(rng.integers(-900, 900)), chirp, 1)
    assert model.pending is not None and model.swaps == 0
    model.step(1, 0, 10, 10, 1, 1)
    assert model.swaps == 1 and model.pending is None
    assert model.irq & iqc.IRQ_OVERRUN


# HOST MODEL

def test_host_push_rules():
    model = host.HostModel(rows=[easy_request(1).row])
    model.steer = scenario.steering_words()
    assert model.write(host.REG_REQ_PUSH, 0) == 1
    assert model.push_err == host.PUSH_UNSTAGED | host.PUSH_DISABLED
    model.write(host.REG_CTRL, 1)
    model.place_row(0x1000, 0)
    model.write(host.REG_REQ_ADDR, 0x1020)
    assert model.write(host.REG_REQ_PUSH, 0) == 1
    assert model.push_err == host.PUSH_MISALIGNED and model.staged
    model.write(host.REG_REQ_ADDR, 0x1000)
    assert model.write(host.REG_REQ_PUSH, 0x2C000001) == 0
    assert model.tag == 1 and not model.staged
    assert model.write(host.REG_TAB_ADDR, 0) == 0
    assert model.write(host.REG_TAB_DATA, 0x3C00) == 1
    model.wait_queued(PRODUCTION.queue_depth)
    model.write(host.REG_REQ_ADDR, 0x1000)
    assert model.write(host.REG_REQ_PUSH, 0) == 1 and model.push_err == host.PUSH_FULL
    assert model.records[0][1] == 0 and model.records[0][2].tag == 0


def test_host_scripts_follow_the_ring_and_tag_rules():
    from hakea import gen_request
    accept = gen_request.acceptance_script(PROOF, trials=6)
    directed = gen_request.directed_script(PROOF)
    for model in (accept, directed):
        previous = None
        for n, address, result, _ in model.records:
            if previous is not None and n == 0:
                previous = None  # a reset restarts the count and the tags
            if previous is not None:
                assert n == previous + 1
            previous = n
            assert result.tag == n
            assert result.record & 0xFFFF == n
    # the full-queue push is refused with the full cause only
    lines = directed.ops
    full = [k for k, line in enumerate(lines) if line.endswith("# queue full")]
    assert len(full) == 1 and lines[full[0]].split()[3] == "1"
    assert lines[full[0] - 2].startswith("WAITQ %d" % PROOF.queue_depth)
    ring_log = 2
    for n, address, _, _ in directed.records[-3:]:
        assert address == 0x80000000 + 32 * (n % (1 << ring_log))


def test_stream_file_replays_to_the_same_beats():
    from hakea import gen_iqc
    rng = np.random.default_rng(12)
    writer = gen_iqc.StreamWriter(rng, small_window_model(1))
    writer.gap_rate = 0.1
    writer.stall_rate = 0.05
    samples = []
    for frame in range(40):
        for chan in range(16):
            x_i, x_q = int(rng.integers(-3000, 3000)), int(rng.integers(-3000, 3000))
            chirp = 1 if chan == 0 and frame % 9 == 8 else 0
            writer.sample(chan, x_i, x_q, chirp)
            samples.append((writer.model.cycle - 1, chan, chirp))
    writer.quiet()
    replay = small_window_model(1)
    for line in writer.lines:
        _, valid, chan, x_i, x_q, chirp, ready = line.split()
        signed = [int(v, 16) - (0x10000 if int(v, 16) & 0x8000 else 0) for v in (x_i, x_q)]
        replay.step(int(valid), int(chan, 16), signed[0], signed[1], int(chirp), int(ready))
    assert [(b.cycle, b.tdata, b.tuser) for b in replay.beats] == \
        [(b.cycle, b.tdata, b.tuser) for b in writer.model.beats]
    assert writer.model.swaps >= 1 and writer.model.discards > 0
    # every sample leaves once, in order, unless it reached the output stage while a beat was held
    discard_cycles = {cycle for cycle, _, _ in writer.model.discard_log}
    kept = [(chan | (0x10 if chirp else 0)) for port, chan, chirp in samples
            if port + iqc.LATENCY - 1 not in discard_cycles]
    assert len(kept) + len(discard_cycles) == len(samples)
    assert [b.tuser for b in writer.model.beats] == kept


def main():
    tests = [(name, obj) for name, obj in sorted(globals().items())
             if name.startswith("test_") and callable(obj)]
    failed = 0
    for name, test in tests:
        try:
            test()
            print("PASS", name)
        except Exception as exc:  # report every failure, keep going
            failed += 1
            print("FAIL", name, repr(exc))
    print("%d passed, %d failed" % (len(tests) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
