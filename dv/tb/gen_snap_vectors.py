#!/usr/bin/env python3
"""Write calibration tables, raw rows and exactly calibrated rows for tb_snap."""
import argparse
import random
from fractions import Fraction
from pathlib import Path

QNAN = 0x7E00
POS_INF = 0x7C00
MAX_FINITE = Fraction(65504)
MIN_NORMAL = Fraction(1, 2**14)
SUBNORMAL_QUANTUM = Fraction(1, 2**24)


# BINARY16 DECODE AND ENCODE
def decode(bits):
    """Return ('nan',), ('inf', sign) or ('num', sign, Fraction)."""
    sign = (bits >> 15) & 1
    exponent = (bits >> 10) & 0x1F
    fraction = bits & 0x3FF
    if exponent == 0x1F:
        return ("nan",) if fraction else ("inf", sign)
    if exponent == 0:
        magnitude = Fraction(fraction) * SUBNORMAL_QUANTUM
    else:
        magnitude = Fraction(1024 + fraction, 1024) * Fraction(2) ** (exponent - 15)
    return ("num", sign, -magnitude if sign else magnitude)


def floor_log2(value):
    """Exact floor(log2(value)) of a positive Fraction."""
    exponent = value.numerator.bit_length() - value.denominator.bit_length()
    if Fraction(2) ** exponent > value:
        exponent -= 1
    return exponent


def round_half_even(value):
    """Nearest integer to a nonnegative Fraction, ties to even."""
    whole = value.numerator // value.denominator
    rest = value - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole % 2 == 1):
        whole += 1
    return whole


def rne16(value):
    """Round a nonzero Fraction once to binary16 bits."""
    sign = 1 if value < 0 else 0
    magnitude = abs(value)
    exponent = floor_log2(magnitude)
    quantum = SUBNORMAL_QUANTUM if exponent < -14 else Fraction(2) ** (exponent - 10)
    rounded = round_half_even(magnitude / quantum) * quantum
    if rounded > MAX_FINITE:
        return (sign << 15) | POS_INF
    if rounded == 0:
        return sign << 15
    if rounded < MIN_NORMAL:
        return (sign << 15) | int(rounded / SUBNORMAL_QUANTUM)
    exponent = floor_log2(rounded)
    fraction = int((rounded / Fraction(2) ** exponent - 1) * 1024)
    return (sign << 15) | ((exponent + 15) << 10) | fraction


# CALIBRATION REFERENCE
def product(a_bits, b_bits, negate):
    """One signed product term: ('nan',), ('inf', sign) or ('num', sign, value)."""
    a = decode(a_bits)
    b = decode(b_bits)
    if a[0] == "nan" or b[0] == "nan":
        return ("nan",)
    sign = a[1] ^ b[1] ^ negate
    a_zero = a[0] == "num" and a[2] == 0
    b_zero = b[0] == "num" and b[2] == 0
    if a[0] == "inf" or b[0] == "inf":
        return ("nan",) if (a_zero or b_zero) else ("inf", sign)
    value = a[2] * b[2]
    return ("num", sign, -value if negate else value)


def two_product_sum(first, second):
    """RNE16 of the sum of two product terms with the real-unit rules."""
    if first[0] == "nan" or second[0] == "nan":
        return QNAN
    infinities = [term[1] for term in (first, second) if term[0] == "inf"]
    if infinities:
        if len(set(infinities)) > 1:
            return QNAN
        return (infinities[0] << 15) | POS_INF
    total = first[2] + second[2]
    if total == 0:
        both_negative_zeros = first[2] == 0 and second[2] == 0 and first[1] and second[1]
        return 0x8000 if both_negative_zeros else 0x0000
    return rne16(total)


def calibrate(u_word, g_word):
    """x.re = RNE16(ur*gr - ui*gi), x.im = RNE16(ur*gi + ui*gr), exact products."""
    ur, ui = u_word & 0xFFFF, u_word >> 16
    gr, gi = g_word & 0xFFFF, g_word >> 16
    real = two_product_sum(product(ur, gr, 0), product(ui, gi, 1))
    imag = two_product_sum(product(ur, gi, 0), product(ui, gr, 0))
    return (imag << 16) | real


