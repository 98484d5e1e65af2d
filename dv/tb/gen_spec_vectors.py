#!/usr/bin/env python3
"""Reference vectors for the hk_spec testbenches.

Writes spec_<size>.txt for the production and the proof size. Each case is a
set of Capon denominators with the exact reciprocal of every one of them
(the testbench's stand-in special-function unit returns those) and the
expected record, all from the specification's peak rule computed with
integers and fractions.

Case format, one item per line, hexadecimal unless noted:
  count (decimal)
  index e(decimal) flags tag cell order name   (order 0 ascending chains, 1 shuffled)
  d recip                                      one line per angle
  count flags angle0 power0 ... angle3 power3
"""

import argparse
import os
import random
from fractions import Fraction

from gen_cov_vectors import QNAN32, dec32, is_nan32, rne32

SIZES = {"prod": {"angles": 128}, "proof": {"angles": 8}}
PEAKS = 4
INF = 0x7F800000


def recip32(x):
    """RECIP(x): correctly rounded binary32 1/x."""
    v = dec32(x)
    if v.kind == "nan":
        return QNAN32
    if v.kind == "inf":
        return v.sign << 31
    if v.mag == 0:
        return (v.sign << 31) | INF
    return rne32(v.sign, 1 / v.mag)


def power32(d, e):
    """RNE32(RECIP(d) * 2^e)."""
    r = dec32(recip32(d))
    if r.kind == "nan":
        return QNAN32
    if r.kind == "inf":
        return (r.sign << 31) | INF
    return rne32(r.sign, r.mag * Fraction(2) ** e)


def value(bits):
    v = dec32(bits)
    if v.kind == "inf":
        return Fraction(10) ** 60 * (-1 if v.sign else 1)
    return v.signed()


def peaks(ds):
    """The specification's peak rule, sorted by d then angle."""
    found = []
    for a, d in enumerate(ds):
        if is_nan32(d):
            continue
        ok = True
        for b in (a - 1, a + 1):
            if 0 <= b < len(ds) and not is_nan32(ds[b]):
                if not (value(d) < value(ds[b]) or (value(d) == value(ds[b]) and b > a)):
                    ok = False
        if ok:
            found.append((value(d), a, d))
    found.sort(key=lambda item: (item[0], item[1]))
    return [(a, d) for _, a, d in found[:PEAKS]]


def f32(rng, lo, hi, sign=0):
    return (sign << 31) | (rng.randint(lo, hi) << 23) | rng.getrandbits(23)


def tie_denominator(rng, zeros, odd):
    """A d in [1, 2) whose reciprocal has exactly `zeros` trailing zero bits
    and a kept bit of parity `odd` above the first one, so shifting it right
    by zeros + 1 places leaves an exact tie."""
    while True:
        d = 0x3F800000 | rng.getrandbits(23)
        sig = (recip32(d) & 0x7FFFFF) | 0x800000
        low = sig & ((1 << (zeros + 2)) - 1)
        if low == ((odd << (zeros + 1)) | (1 << zeros)):
            return d


