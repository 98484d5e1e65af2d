#!/usr/bin/env python3
"""Vectors for tb_chol: Cholesky and forward substitution, exact arithmetic.

The reference below is written from the specification sections "Lane
arithmetic", "Cholesky factorization" and "Forward substitution". Every
fused operation is evaluated on exact integers in units of 2^-149 and
rounded once. Each case is also run through the transaction model in
dv/model, and a disagreement or a model that cannot be imported stops the
generator.

Usage: gen_chol_vectors.py --out DIR [--seed N] [--sizes LIST]
Writes DIR/chol_<size>.txt for each size: the production and proof sizes,
and the two layout sizes, an 8-element subarray (sub8) and 4 lanes with
64 angles (subst).
"""

import argparse
import math
import os
import random
import struct
import sys

# SIZES

SIZES = {
    "prod": dict(m=16, lanes=8, angles=128),
    "proof": dict(m=4, lanes=2, angles=8),
    "sub8": dict(m=8, lanes=8, angles=128),
    "subst": dict(m=16, lanes=4, angles=64),
}

SENTINEL = 0xC0DE

# NUMBER FORMATS

F32_QNAN = 0x7FC00000
F16_QNAN = 0x7E00
F32_NEG_ZERO = 0x80000000
UNIT = -149  # every finite binary32 and binary16 value is an integer in 2^-149


class Fmt:
    def __init__(self, prec, unit_min, max_field, exp_shift, nan):
        self.prec = prec
        self.unit_min = unit_min
        self.max_field = max_field
        self.exp_shift = exp_shift
        self.nan = nan
        self.inf = (max_field + 1) << exp_shift
        self.sign = 1 << (exp_shift + (max_field + 1).bit_length())


F32 = Fmt(24, -149, 254, 23, F32_QNAN)
F16 = Fmt(11, -24, 30, 10, F16_QNAN)


def round_fmt(fmt, negative, mag, exp2):
    """RNE of (-1)^negative * mag * 2^exp2, mag > 0, to the format's bits."""
    top = exp2 + mag.bit_length() - 1
    qexp = max(top - (fmt.prec - 1), fmt.unit_min)
    shift = qexp - exp2
    if shift <= 0:
        q = mag << -shift
    else:
        q = mag >> shift
        rem = mag & ((1 << shift) - 1)
        half = 1 << (shift - 1)
        if rem > half or (rem == half and q & 1):
            q += 1
    if q >> fmt.prec:
        q >>= 1
        qexp += 1
    sign = fmt.sign if negative else 0
    if q < (1 << (fmt.prec - 1)):
        return sign | q
    field = qexp - fmt.unit_min + 1
    if field > fmt.max_field:
        return sign | fmt.inf
    return sign | (field << fmt.exp_shift) | (q - (1 << (fmt.prec - 1)))


def decode(fmt, bits):
    """('nan'|'inf'|'fin', negative, integer value in 2^-149 units)."""
    negative = bool(bits & fmt.sign)
    field = (bits >> fmt.exp_shift) & (fmt.max_field + 1)
    man = bits & ((1 << fmt.exp_shift) - 1)
    if field == fmt.max_field + 1:
        return ("nan" if man else "inf", negative, 0)
    if field == 0:
        mag = man << (fmt.unit_min - UNIT)
    else:
        mag = (man | (1 << fmt.exp_shift)) << (field - 1 + fmt.unit_min - UNIT)
    return ("fin", negative, -mag if negative else mag)


def f16_to_f32(h):
    kind, negative, value = decode(F16, h)
    if kind == "nan":
        return F32_QNAN
    if kind == "inf":
        return (0xFF800000 if negative else 0x7F800000)
    if value == 0:
        return 0x80000000 if negative else 0
    return round_fmt(F32, negative, abs(value), UNIT)


def f32_to_f16(x):
    kind, negative, value = decode(F32, x)
    if kind == "nan":
        return F16_QNAN
    if kind == "inf":
        return 0xFC00 if negative else 0x7C00
    if value == 0:
        return 0x8000 if negative else 0
    return round_fmt(F16, negative, abs(value), UNIT)


