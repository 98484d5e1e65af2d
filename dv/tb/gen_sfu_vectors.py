#!/usr/bin/env python3
import argparse
import math
import multiprocessing
import os
import random
import sys
from array import array
from fractions import Fraction

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from hakea import iqc  # noqa: E402

QNAN = 0x7FC00000
POS_INF = 0x7F800000
TAN40 = 0x3F56CF3C
RECIP, RSQRT = 0, 1
REJ_NONE, REJ_ZERO_VAR, REJ_GAIN, REJ_DET, REJ_PHASE = range(5)
FORCE_NONE, FORCE_DET_INF, FORCE_ROOT_ZERO, FORCE_DET_NAN = range(4)
CHANNELS = 16
SUM_W, SQ_W = 34, 50
COEF_W, COEF_FRAC = 18, 14


# BINARY32 REFERENCE

def fields(bits):
    return bits >> 31, (bits >> 23) & 0xFF, bits & 0x7FFFFF


def is_nan(bits):
    _, exp, frac = fields(bits)
    return exp == 0xFF and frac != 0


def is_inf(bits):
    _, exp, frac = fields(bits)
    return exp == 0xFF and frac == 0


def value_of(bits):
    """Exact value of a finite binary32 pattern."""
    sign, exp, frac = fields(bits)
    if exp == 0:
        mag = Fraction(frac, 1 << 149)
    else:
        mag = Fraction((1 << 23) | frac) * Fraction(2) ** (exp - 150)
    return -mag if sign else mag


def round_scaled(sign, n, scale, inexact):
    """Binary32 nearest-even rounding of a value v with n * 2^scale <= v <
    (n + 1) * 2^scale, where v > n * 2^scale exactly when inexact is set."""
    if n == 0 and not inexact:
        return sign << 31
    # an exact n is widened to 26 bits so that the rounding bits fall inside it
    assert n.bit_length() >= 26 or not inexact
    if n.bit_length() < 26:
        grow = 26 - n.bit_length()
        n <<= grow
        scale -= grow
    top = n.bit_length() - 1 + scale  # 2^top <= v < 2^(top+1)
    quantum = max(top, -126) - 23
    shift = quantum - scale
    assert shift >= 2
    kept = n >> shift
    rest = n & ((1 << shift) - 1)
    half = 1 << (shift - 1)
    rest_half = rest == half and not inexact
    rest_above = rest > half or (rest == half and inexact)
    if rest_above or (rest_half and kept & 1):
        kept += 1
    if kept == 1 << 24:
        kept >>= 1
        quantum += 1
    if quantum > 127 - 23:
        return (sign << 31) | POS_INF
    if kept < 1 << 23:
        return (sign << 31) | kept
    return (sign << 31) | ((quantum + 150) << 23) | (kept - (1 << 23))


def round_f32(value):
    """RNE32 of an exact rational value."""
    sign = 1 if value < 0 else 0
    mag = abs(Fraction(value))
    if mag == 0:
        return 0
    scale = mag.numerator.bit_length() - mag.denominator.bit_length() - 40
    scaled = mag / Fraction(2) ** scale
    n = scaled.numerator // scaled.denominator
    return round_scaled(sign, n, scale, n * scaled.denominator != scaled.numerator)


def recip_ref(bits):
    sign, exp, frac = fields(bits)
    if is_nan(bits):
        return QNAN
    if exp == 0 and frac == 0:
        return (sign << 31) | POS_INF
    if exp == 0xFF:
        return sign << 31
    return round_f32(1 / value_of(bits))