def nonfinite(word):
    return any(((word >> shift) & 0x7C00) == 0x7C00 for shift in (0, 16))


# OPERAND CLASSES
def f16(sign, exponent, fraction):
    return (sign << 15) | (exponent << 10) | fraction


def pick(rng, kind):
    sign = rng.getrandbits(1)
    if kind == "zero":
        return f16(sign, 0, 0)
    if kind == "subnormal":
        return f16(sign, 0, rng.choice([1, 2, 0x3FF, 0x200, rng.randrange(1, 0x400)]))
    if kind == "tiny":
        return f16(sign, rng.randrange(1, 6), rng.randrange(0x400))
    if kind == "unit":
        return f16(sign, rng.randrange(10, 20), rng.randrange(0x400))
    if kind == "large":
        return f16(sign, rng.randrange(24, 31), rng.randrange(0x400))
    if kind == "max":
        return f16(sign, 30, 0x3FF)
    if kind == "inf":
        return f16(sign, 31, 0)
    if kind == "nan":
        return f16(sign, 31, rng.choice([0x200, 0x001, 0x3FF, rng.randrange(1, 0x400)]))
    if kind == "one":
        return f16(sign, 15, 0)
    return rng.getrandbits(16)


ALL_KINDS = ["zero", "subnormal", "tiny", "unit", "large", "max", "inf", "nan", "one", "any"]
FINITE_KINDS = ["zero", "subnormal", "tiny", "unit", "one"]


def word(real, imag):
    return (imag << 16) | real


def random_word(rng, kinds, weights=None):
    return word(pick(rng, rng.choices(kinds, weights)[0]), pick(rng, rng.choices(kinds, weights)[0]))


def near(rng, bits, spread=2):
    """A binary16 word a few units in the last place from bits, same sign."""
    magnitude = bits & 0x7FFF
    magnitude = min(max(magnitude + rng.randrange(-spread, spread + 1), 0), 0x7BFF)
    return (bits & 0x8000) | magnitude


# ROW DESIGNS
def designed_element(rng, g_word, design):
    """A raw element chosen against its coefficient to hit one corner."""
    gr, gi = g_word & 0xFFFF, g_word >> 16
    if design == "cancel":
        # ur*gr - ui*gi with ur = gi and ui = gr cancels exactly to +0
        return word(gi, gr)
    if design == "cancel_negated":
        return word(gi ^ 0x8000, gr ^ 0x8000)
    if design == "near_cancel":
        return word(near(rng, gi), near(rng, gr))
    if design == "negative_zero":
        return word(0x8000, rng.choice([0x0000, 0x8000]))
    if design == "swap":
        return word(gr, gi)
    return random_word(rng, ALL_KINDS)


def overflow_edge_element(rng, g_word):
    """A raw element whose real product lands near 65520, the overflow boundary."""
    gr = decode(g_word & 0xFFFF)[2]
    target = Fraction(65520) + Fraction(rng.randrange(-40, 41), 2)
    ur = rne16(target / abs(gr))
    if rng.getrandbits(1):
        ur ^= 0x8000
    return word(ur, 0x0000)


def wide_sum_element(rng, g_word):
    """A raw element whose real part sums two products to just above 2^32."""
    gr_value = decode(g_word & 0xFFFF)[2]
    gi_value = decode(g_word >> 16)[2]
    # the first term, ur*gr, comes as close to 2^32 as binary16 allows
    quotient = Fraction(2**32 - rng.randrange(2**24)) / gr_value
    ur = rne16(quotient) if abs(quotient) < MAX_FINITE else (0x7BFF | (0x8000 * (quotient < 0)))
    second = Fraction(2**32 + rng.randrange(2**16)) - decode(ur)[2] * gr_value
    # the second term is -ui*gi, so ui takes the sign that makes it add
    ui = rne16(-second / gi_value)
    return word(ur, ui)


