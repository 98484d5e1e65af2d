"""Bit-exact model of one request: calibration to the 32-byte record."""

from dataclasses import dataclass, field

from . import fp
from .fp import (F16_INT, F32_FLOOR_MIN, F32_NZERO, add_scaled, f32_is_finite,
                 f32_is_nan, f32_sort_key, round_f16)
from .lane import (LOP_MACC, LOP_NMACC, LOP_SCALE2, LOP_SQMAG, ST_INVALID,
                   ST_NAN, _special, lane_op, pack_cf16, unpack_cf16)
from .params import NO_ANGLE, PRODUCTION

FLAG_ROW_NONFINITE = 0x01
FLAG_READ_ERROR = 0x02
FLAG_PIVOT_CLAMP = 0x04
FLAG_DEN_NAN = 0x08
FLAG_SCALE_INVALID = 0x10
FLAG_LANE_INVALID = 0x20
FLAG_LANE_NAN = 0x80  # bit 6 is reserved and reads as zero

FLAG_NAMES = ["row_nonfinite", "read_error", "pivot_clamp", "den_nan",
              "scale_invalid", "lane_invalid", "reserved", "lane_nan"]

NEG_ZERO_PAIR = (F32_NZERO, F32_NZERO)
ZERO_PAIR = (0, 0)


@dataclass
class RequestInput:
    row: list            # HK_ROW_LEN complex binary16 words, real part in bits 15:0
    cal: list            # HK_ROW_LEN calibration words
    steer: list          # HK_ANGLES * HK_SUB_LEN steering words, word a*M + i
    lam: int             # binary16 loading factor
    cell: int = 0
    tag: int = 0
    read_error: bool = False


@dataclass
class RequestResult:
    tag: int
    cell: int
    flags: int
    count: int
    scale_exp: int
    angles: list
    powers: list
    record: int = 0
    trace: dict = field(default_factory=dict)

    def record_bytes(self):
        return self.record.to_bytes(32, "little")

    def record_hex(self):
        """The record as a 256-bit hexadecimal number, byte 31 first."""
        return "%064x" % self.record


# CALIBRATION

def _two_product_f16(a, b, c, d, s2):
    """RNE16(a*b + s2*c*d) with the real unit's special rules."""
    ka, kb, kc, kd = F16_INT[a], F16_INT[b], F16_INT[c], F16_INT[d]
    if ka is None or kb is None or kc is None or kd is None:
        bits, _ = _special(a, b, c, d, F32_NZERO, 1, s2)
        return fp.f32_to_f16(bits)
    p2 = kc * kd
    total = ka * kb + (p2 if s2 > 0 else -p2)
    if total:
        return round_f16(total < 0, abs(total), 2 * fp.F16_UNIT)
    neg1 = ((a >> 15) ^ (b >> 15)) & 1
    neg2 = ((c >> 15) ^ (d >> 15) ^ (1 if s2 < 0 else 0)) & 1
    if ka * kb == 0 and p2 == 0 and neg1 and neg2:
        return 0x8000
    return 0


def calibrate(u, g):
    """One calibrated element from row element u and coefficient g, (re, im) pairs."""
    ur, ui = u
    gr, gi = g
    return (_two_product_f16(ur, gr, ui, gi, -1), _two_product_f16(ur, gi, ui, gr, 1))


# COVARIANCE

def covariance(x, params):
    """Upper-triangle covariance chains, returns (R, lane status)."""
    size = params.sub_len
    status = 0
    matrix = [[None] * size for _ in range(size)]
    for m in range(size):
        for n in range(m, size):
            acc = ZERO_PAIR
            for s in range(params.snapshots):
                acc, st = lane_op(LOP_MACC, x[s + m], x[s + n], acc)
                status |= st
            matrix[m][n] = acc
    return matrix, status