def rsqrt_ref(bits):
    sign, exp, frac = fields(bits)
    if is_nan(bits):
        return QNAN
    if exp == 0 and frac == 0:
        return (sign << 31) | POS_INF
    if sign:
        return QNAN
    if exp == 0xFF:
        return 0
    value = value_of(bits)
    # floor(2^k / sqrt(v)) = isqrt(floor(2^(2k) / v)), exact when the square matches
    k = 110
    num, den = value.numerator, value.denominator
    n = math.isqrt((den << (2 * k)) // num)
    return round_scaled(0, n, -k, n * n * num != den << (2 * k))


def reference(op, bits):
    return recip_ref(bits) if op == RECIP else rsqrt_ref(bits)


# FAST SWEEP REFERENCE

def round_vector(n, scale, inexact):
    """round_scaled over int64 arrays, for values far from the int64 limits."""
    bitlen = np.zeros_like(n)
    for k in range(62):
        bitlen += (n >> k) > 0
    top = bitlen - 1 + scale
    quantum = np.maximum(top, -126) - 23
    shift = quantum - scale
    assert shift.min() >= 2 and shift.max() < 62
    one = np.ones_like(n)
    kept = n >> shift
    rest = n & ((one << shift) - 1)
    half = one << (shift - 1)
    up = (rest > half) | ((rest == half) & (inexact | ((kept & 1) == 1)))
    kept = kept + up
    carry = kept == (1 << 24)
    kept = np.where(carry, kept >> 1, kept)
    quantum = quantum + carry
    bits = np.where(kept < (1 << 23), kept, ((quantum + 150) << 23) | (kept - (1 << 23)))
    return np.where(quantum > 127 - 23, POS_INF, bits)


def sweep_chunk(task):
    """Expected results for one op and exponent field over a range of
    fractions, from integer arithmetic."""
    op, field, first, count = task
    frac = np.arange(first, first + count, dtype=np.int64)
    if field == 0:
        sig, exp = frac.copy(), -149  # x = sig * 2^exp
    else:
        sig, exp = frac | (1 << 23), field - 150
    nonzero = sig != 0
    sig = np.where(nonzero, sig, 1)
    if op == RECIP:
        k = 60
        n = (1 << k) // sig
        inexact = n * sig != (1 << k)
        scale = -k - exp
    else:
        if exp & 1:
            sig = sig << 1
            exp -= 1
        k = 48
        roots = [math.isqrt((1 << (2 * k)) // int(s)) for s in sig]
        n = np.array(roots, dtype=np.int64)
        inexact = np.array([r * r * int(s) != 1 << (2 * k) for r, s in zip(roots, sig)])
        scale = -k - exp // 2
    bits = round_vector(n, np.full_like(n, scale), inexact)
    bits = np.where(nonzero, bits, reference(op, field << 23))
    return array("I", bits.astype(np.uint32).tobytes())


def write_sweep(path, op, field, jobs):
    total = 1 << 23
    step = 1 << 17
    tasks = [(op, field, first, step) for first in range(0, total, step)]
    words = array("I")
    if jobs > 1:
        with multiprocessing.Pool(jobs) as pool:
            for part in pool.map(sweep_chunk, tasks):
                words.extend(part)
    else:
        for task in tasks:
            words.extend(sweep_chunk(task))
    # cross-check a sample against the rational reference
    rng = random.Random(field * 2 + op)
    for frac in [0, 1, total - 1] + [rng.randrange(total) for _ in range(500)]:
        bits = (field << 23) | frac
        if words[frac] != reference(op, bits):
            sys.exit("sweep self-check failed at op %d x %08x" % (op, bits))
    if sys.byteorder == "little":
        words.byteswap()
    with open(path, "wb") as handle:
        words.tofile(handle)


# OPERATION VECTORS

def op_vectors(rng):
    vectors = []
    special_fracs = [0, 1, 2, 0x400000, 0x7FFFFF, 0x555555, 0x2AAAAA, 0x7FFFFE]
    for op in (RECIP, RSQRT):
        for field in range(256):
            for sign in (0, 1):
                fracs = special_fracs + [rng.randrange(1 << 23) for _ in range(6)]
                for frac in fracs:
                    vectors.append((op, (sign << 31) | (field << 23) | frac))
        for _ in range(20000):
            vectors.append((op, rng.getrandbits(32)))
        # subnormal results of the reciprocal and its overflow boundary
        for _ in range(3000):
            field = rng.choice((252, 253, 254))
            vectors.append((op, (rng.getrandbits(1) << 31) | (field << 23) | rng.randrange(1 << 23)))
        for center in (1 << 21, 1 << 22):
            for frac in range(center - 64, center + 65):
                vectors.append((op, (rng.getrandbits(1) << 31) | frac))
        # every subnormal shift count and exact powers of two
        for lead in range(23):
            for low in range(8):
                frac = (1 << (22 - lead)) | (rng.getrandbits(22 - lead) if lead < 22 and low else 0)
                vectors.append((op, frac))
        for field in range(1, 255):
            vectors.append((op, field << 23))
    rng.shuffle(vectors)
    return [(op, bits, reference(op, bits)) for op, bits in vectors]


# SOLVER REFERENCE

def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def fixed_coef(bits):
    """binary32 times 2^14, nearest integer with ties to even, saturated."""
    if is_inf(bits):
        mag_fixed = 1 << 40
    else:
        scaled = abs(value_of(bits)) * (1 << COEF_FRAC)
        floor = scaled.numerator // scaled.denominator
        rest = scaled - floor
        mag_fixed = floor + (1 if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and floor & 1) else 0)
    low, high = -(1 << (COEF_W - 1)), (1 << (COEF_W - 1)) - 1
    value = -mag_fixed if bits >> 31 else mag_fixed
    return max(low, min(high, value))


def solve_channel(wlog, sums, force):
    """Reason, fixed-point coefficients, offsets and the binary32 values
    vI, vQ, c, D, r, c_iq and c_qq as far as the solver forms them."""
    s_i, s_q, s_ii, s_qq, s_iq = sums
    count = 1 << wlog
    half = Fraction(1, 2) if wlog == 0 else 1 << (wlog - 1)
    dc_i = to_signed(math.floor((s_i + half) / count), 16)
    dc_q = to_signed(math.floor((s_q + half) / count), 16)
    var_i = count * s_ii - s_i * s_i
    var_q = count * s_qq - s_q * s_q
    cov = count * s_iq - s_i * s_q
    stages = []

    def finish(reason, c_iq_fixed=0, c_qq_fixed=0):
        return (reason, c_iq_fixed, c_qq_fixed, dc_i, dc_q, stages)

    if var_i == 0 or var_q == 0:
        return finish(REJ_ZERO_VAR)
    if 4 * var_q < var_i or var_q > 4 * var_i:
        return finish(REJ_GAIN)
    scale = Fraction(1, 1 << (2 * wlog))
    v_i = value_of(round_f32(var_i)) * scale
    v_q = value_of(round_f32(var_q)) * scale
    c = value_of(round_f32(cov)) * scale
    for part in (v_i, v_q, c):
        assert value_of(round_f32(part)) == part, "scaling by 2^-2W must be exact"
        stages.append(round_f32(part))
    exact_det = v_i * v_q - c * c
    det = round_f32(exact_det)
    if force == FORCE_DET_INF and exact_det > 0:
        det = POS_INF
    elif force == FORCE_DET_NAN and exact_det > 0:
        det = QNAN
    elif exact_det > 0:
        stages.append(det)
    if is_inf(det) or is_nan(det) or det >> 31 or det == 0:
        return finish(REJ_DET)
    root = rsqrt_ref(det)
    if force == FORCE_ROOT_ZERO:
        root = 0
    else:
        stages.append(root)
    if is_inf(root) or is_nan(root) or root >> 31 or root == 0:
        return finish(REJ_DET)
    c_iq = round_f32(-c * value_of(root))
    c_qq = round_f32(v_i * value_of(root))
    stages.append(c_iq)
    if abs(value_of(c_iq)) > value_of(TAN40):
        return finish(REJ_PHASE)
    stages.append(c_qq)
    return finish(REJ_NONE, fixed_coef(c_iq), fixed_coef(c_qq))


# vI*vQ - c*c sits exactly on a rounding tie once the bits of c*c below the
# product's grid are dropped, so only their sticky bit rounds D downwards
STICKY_TIES = [(0, 0, 198642237440, 196608147456, 4194305),
               (0, 0, 198642237440, 196608147456, 4194306),
               (0, 0, 198642237440, 196608147456, 4194307)]


def directed_sums():
    """Boundaries of the gain check and a D whose rounding turns on a tiny c."""
    k = 1000
    return [(0, 0, 4 * k, k, 0), (0, 0, 4 * k + 1, k, 0),
            (0, 0, k, 4 * k, 0), (0, 0, k, 4 * k + 1, 0),
            (0, 0, k, k, k), (0, 0, k, k, k - 1),
            ((1 << 23) + 1, 0, 1 << 40, 1 << 40, 0),
            # vI*vQ ends in a tie that a nonzero c^2 breaks downwards
            (0, 0, (1 << 23) + 1, 3 << 22, 1), (0, 0, (1 << 23) + 1, 3 << 22, 0),
            (0, 0, (1 << 23) + 3, 3 << 22, 1), (0, 0, (1 << 23) + 3, 3 << 22, 0),
            (5, -7, 1 << 20, 1 << 21, 1 << 19), (-5, 7, 1 << 20, 1 << 21, -(1 << 19)),
            (1, 1, 1, 1, 1), (0, 1, 1, 1, 0), (-(1 << 33), (1 << 33) - 1, 1 << 48, 1 << 48, -(1 << 48))]


def negative_det_sums():
    """Sums no sample window gives, with c^2 two to four times vI*vQ, so that
    the product c*c has the larger exponent when D is formed."""
    sums = []
    for index in range(CHANNELS):
        var = (index + 1) << 30
        cov = 2 * var if index % 2 == 0 else (3 * var) // 2
        sums.append((0, 0, var, var, cov if index % 4 < 2 else -cov))
    return sums


# SOLVER STIMULUS

def signal_sums(rng, wlog, kind):
    """Exact sums of 2^wlog quantized samples of a tone pair with noise."""
    count = 1 << wlog
    time = np.arange(count, dtype=np.float64)
    gain, phase, amp, dc = 1.0, 0.0, 8000.0, (0.0, 0.0)
    if kind == "balanced":
        gain, phase = 1.0, 0.0
        amp = rng.uniform(500, 12000)
        dc = (rng.uniform(-300, 300), rng.uniform(-300, 300))
    elif kind == "document":
        gain, phase = 1.528, math.radians(30)
        amp = 12000.0
        dc = (rng.uniform(-100, 100), rng.uniform(-100, 100))
    elif kind == "sweep":
        gain = rng.uniform(0.6, 1.6)
        phase = math.radians(rng.uniform(-35, 35))
        amp = rng.uniform(2000, 15000)
        dc = (rng.uniform(-500, 500), rng.uniform(-500, 500))
    elif kind == "fullscale":
        gain = rng.uniform(0.9, 1.1)
        phase = math.radians(rng.uniform(-30, 30))
        amp = 32767.0 / max(gain, 1.0)
    elif kind == "gain_high":
        gain = rng.uniform(2.2, 3.0)
        amp = 6000.0
    elif kind == "gain_low":
        gain = rng.uniform(0.3, 0.45)
        amp = 9000.0
    elif kind == "phase":
        phase = math.radians(rng.choice((-1, 1)) * rng.uniform(42, 60))
        amp = 9000.0
    freq = rng.uniform(0.01, 0.45) * 2 * math.pi
    freq2 = rng.uniform(0.01, 0.45) * 2 * math.pi
    theta = freq * time + rng.uniform(0, 2 * math.pi)
    theta2 = freq2 * time + rng.uniform(0, 2 * math.pi)
    noise_rng = np.random.default_rng(rng.getrandbits(32))
    noise = 0.0 if kind == "fullscale" else amp * 0.02
    x_i = amp * (np.cos(theta) + 0.3 * np.cos(theta2)) / 1.3 + dc[0] + noise_rng.normal(0, 1, count) * noise
    x_q = gain * amp * (np.sin(theta + phase) + 0.3 * np.sin(theta2 + phase)) / 1.3 + dc[1] + \
        noise_rng.normal(0, 1, count) * noise
    x_i = np.clip(np.round(x_i), -32768, 32767).astype(np.int64)
    x_q = np.clip(np.round(x_q), -32768, 32767).astype(np.int64)
    if kind == "zero_var":
        if rng.getrandbits(1):
            x_i = np.full(count, rng.randrange(-32768, 32768), dtype=np.int64)
        else:
            x_q = np.full(count, rng.randrange(-32768, 32768), dtype=np.int64)
    if kind == "det_same":
        x_q = x_i.copy()
    if kind == "det_opposite":
        x_q = np.clip(-x_i, -32768, 32767)
    return (int(x_i.sum()), int(x_q.sum()), int((x_i * x_i).sum()), int((x_q * x_q).sum()),
            int((x_i * x_q).sum()))


def tone_sums(rng, wlog, amplitude, delta):
    """Exact sums of a single tone on I and Q with equal amplitude, Q shifted by delta."""
    count = 1 << wlog
    theta = rng.uniform(0.01, 0.45) * 2 * math.pi * np.arange(count, dtype=np.float64) + \
        rng.uniform(0, 2 * math.pi)
    x_i = np.round(amplitude * np.cos(theta)).astype(np.int64)
    x_q = np.round(amplitude * np.sin(theta + delta)).astype(np.int64)
    assert max(abs(x_i).max(), abs(x_q).max()) <= 32767
    return (int(x_i.sum()), int(x_q.sum()), int((x_i * x_i).sum()), int((x_q * x_q).sum()),
            int((x_i * x_q).sum()))


def container_sums(rng, wlog):
    """Plausible sums of a window too long to simulate, within the containers."""
    count = 1 << wlog
    limit_mean = min(32767, ((1 << (SUM_W - 1)) - 1) // count)
    mean_i = rng.randint(-limit_mean, limit_mean)
    mean_q = rng.randint(-limit_mean, limit_mean)
    room = ((1 << (SQ_W - 1)) - 1) // count - max(mean_i * mean_i, mean_q * mean_q)
    var = rng.randint(1, max(1, min(room, 1 << 30)))
    var_q = max(1, int(var * rng.uniform(0.3, 3.5)))
    var_q = min(var_q, room) if room > 0 else 1
    corr = rng.uniform(-0.95, 0.95)
    s_i, s_q = mean_i * count, mean_q * count
    s_ii = count * (mean_i * mean_i + var)
    s_qq = count * (mean_q * mean_q + var_q)
    s_iq = count * (mean_i * mean_q) + int(corr * math.sqrt(var * var_q) * count)
    return (s_i + rng.randint(-count, count), s_q, s_ii, s_qq, s_iq)


def random_sums(rng):
    return (to_signed(rng.getrandbits(SUM_W), SUM_W), to_signed(rng.getrandbits(SUM_W), SUM_W),
            to_signed(rng.getrandbits(SQ_W), SQ_W), to_signed(rng.getrandbits(SQ_W), SQ_W),
            to_signed(rng.getrandbits(SQ_W), SQ_W))


def solver_runs(rng):
    runs = []
    signal_kinds = ["balanced", "document", "sweep", "fullscale"]
    reject_kinds = ["zero_var", "gain_high", "gain_low", "det_same", "det_opposite", "phase"]
    runs.append(("w14_balanced_imbalanced", 14, FORCE_NONE,
                 [signal_sums(rng, 14, signal_kinds[ch % 3]) for ch in range(CHANNELS)]))
    runs.append(("w18_fullscale", 18, FORCE_NONE,
                 [signal_sums(rng, 18, "fullscale" if ch % 2 else "document") for ch in range(CHANNELS)]))
    runs.append(("w14_fullscale", 14, FORCE_NONE,
                 [signal_sums(rng, 14, "fullscale") for _ in range(CHANNELS)]))
    runs.append(("reject_reasons", 15, FORCE_NONE,
                 [signal_sums(rng, 15, reject_kinds[ch % len(reject_kinds)]) for ch in range(CHANNELS)]))
    for index in range(3):
        wlog = rng.randint(14, 18)
        kinds = [rng.choice(signal_kinds + reject_kinds) for _ in range(CHANNELS)]
        runs.append(("mixed_%d" % index, wlog, FORCE_NONE, [signal_sums(rng, wlog, k) for k in kinds]))
    runs.append(("container_limits", 14, FORCE_NONE,
                 [container_sums(rng, 14) for _ in range(CHANNELS - 4)] +
                 [(0, 0, (1 << 49) - 1, (1 << 49) - 1, (1 << 49) - 1),
                  (-(1 << 33), -(1 << 33), (1 << 49) - 1, (1 << 49) - 1, -(1 << 49)),
                  ((1 << 33) - 1, 0, (1 << 49) - 1, (1 << 48), 0),
                  (0, 0, 1, 4, 0)]))
    runs.append(("random_containers", 16, FORCE_NONE, [random_sums(rng) for _ in range(CHANNELS)]))
    runs.append(("boundaries", 14, FORCE_NONE, directed_sums()))
    runs.append(("det_negative", 14, FORCE_NONE, negative_det_sums()))
    runs.append(("sticky_ties", 14, FORCE_NONE,
                 STICKY_TIES + [signal_sums(rng, 14, "sweep") for _ in range(CHANNELS - len(STICKY_TIES))]))
    for wlog in (0, 31):
        runs.append(("port_range_w%d" % wlog, wlog, FORCE_NONE,
                     [container_sums(rng, wlog) for _ in range(CHANNELS)]))
    forced = [signal_sums(rng, 14, signal_kinds[ch % 4]) for ch in range(CHANNELS)]
    runs.append(("forced_det_inf", 14, FORCE_DET_INF, forced))
    runs.append(("forced_root_zero", 14, FORCE_ROOT_ZERO, forced))
    # unscaled c^2 above the binary32 range, accepted only because of the 2^-2W scaling
    nan_det = [tone_sums(rng, 18, 32000.0, math.radians(36.0 + 2.0 * ch / (CHANNELS - 1)))
               for ch in range(CHANNELS)]
    runs.append(("w18_nan_det", 18, FORCE_NONE, nan_det))
    runs.append(("forced_det_nan", 18, FORCE_DET_NAN, nan_det))
    return runs


# UNSCALED OVERFLOW

def unscaled_products(wlog, sums):
    """vI*vQ and c^2 of the moments rounded to binary32 without the 2^-2W scaling."""
    s_i, s_q, s_ii, s_qq, s_iq = sums
    count = 1 << wlog
    v_i = value_of(round_f32(count * s_ii - s_i * s_i))
    v_q = value_of(round_f32(count * s_qq - s_q * s_q))
    c = value_of(round_f32(count * s_iq - s_i * s_q))
    return v_i * v_q, c * c


def check_overflow_runs(runs):
    """Each W = 18 run overflows binary32 where it is meant to: without the scaling, the
    products rounded apart give D = +inf on the full-scale channels of w18_fullscale and
    inf - inf = NaN on every channel of w18_nan_det, which the scaled solver accepts."""
    limit = Fraction(2) ** 128
    for label, wlog, force, sums in runs:
        if force != FORCE_NONE or label not in ("w18_fullscale", "w18_nan_det"):
            continue
        for chan, chan_sums in enumerate(sums):
            product, square = unscaled_products(wlog, chan_sums)
            if label == "w18_fullscale" and chan % 2:
                assert product >= limit > square, \
                    "%s channel %d: no +inf D unscaled" % (label, chan)
            if label == "w18_nan_det":
                assert square >= limit, "%s channel %d: unscaled c^2 below 2^128" % (label, chan)
                assert solve_channel(wlog, chan_sums, force)[0] == REJ_NONE, \
                    "%s channel %d rejected" % (label, chan)


def check_model(runs):
    """The model's solve_channel gives the same reason, coefficients and binary32 values
    on every unforced run within the window sizes of the specification."""
    names = ("vI", "vQ", "c", "D", "r", "c_iq_f32", "c_qq_f32")
    for label, wlog, force, sums in runs:
        if force != FORCE_NONE or not iqc.WLOG_MIN <= wlog <= iqc.WLOG_MAX:
            continue
        for chan, chan_sums in enumerate(sums):
            reason, c_iq, c_qq, dc_i, dc_q, stages = solve_channel(wlog, chan_sums, force)
            model_reason, coef, detail = iqc.solve_channel(chan_sums, wlog)
            what = "%s channel %d" % (label, chan)
            assert model_reason == reason, "%s: reason %d, model %d" % (what, reason, model_reason)
            if reason == REJ_NONE:
                assert (c_iq, c_qq, dc_i, dc_q) == (coef.c_iq, coef.c_qq, coef.dc_i, coef.dc_q), \
                    "%s: coefficients differ from the model" % what
            for stage, value in enumerate(stages):
                model_value = detail[names[stage]]
                if stage == 5 and value & 0x7FFFFFFF == 0 and model_value & 0x7FFFFFFF == 0:
                    continue
                assert value == model_value, "%s: %s %08x, model %08x" % (
                    what, names[stage], value, model_value)


def write_solver(path, runs):
    counts = [0] * 5
    with open(path, "w") as handle:
        for label, wlog, force, sums in runs:
            handle.write("run %d %d %s\n" % (wlog, force, label))
            for chan_sums in sums:
                assert -(1 << (SUM_W - 1)) <= chan_sums[0] < 1 << (SUM_W - 1)
                assert all(-(1 << (SQ_W - 1)) <= v < 1 << (SQ_W - 1) for v in chan_sums[2:])
                handle.write("sums %d %d %d %d %d\n" % chan_sums)
            for chan_sums in sums:
                result = solve_channel(wlog, chan_sums, force)
                counts[result[0]] += 1
                stages = result[5] + [0] * (7 - len(result[5]))
                handle.write("expect %d %d %d %d %d %d" % (result[:5] + (len(result[5]),)) +
                             "".join(" %08x" % value for value in stages) + "\n")
    return counts


# MAIN

SWEEPS = [(RECIP, 127), (RSQRT, 127), (RSQRT, 128), (RECIP, 254), (RECIP, 0), (RSQRT, 0)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--sweeps", type=int, default=3,
                        help="number of full significand sweeps, from the start of the list")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = random.Random(args.seed)

    ops = op_vectors(rng)
    with open(os.path.join(args.out, "ops.txt"), "w") as handle:
        for op, bits, expected in ops:
            handle.write("%d %08x %08x\n" % (op, bits, expected))

    with open(os.path.join(args.out, "sweeps.txt"), "w") as handle:
        for op, field in SWEEPS[:args.sweeps]:
            name = "sweep_%s_%03d.bin" % ("recip" if op == RECIP else "rsqrt", field)
            write_sweep(os.path.join(args.out, name), op, field, args.jobs)
            handle.write("%d %d %d %s\n" % (op, field, 1 << 23, os.path.join(args.out, name)))

    runs = solver_runs(rng)
    check_overflow_runs(runs)
    check_model(runs)
    counts = write_solver(os.path.join(args.out, "solve.txt"), runs)
    print("gen_sfu_vectors: %d operations, %d sweeps, solver reasons %s" %
          (len(ops), min(args.sweeps, len(SWEEPS)), counts))


if __name__ == "__main__":
    main()