def build(rng, row_len):
    tables = []
    rows = []

    def add_phase(table, row_count, element_source):
        tables.append(table)
        index = len(tables) - 1
        for _ in range(row_count):
            rows.append((index, [element_source(table, position) for position in range(row_len)]))

    identity = [word(0x3C00, 0x0000)] * row_len

    # reset table, finite rows: no flag
    add_phase(identity, 4, lambda table, position: random_word(rng, FINITE_KINDS))
    # reset table, every class: inf*0 in the imaginary part gives NaN
    add_phase(identity, 4, lambda table, position: random_word(rng, ALL_KINDS))
    # finite tables and rows kept small enough not to overflow
    for _ in range(3):
        table = [random_word(rng, FINITE_KINDS) for _ in range(row_len)]
        add_phase(table, 6, lambda table, position: random_word(rng, FINITE_KINDS))
    # every class against every class
    for _ in range(6):
        table = [random_word(rng, ALL_KINDS) for _ in range(row_len)]
        add_phase(table, 24, lambda table, position: random_word(rng, ALL_KINDS))
    # products near the subnormal range that round to normal or to zero
    for _ in range(4):
        table = [random_word(rng, ["tiny", "subnormal", "unit"]) for _ in range(row_len)]
        add_phase(table, 24, lambda table, position: random_word(rng, ["tiny", "subnormal"]))
    # large products that overflow or cancel back into range
    table = [random_word(rng, ["large", "max", "unit"]) for _ in range(row_len)]
    add_phase(table, 6, lambda table, position: random_word(rng, ["large", "max", "unit"]))
    # one product per row near the overflow boundary, the rest small
    table = [word(f16(rng.getrandbits(1), rng.randrange(22, 24), rng.randrange(0x400)), 0)
             for _ in range(row_len)]
    tables.append(table)
    for _ in range(12):
        position = rng.randrange(row_len)
        elements = [word(pick(rng, "unit") & 0xBFFF, pick(rng, "tiny")) for _ in range(row_len)]
        elements[position] = overflow_edge_element(rng, table[position])
        rows.append((len(tables) - 1, elements))
    # two products that sum just past 2^32, the top bit of the exact sum
    table = [word(f16(rng.getrandbits(1), 30, rng.randrange(0x3C0, 0x400)),
                  f16(rng.getrandbits(1), rng.randrange(26, 30), rng.randrange(0x400)))
             for _ in range(row_len)]
    add_phase(table, 8, lambda table, position: wide_sum_element(rng, table[position]))
    # exact and near cancellation, zero signs
    for _ in range(3):
        table = [random_word(rng, ["unit", "tiny", "subnormal", "large", "max"])
                 for _ in range(row_len)]
        designs = ["cancel", "cancel_negated", "near_cancel", "negative_zero", "swap", "any"]
        add_phase(table, 24, lambda table, position: designed_element(
            rng, table[position], rng.choice(designs)))
    return tables, rows


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--row-len", type=int, default=48)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    tables, rows = build(rng, args.row_len)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # one hex word per line, a complex word has its imaginary part in 31:16
    def write(name, words):
        (out / name).write_text("".join(f"{value:08x}\n" for value in words))

    expected = []
    info = []
    for table_index, elements in rows:
        table = tables[table_index]
        calibrated = [calibrate(u, g) for u, g in zip(elements, table)]
        expected.extend(calibrated)
        info.append(table_index | (int(any(nonfinite(x) for x in calibrated)) << 8))

    # row_info: bits 7:0 table index, bit 8 row_nonfinite
    write("counts.hex", [len(tables), len(rows), args.row_len])
    write("tables.hex", [value for table in tables for value in table])
    write("rows.hex", [value for _, elements in rows for value in elements])
    write("expect.hex", expected)
    write("row_info.hex", info)
    flagged = sum(value >> 8 for value in info)
    print(f"gen_snap_vectors: {len(tables)} tables, {len(rows)} rows, "
          f"{len(expected)} elements, {flagged} rows flagged nonfinite")


if __name__ == "__main__":
    main()