def forward_backward(matrix, lam, params):
    """Steps 1 to 7: averaging, loading and scaling. Returns (An, e, Fl, Ld, flags)."""
    size = params.sub_len
    flags = 0
    diag = []
    for m in range(size):
        mirror = size - 1 - m
        diag.append(add_scaled(matrix[m][m][0], matrix[mirror][mirror][0], -1))

    trace = 0
    for m in range(size):
        trace = add_scaled(trace, diag[m], 0)

    load = fp.mul_f16_f32_scaled(lam, trace, -params.sub_log2)

    loaded = [add_scaled(diag[m], load, 0) for m in range(size)]
    if any(f32_is_nan(v) for v in loaded):
        largest = fp.F32_QNAN
    else:
        largest = max(loaded, key=f32_sort_key)

    if fp.f32_class(largest) == fp.FINITE and not largest & 0x80000000:
        exponent = fp.f32_floor_log2(largest)
    else:
        exponent = 0
        flags |= FLAG_SCALE_INVALID

    floor = fp.scale_f32(load, -exponent)
    if not f32_is_finite(floor) or f32_sort_key(floor) < f32_sort_key(F32_FLOOR_MIN):
        floor = F32_FLOOR_MIN

    normalized = [[None] * size for _ in range(size)]
    for m in range(size):
        for n in range(m, size):
            if normalized[m][n] is not None:
                continue
            pm, pn = size - 1 - n, size - 1 - m
            if m == n:
                value = (add_scaled(diag[m], load, -exponent), 0)
            else:
                raw = matrix[m][n]
                partner = matrix[pm][pn]
                value = (add_scaled(raw[0], partner[0], -(exponent + 1)),
                         add_scaled(raw[1], partner[1], -(exponent + 1)))
            normalized[m][n] = value
            normalized[pm][pn] = value
    info = {"diag": diag, "trace": trace, "load": load, "largest": largest}
    return normalized, exponent, floor, flags, info


# CHOLESKY AND SUBSTITUTION

def pivot_pair(r, split=True):
    """(rh, rl) of a binary32 reciprocal pivot."""
    high = fp.f32_to_f16(r)
    if not split:
        return (high, 0)
    if not f32_is_finite(r):
        return (high, 0)
    return (high, fp.sub_to_f16(r, fp.f16_to_f32(high)))


def cholesky(normalized, floor, params, split=True):
    """In-place right-looking factorization. Returns (U, pivots, flags, status)."""
    size = params.sub_len
    work = [row[:] for row in normalized]
    factor = [[None] * size for _ in range(size)]
    pivots = []
    flags = 0
    status = 0
    for j in range(size):
        pivot = work[j][j][0]
        usable = (fp.f32_class(pivot) in (fp.FINITE, fp.INF) and not pivot & 0x80000000
                  and pivot >= F32_FLOOR_MIN)
        if not usable:
            pivot = floor
            flags |= FLAG_PIVOT_CLAMP
        recip_root = fp.rsqrt(pivot)
        pair = pivot_pair(recip_root, split)
        pivots.append((pivot, recip_root, pair))
        for n in range(j + 1, size):
            value, st = lane_op(LOP_SCALE2, fp.cf32_to_cf16(work[j][n]), pair, NEG_ZERO_PAIR)
            status |= st
            factor[j][n] = fp.cf32_to_cf16(value)
        for m in range(j + 1, size):
            column_m = factor[j][m]
            row = work[m]
            for n in range(m, size):
                row[n], st = lane_op(LOP_NMACC, factor[j][n], column_m, row[n])
                status |= st
    return factor, pivots, flags, status


def substitute(factor, pivots, steer_vector, params):
    """One angle chain. Returns (d, status)."""
    size = params.sub_len
    status = 0
    den = ZERO_PAIR
    z = []
    for i in range(size):
        acc = fp.cf16_to_cf32(steer_vector[i])
        for k in range(i):
            acc, st = lane_op(LOP_NMACC, z[k], factor[k][i], acc)
            status |= st
        scaled, st = lane_op(LOP_SCALE2, fp.cf32_to_cf16(acc), pivots[i][2], NEG_ZERO_PAIR)
        status |= st
        zi = fp.cf32_to_cf16(scaled)
        z.append(zi)
        den, st = lane_op(LOP_SQMAG, zi, ZERO_PAIR, den)
        status |= st
    return den[0], status


# PEAKS

def find_peaks(dens, exponent, params):
    """Peak angles (strongest first) and their powers, and the den_nan flag."""
    count = len(dens)
    flags = 0
    keys = []
    for a in range(count):
        if f32_is_nan(dens[a]):
            flags |= FLAG_DEN_NAN
            keys.append(None)
        else:
            keys.append(f32_sort_key(dens[a]))
    candidates = []
    for a in range(count):
        if keys[a] is None:
            continue
        is_peak = True
        for b in (a - 1, a + 1):
            if b < 0 or b >= count or keys[b] is None:
                continue
            if not (keys[a] < keys[b] or (keys[a] == keys[b] and b > a)):
                is_peak = False
        if is_peak:
            candidates.append((keys[a], a))
    candidates.sort()
    chosen = [a for _, a in candidates[:params.peaks]]
    powers = [fp.scale_f32(fp.recip(dens[a]), exponent) for a in chosen]
    return chosen, powers, flags