def is_finite32(x):
    return decode(F32, x)[0] == "fin"


# LANE ARITHMETIC

ST_INVALID, ST_NAN = 1, 4


def real_unit(s1, a, b, s2, c, d, e):
    """RNE32(s1*a*b + s2*c*d + e), returns (bits, status)."""
    terms = []  # (kind, negative, value)
    invalid = False
    nan = False
    for s, x, y in ((s1, a, b), (s2, c, d)):
        kx, nx, vx = decode(F16, x)
        ky, ny, vy = decode(F16, y)
        negative = (s < 0) ^ nx ^ ny
        if kx == "nan" or ky == "nan":
            nan = True
            terms.append(("nan", negative, 0))
        elif (kx == "inf" and ky == "fin" and vy == 0) or (ky == "inf" and kx == "fin" and vx == 0):
            invalid = True
            nan = True
            terms.append(("nan", negative, 0))
        elif kx == "inf" or ky == "inf":
            terms.append(("inf", negative, 0))
        else:
            # exact product in units of 2^-298
            terms.append(("fin", negative, vx * vy))
    ke, ne, ve = decode(F32, e)
    if ke == "nan":
        nan = True
    infs = [t for t in terms if t[0] == "inf"]
    if ke == "inf":
        infs.append(("inf", ne, 0))
    if any(t[1] for t in infs) and any(not t[1] for t in infs):
        invalid = True
        nan = True
    status = (ST_INVALID if invalid else 0)
    if nan:
        return F32_QNAN, status | ST_NAN
    if infs:
        return (0xFF800000 if infs[0][1] else 0x7F800000), status
    # products carry 2^-298 units, bring the addend to the same unit
    total = 0
    for kind, negative, value in terms:
        mag = abs(value)
        total += -mag if negative else mag
    total += ve << 149
    if total == 0:
        zero_signs = [t[1] for t in terms] + [ne]
        return (F32_NEG_ZERO if all(zero_signs) else 0), status
    bits = round_fmt(F32, total < 0, abs(total), 2 * UNIT)
    if (bits & 0x7FFFFFFF) == 0x7F800000:
        raise AssertionError("finite lane terms rounded to infinity")
    return bits, status


NMACC, SCALE2, SQMAG = "nmacc", "scale2", "sqmag"


def lane_op(opc, x, y, e):
    """x, y: (re, im) binary16; e: (re, im) binary32. Returns ((re, im), status)."""
    xr, xi = x
    yr, yi = y
    er, ei = e
    if opc == NMACC:
        re = real_unit(-1, xr, yr, -1, xi, yi, er)
        im = real_unit(-1, xi, yr, +1, xr, yi, ei)
    elif opc == SCALE2:
        re = real_unit(+1, xr, yr, +1, xr, yi, er)
        im = real_unit(+1, xi, yr, +1, xi, yi, ei)
    elif opc == SQMAG:
        re = real_unit(+1, xr, xr, +1, xi, xi, er)
        im = real_unit(+1, 0, 0, +1, 0, 0, ei)
    else:
        raise ValueError(opc)
    return (re[0], im[0]), re[1] | im[1]


def hc(value):
    return (f32_to_f16(value[0]), f32_to_f16(value[1]))


def fc(value):
    return (f16_to_f32(value[0]), f16_to_f32(value[1]))


# SPECIAL FUNCTIONS