def make_cases(size_name, rng):
    n = SIZES[size_name]["angles"]
    cases = []

    def add(name, ds, e, order=0):
        assert len(ds) == n
        cases.append({"name": name, "d": ds, "e": e, "order": order})

    add("random", [f32(rng, 120, 135) for _ in range(n)], rng.randint(-20, 20))
    add("random_shuffled", [f32(rng, 100, 160) for _ in range(n)], rng.randint(-60, 60), 1)
    add("rising", [0x3F800000 + 0x1000 * a for a in range(n)], 0)
    add("falling", [0x3F800000 + 0x1000 * (n - a) for a in range(n)], 3)

    ds = [0x40000000] * n
    ds[1] = ds[n - 2] = 0x3F800000
    add("tie_two_minima", ds, 0)

    ds = [0x40400000] * n
    for a in range(1, 4):
        ds[a] = 0x3F000000
    add("flat_minimum", ds, -1)
    ds = [0x40400000] * n
    ds[0] = ds[1] = 0x3E800000
    ds[n - 1] = ds[n - 2] = 0x3E800000
    add("flat_at_edges", ds, 5)
    add("all_equal", [0x3FC00000] * n, 2)
    ds = [0x40400000] * n
    ds[0] = 0x3F000000
    ds[n - 1] = 0x3E000000
    add("edges", ds, 0)

    ds = [f32(rng, 120, 130) for _ in range(n)]
    for a in rng.sample(range(n), max(2, n // 4)):
        ds[a] = QNAN32
    add("nan_scattered", ds, 1)
    ds = [0x40000000] * n
    ds[1] = QNAN32
    ds[2] = 0x3F000000
    ds[3] = 0x40400000
    add("nan_neighbour", ds, 0)
    add("all_nan", [QNAN32] * n, 0)

    ds = [0x40000000] * n
    ds[n // 2] = 0x00000000
    ds[n // 2 + 1] = 0x80000000
    add("signed_zeros", ds, 0)
    ds = [INF] * n
    ds[n // 2] = 0x3F800000
    add("infinities", ds, 0)
    add("all_infinite", [INF] * n, 7)
    ds = [0x40000000] * n
    ds[2] = 0x00000010
    add("subnormal_denominator", ds, 0)

    add("power_subnormal", [f32(rng, 120, 135) for _ in range(n)], -149)
    add("power_subnormal_2", [f32(rng, 125, 129) for _ in range(n)], -140)
    add("power_overflow", [f32(rng, 120, 135) for _ in range(n)], 127)
    add("negative", [f32(rng, 120, 135, 1) for _ in range(n)], 0, 1)

    # reciprocals in (1/2, 1] scaled by 2^-128 lose three bits to an exact tie
    ds = [0x40400000] * n
    for slot, a in enumerate((1, n // 4 + 1, n // 2 + 1, n - 2)):
        ds[a] = tie_denominator(rng, 2, slot % 2)
    add("power_ties", ds, -128)

    ds = [0x40000000 if a % 2 else 0x3F800000 for a in range(n)]
    add("many_equal_peaks", ds, 0, 1)
    ds = [0x40000000] * n
    for a in range(0, n, 3):
        ds[a] = 0x3F800000 - rng.randint(0, 2)
    add("near_ties", ds, 0)

    for i in range(4):
        add(f"random_{i}", [rng.getrandbits(32) for _ in range(n)], rng.randint(-149, 127),
            rng.getrandbits(1))

    for case in cases:
        case["flags"] = rng.getrandbits(8) & 0xF7
        case["tag"] = rng.getrandbits(16)
        case["cell"] = rng.getrandbits(16)
        found = peaks(case["d"])
        nan = any(is_nan32(d) for d in case["d"])
        case["count"] = len(found)
        case["flags_out"] = case["flags"] | (nan << 3)
        slots = []
        for i in range(PEAKS):
            if i < len(found):
                a, d = found[i]
                slots.append((a, power32(d, case["e"])))
            else:
                slots.append((0xFFFF, 0))
        case["slots"] = slots
    return cases


def write_spec(path, cases):
    with open(path, "w", encoding="ascii") as out:
        out.write(f"{len(cases)}\n")
        for num, case in enumerate(cases):
            out.write(f"{num} {case['e']} {case['flags']:02x} {case['tag']:04x} "
                      f"{case['cell']:04x} {case['order']} {case['name']}\n")
            for d in case["d"]:
                out.write(f"{d:08x} {recip32(d):08x}\n")
            out.write(f"{case['count']:x} {case['flags_out']:02x}")
            for a, p in case["slots"]:
                out.write(f" {a:04x} {p:08x}")
            out.write("\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=2)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = random.Random(args.seed)
    for size_name in ("prod", "proof"):
        write_spec(os.path.join(args.out, f"spec_{size_name}.txt"), make_cases(size_name, rng))


if __name__ == "__main__":
    main()