def pack_record(tag, cell, flags, angles, powers, exponent, peaks=4):
    angle_slots = list(angles) + [NO_ANGLE] * (peaks - len(angles))
    power_slots = list(powers) + [0] * (peaks - len(powers))
    record = (tag & 0xFFFF) | ((cell & 0xFFFF) << 16) | ((flags & 0xFF) << 32)
    record |= (len(angles) & 0xFF) << 40
    record |= (exponent & 0xFFFF) << 48
    for i in range(peaks):
        record |= (angle_slots[i] & 0xFFFF) << (64 + 16 * i)
        record |= (power_slots[i] & 0xFFFFFFFF) << (128 + 32 * i)
    return record


def unpack_record(record, peaks=4):
    exponent = (record >> 48) & 0xFFFF
    if exponent & 0x8000:
        exponent -= 0x10000
    return {
        "tag": record & 0xFFFF,
        "cell": (record >> 16) & 0xFFFF,
        "flags": (record >> 32) & 0xFF,
        "count": (record >> 40) & 0xFF,
        "scale_exp": exponent,
        "angles": [(record >> (64 + 16 * i)) & 0xFFFF for i in range(peaks)],
        "powers": [(record >> (128 + 32 * i)) & 0xFFFFFFFF for i in range(peaks)],
    }


# WHOLE REQUEST

def lane_flags(status):
    flags = 0
    if status & ST_INVALID:
        flags |= FLAG_LANE_INVALID
    if status & ST_NAN:
        flags |= FLAG_LANE_NAN
    return flags


def calibrate_row(row, cal):
    x = []
    flags = 0
    for word, coef in zip(row, cal):
        element = calibrate(unpack_cf16(word), unpack_cf16(coef))
        if not (fp.f16_is_finite(element[0]) and fp.f16_is_finite(element[1])):
            flags |= FLAG_ROW_NONFINITE
        x.append(element)
    return x, flags


def run_front(inp, params=PRODUCTION):
    """Calibration, covariance and normalization, shared by both pivot variants."""
    x, flags = calibrate_row(inp.row, inp.cal)
    if inp.read_error:
        flags |= FLAG_READ_ERROR
    matrix, status = covariance(x, params)
    normalized, exponent, floor, fb_flags, info = forward_backward(matrix, inp.lam, params)
    flags |= fb_flags
    return {"x": x, "R": matrix, "An": normalized, "e": exponent, "floor": floor,
            "flags": flags, "status": status, "fb": info}


def run_back(inp, front, params=PRODUCTION, split=True, keep_trace=False):
    """Cholesky, substitution, peaks and record from the output of run_front."""
    flags = front["flags"]
    status = front["status"]
    factor, pivots, chol_flags, chol_status = cholesky(front["An"], front["floor"], params, split)
    flags |= chol_flags
    status |= chol_status
    size = params.sub_len
    dens = []
    for a in range(params.angles):
        vector = [unpack_cf16(inp.steer[a * size + i]) for i in range(size)]
        den, st = substitute(factor, pivots, vector, params)
        status |= st
        dens.append(den)
    angles, powers, peak_flags = find_peaks(dens, front["e"], params)
    flags |= peak_flags | lane_flags(status)
    record = pack_record(inp.tag, inp.cell, flags, angles, powers, front["e"], params.peaks)
    result = RequestResult(tag=inp.tag, cell=inp.cell, flags=flags, count=len(angles),
                           scale_exp=front["e"], angles=angles, powers=powers, record=record)
    if keep_trace:
        result.trace = dict(front)
        result.trace.update({"U": factor, "pivots": pivots, "d": dens})
    return result


def run_request(inp, params=PRODUCTION, split=True, keep_trace=False):
    front = run_front(inp, params)
    return run_back(inp, front, params, split, keep_trace)


def identity_cal(params=PRODUCTION):
    return [0x00003C00] * params.row_len


__all__ = ["RequestInput", "RequestResult", "run_request", "run_front", "run_back",
           "calibrate", "calibrate_row", "covariance", "forward_backward", "cholesky",
           "substitute", "find_peaks", "pack_record", "unpack_record", "identity_cal",
           "pivot_pair", "pack_cf16", "FLAG_NAMES"]