def rsqrt(x):
    kind, negative, value = decode(F32, x)
    if kind == "nan":
        return F32_QNAN
    if kind == "fin" and value == 0:
        return 0xFF800000 if negative else 0x7F800000
    if negative:
        return F32_QNAN
    if kind == "inf":
        return 0
    mag = value
    exp2 = UNIT
    if exp2 & 1:
        mag <<= 1
        exp2 -= 1
    frac = 32 + (mag.bit_length() + 1) // 2
    root = math.isqrt((1 << (2 * frac)) // mag)
    exact = root * root * mag == 1 << (2 * frac)
    # 1/sqrt(mag * 2^exp2) = 2^(-exp2/2) * root * 2^-frac (plus a sticky bit)
    return round_fmt(F32, False, (root << 1) | (0 if exact else 1), -exp2 // 2 - frac - 1)


def residual_f16(r, rh):
    """RNE16(r - F(rh)), exact difference, an exact zero gives +0."""
    kr, nr, vr = decode(F32, r)
    kh, nh, vh = decode(F16, rh)
    assert kr == "fin" and kh == "fin", "pivots of at least 2^-28 keep both parts finite"
    diff = vr - vh
    if diff == 0:
        return 0
    return round_fmt(F16, diff < 0, abs(diff), UNIT)


# REFERENCE

FLOOR_MIN = 0x31800000  # 2^-28


def pivot_usable(x):
    """p >= 2^-28, so NaN, negatives, zeros and small values are clamped."""
    kind, negative, value = decode(F32, x)
    if kind == "nan" or negative:
        return False
    return kind == "inf" or value >= decode(F32, FLOOR_MIN)[2]


def cholesky(a, floor, m):
    """a: dict (r, c) -> (re, im) binary32 for r <= c. Returns the factor data."""
    work = dict(a)
    writes = {key: [] for key in a}
    upper = {}
    pivots, roots, pairs = [], [], []
    status = 0
    clamp = False
    for j in range(m):
        p = work[(j, j)][0]
        if not pivot_usable(p):
            p = floor
            clamp = True
        r = rsqrt(p)
        rh = f32_to_f16(r)
        rl = residual_f16(r, rh)
        pivots.append(p)
        roots.append(r)
        pairs.append((rh, rl))
        for n in range(j + 1, m):
            value, st = lane_op(SCALE2, hc(work[(j, n)]), (rh, rl), (F32_NEG_ZERO, F32_NEG_ZERO))
            status |= st
            upper[(j, n)] = hc(value)
        for row in range(j + 1, m):
            for n in range(row, m):
                value, st = lane_op(NMACC, upper[(j, n)], upper[(j, row)], work[(row, n)])
                status |= st
                work[(row, n)] = value
                writes[(row, n)].append(value)
    return dict(upper=upper, pivots=pivots, roots=roots, pairs=pairs, writes=writes,
                status=status, clamp=clamp)


def substitute(upper, pairs, w, m):
    status = 0
    den = (0, 0)
    z = []
    for i in range(m):
        acc = fc(w[i])
        for k in range(i):
            acc, st = lane_op(NMACC, z[k], upper[(k, i)], acc)
            status |= st
        scaled, st = lane_op(SCALE2, hc(acc), pairs[i], (F32_NEG_ZERO, F32_NEG_ZERO))
        status |= st
        z.append(hc(scaled))
        den, st = lane_op(SQMAG, z[i], (0, 0), den)
        status |= st
    return z, den[0], status


# CROSS-CHECK AGAINST THE TRANSACTION MODEL

def model_check(case, result, size):
    """Compare with dv/model. Returns a note."""
    here = os.path.dirname(os.path.abspath(__file__))
    sys.path.insert(0, os.path.join(here, "..", "model"))
    sys.dont_write_bytecode = True
    try:
        from hakea import request as model_request
        from hakea.params import PRODUCTION, PROOF, Params
    except ImportError as error:
        raise SystemExit("model not importable ({})".format(error))
    dims = SIZES[size]
    if size == "proof":
        params = PROOF
    else:
        params = Params(row_len=PRODUCTION.row_len, sub_len=dims["m"], lanes=dims["lanes"],
                        angles=dims["angles"], queue_depth=PRODUCTION.queue_depth)
    m = params.sub_len
    matrix = [[None] * m for _ in range(m)]
    for (r, c), value in case["matrix"].items():
        matrix[r][c] = value
    factor, pivots, flags, status = model_request.cholesky(matrix, case["floor"], params)
    for j in range(m):
        if pivots[j][0] != result["pivots"][j] or tuple(pivots[j][2]) != result["pairs"][j]:
            raise SystemExit("model disagrees on pivot {} of case {}".format(j, case["name"]))
        for n in range(j + 1, m):
            if tuple(factor[j][n]) != result["upper"][(j, n)]:
                raise SystemExit("model disagrees on U({},{}) of case {}".format(j, n, case["name"]))
    for a, w in enumerate(case["steer"]):
        den, _ = model_request.substitute(factor, pivots, w, params)
        if den != result["dens"][a]:
            raise SystemExit("model disagrees on d[{}] of case {}".format(a, case["name"]))
    return "model agrees"


# CASES

def f32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def f16_bits(value):
    return struct.unpack("<H", struct.pack("<e", value))[0]


def covariance_matrix(rng, m, snapshots, loading, scale):
    x = [[complex(rng.gauss(0, 1), rng.gauss(0, 1)) for _ in range(snapshots)] for _ in range(m)]
    a = {}
    for r in range(m):
        for c in range(r, m):
            value = sum(x[r][s] * x[c][s].conjugate() for s in range(snapshots)) / snapshots
            if r == c:
                value = complex(value.real + loading, 0.0)
            a[(r, c)] = value * scale
    top = max(a[(r, r)].real for r in range(m))
    norm = 2.0 ** -math.floor(math.log2(top))
    return {key: (f32_bits(v.real * norm), f32_bits(v.imag * norm) if key[0] != key[1] else 0)
            for key, v in a.items()}


def steering(rng, angles, m, special=False):
    table = []
    for a in range(angles):
        theta = math.pi * (2.0 * a / angles - 1.0)
        w = []
        for i in range(m):
            phase = i * math.pi * math.sin(theta) + rng.uniform(-0.01, 0.01)
            w.append((f16_bits(math.cos(phase)), f16_bits(math.sin(phase))))
        table.append(w)
    if special:
        values = [0x7E01, 0xFC00, 0x0001, 0x8000, 0x03FF, 0x7BFF, 0xFD55, 0x0000]
        for a in range(0, angles, 3):
            i = rng.randrange(m)
            table[a][i] = (values[a % len(values)], values[(a + 3) % len(values)])
    return table


def pivot_for_root(root):
    """A binary32 pivot whose RSQRT is exactly the given root."""
    value = struct.unpack("<f", struct.pack("<I", root))[0]
    start = f32_bits(1.0 / (value * value))
    for step in range(64):
        for candidate in (start + step, start - step):
            if rsqrt(candidate) == root:
                return candidate
    raise SystemExit("no pivot found for root {:08x}".format(root))


# roots that exercise the split: ties to even both ways, a carry into the
# next binade, and the wider drops below the binary16 normal range
SPLIT_ROOTS = [
    ("split_tie_even", (127 << 23) | (0x200 << 13) | 0x1000),
    ("split_tie_odd", (127 << 23) | (0x201 << 13) | 0x1000),
    ("split_carry", (127 << 23) | (0x3FF << 13) | 0x1800),
    ("split_wide_tie", (112 << 23) | (0x101 << 14) | 0x2000),
    ("split_wide_down", (112 << 23) | (0x100 << 14) | 0x1FFF),
    ("split_deep", (104 << 23) | (0x1 << 22) | 0x12345),
    ("split_half_quantum", 102 << 23),
    ("split_below_range", (101 << 23) | 0x654321),
]


def make_cases(size, seed):
    dims = SIZES[size]
    m, angles = dims["m"], dims["angles"]
    rng = random.Random(seed)
    cases = []

    def add(name, matrix, floor, steer_special=False):
        # the loading floor arrives limited as in step 6 of the normalization
        if not is_finite32(floor) or floor < FLOOR_MIN:
            floor = FLOOR_MIN
        cases.append(dict(name=name, matrix=matrix, floor=floor,
                          steer=steering(rng, angles, m, steer_special),
                          scale_exp=rng.randrange(-40, 40) & 0xFFFF,
                          flags_in=rng.choice([0, 0, 0x01, 0x10, 0x22]),
                          tag=rng.randrange(1 << 16), cell=rng.randrange(1 << 16),
                          lam=f16_bits(rng.uniform(0.0, 0.5))))

    random_count = 12 if size == "proof" else 4
    for index in range(random_count):
        snapshots = rng.choice([2 * m + 1, m + 1, 3 * m])
        add("random{}".format(index),
            covariance_matrix(rng, m, snapshots, rng.uniform(0.001, 0.1), 1.0),
            f32_bits(2.0 ** -rng.randrange(6, 20)))

    # rank one without loading: later pivots round to zero or below
    for attempt in range(200):
        v = [complex(rng.gauss(0, 1), rng.gauss(0, 1)) for _ in range(m)]
        top = max(abs(x) ** 2 for x in v)
        norm = 2.0 ** -math.floor(math.log2(top))
        matrix = {}
        for r in range(m):
            for c in range(r, m):
                value = v[r] * v[c].conjugate() * norm
                matrix[(r, c)] = (f32_bits(value.real), f32_bits(value.imag) if r != c else 0)
        probe = cholesky(matrix, f32_bits(2.0 ** -12), m)
        if probe["clamp"] and pivot_usable(matrix[(0, 0)][0]):
            add("clamp_rank_one", matrix, f32_bits(2.0 ** -12))
            break
    else:
        raise SystemExit("no rank-one matrix with a clamped pivot found")

    # first pivot not positive: the clamp on the store read path
    matrix = covariance_matrix(rng, m, 2 * m, 0.05, 1.0)
    matrix[(0, 0)] = (0x80000000, 0)
    add("clamp_first_zero", matrix, f32_bits(2.0 ** -8))
    matrix = covariance_matrix(rng, m, 2 * m, 0.05, 1.0)
    matrix[(0, 0)] = (F32_QNAN, 0)
    add("clamp_first_nan", matrix, f32_bits(2.0 ** -8))
    matrix = covariance_matrix(rng, m, 2 * m, 0.05, 1.0)
    matrix[(0, 0)] = (0, 0)
    add("clamp_first_plus_zero", matrix, f32_bits(2.0 ** -8))
    # first pivot exactly at the limit, then one step below it
    for name, bits in (("pivot_at_limit", FLOOR_MIN), ("pivot_below_limit", FLOOR_MIN - 1)):
        matrix = covariance_matrix(rng, m, 2 * m, 0.05, 1.0)
        matrix[(0, 0)] = (bits, 0)
        add(name, matrix, f32_bits(2.0 ** -8))
    # a later pivot that is exactly +0: row 1 repeats row 0 scaled by a
    # power of two, so the update cancels exactly when U(0,1) is exact
    matrix = covariance_matrix(rng, m, 2 * m, 0.05, 1.0)
    matrix[(0, 0)] = (f32_bits(1.0), 0)
    matrix[(0, 1)] = (f32_bits(0.5), 0)
    matrix[(1, 1)] = (f32_bits(0.25), 0)
    add("clamp_later_plus_zero", matrix, f32_bits(2.0 ** -8))

    # NaN and a huge entry in the matrix
    matrix = covariance_matrix(rng, m, 2 * m, 0.05, 1.0)
    matrix[(0, m - 1)] = (F32_QNAN, matrix[(0, m - 1)][1])
    add("nan_entry", matrix, f32_bits(2.0 ** -10))
    matrix = covariance_matrix(rng, m, 2 * m, 0.05, 1.0)
    matrix[(1, 2 if m > 2 else 1)] = (f32_bits(1.0e6), f32_bits(-3.0e5))
    add("huge_entry", matrix, f32_bits(2.0 ** -10))

    # pivot ranges for the split: rh subnormal, rh infinite, rl subnormal
    for name, scale in (("scale_big", 2.0 ** 30), ("scale_tiny", 2.0 ** -40),
                        ("scale_small", 2.0 ** -20)):
        base = covariance_matrix(rng, m, 2 * m, 0.05, 1.0)
        scaled = {}
        for key, (re, im) in base.items():
            scaled[key] = (f32_bits(struct.unpack("<f", struct.pack("<I", re))[0] * scale),
                           f32_bits(struct.unpack("<f", struct.pack("<I", im))[0] * scale))
        add(name, scaled, f32_bits(scale * 2.0 ** -10))

    # diagonal far above binary16 range with small couplings: rh subnormal
    base = covariance_matrix(rng, m, 2 * m, 0.05, 1.0)
    matrix = {}
    for key, (re, im) in base.items():
        gain = 2.0 ** 30 if key[0] == key[1] else 64.0
        matrix[key] = (f32_bits(struct.unpack("<f", struct.pack("<I", re))[0] * gain),
                       f32_bits(struct.unpack("<f", struct.pack("<I", im))[0] * gain))
    add("diag_big", matrix, f32_bits(2.0 ** 20))

    # pivot 0 chosen for its reciprocal root
    for name, root in SPLIT_ROOTS:
        matrix = covariance_matrix(rng, m, 2 * m, 0.05, 1.0)
        matrix[(0, 0)] = (pivot_for_root(root), 0)
        add(name, matrix, f32_bits(2.0 ** -8))

    # special steering values
    add("steer_special", covariance_matrix(rng, m, 2 * m, 0.02, 1.0), f32_bits(2.0 ** -10),
        steer_special=True)
    return cases


def run_case(case, size):
    dims = SIZES[size]
    m = dims["m"]
    result = cholesky(case["matrix"], case["floor"], m)
    zs, dens = [], []
    status = result["status"]
    for w in case["steer"]:
        z, den, st = substitute(result["upper"], result["pairs"], w, m)
        zs.append(z)
        dens.append(den)
        status |= st
    result["zs"] = zs
    result["dens"] = dens
    flags = case["flags_in"]
    if result["clamp"]:
        flags |= 0x04
    if status & ST_INVALID:
        flags |= 0x20
    if status & ST_NAN:
        flags |= 0x80
    result["flags"] = flags
    return result


def elem_index(m, r, c):
    return r * m - r * (r - 1) // 2 + c - r


def write_file(path, size, cases, results):
    dims = SIZES[size]
    m = dims["m"]
    tokens = ["{:x}".format(v) for v in (m, dims["lanes"], dims["angles"], len(cases))]
    lines = [" ".join(tokens)]
    for index, (case, result) in enumerate(zip(cases, results)):
        out = [SENTINEL, index, case["floor"], case["scale_exp"], case["flags_in"], case["tag"],
               case["cell"], case["lam"]]
        keys = sorted(case["matrix"], key=lambda key: elem_index(m, *key))
        out += [(case["matrix"][key][1] << 32) | case["matrix"][key][0] for key in keys]
        out += [(w[1] << 16) | w[0] for row in case["steer"] for w in row]
        out += result["pivots"]
        out += result["roots"]
        out += [(rl << 16) | rh for rh, rl in result["pairs"]]
        out += [(result["upper"][(k, i)][1] << 16) | result["upper"][(k, i)][0]
                for i in range(1, m) for k in range(i)]
        for key in keys:
            out += [(v[1] << 32) | v[0] for v in result["writes"][key]]
        out += [(z[1] << 16) | z[0] for row in result["zs"] for z in row]
        out += result["dens"]
        out += [result["flags"]]
        lines.append("# case {} {}".format(index, case["name"]))
        for start in range(0, len(out), 8):
            lines.append(" ".join("{:x}".format(v) for v in out[start:start + 8]))
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=20240611)
    parser.add_argument("--sizes", default="proof,prod,sub8,subst")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for size in args.sizes.split(","):
        cases = make_cases(size, args.seed)
        results = []
        for case in cases:
            result = run_case(case, size)
            note = model_check(case, result, size)
            flags = result["flags"]
            print("{:5s} {:16s} flags {:02x} clamp {} {}".format(
                size, case["name"], flags, int(result["clamp"]), note))
            results.append(result)
        write_file(os.path.join(args.out, "chol_{}.txt".format(size)), size, cases, results)


if __name__ == "__main__":
    main()
