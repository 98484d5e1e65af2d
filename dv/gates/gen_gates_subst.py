#!/usr/bin/env python3
"""Write the substitution cases of the gate-level run regfile_macros.

The cases are those of chol_prod.txt, the production vectors of the chol
unit test, cut to the angles of hk_chol_subst at its layout size (four
lanes of 16 angle chains). For every angle the lane operations of the
forward substitution are traced with the transaction model's lane
arithmetic, so that the bench can check each operand that reaches a lane
and answer with the model's result. The trace must end on the z values and
denominators of the case file, and each denominator must equal the model's
own substitution, or the generator stops.

Usage: gen_gates_subst.py --chol FILE --out DIR
Writes DIR/subst_gates.txt.
"""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from hakea import fp, request  # noqa: E402
from hakea.lane import LOP_NMACC, LOP_SCALE2, LOP_SQMAG, lane_op  # noqa: E402
from hakea.params import PRODUCTION  # noqa: E402

LANES = 4
ANGLES = 64
SENTINEL = 0xC0DE
NEG_ZERO_PAIR = (fp.F32_NZERO, fp.F32_NZERO)
ZERO_PAIR = (0, 0)


# CASE FILE

class Tokens:
    """Hex words of a chol vector file, with the case names of its comments."""

    def __init__(self, path):
        self.words = []
        self.names = {}
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if not fields:
                    continue
                if fields[0] == "#":
                    if len(fields) >= 4 and fields[1] == "case":
                        self.names[int(fields[2])] = fields[3]
                    continue
                self.words += [int(field, 16) for field in fields]
        self.position = 0

    def take(self, count=None):
        if count is None:
            return self.take(1)[0]
        if self.position + count > len(self.words):
            raise SystemExit("chol vector file ended early")
        chunk = self.words[self.position:self.position + count]
        self.position += count
        return chunk


def cf16(word):
    return (word & 0xFFFF, word >> 16)


def read_cases(path):
    tokens = Tokens(path)
    m, lanes, angles, count = tokens.take(4)
    if m != PRODUCTION.sub_len or angles // lanes != ANGLES // LANES or angles < ANGLES:
        raise SystemExit("chol vector file of size {} {} {} does not hold the cases".format(
            m, lanes, angles))
    upper_count = m * (m - 1) // 2
    write_count = sum(r for r in range(m) for _ in range(r, m))
    cases = []
    for index in range(count):
        if tokens.take() != SENTINEL or tokens.take() != index:
            raise SystemExit("chol vector file out of step at case {}".format(index))
        tokens.take(6)  # floor, exponent, flags, tag, cell, lambda
        tokens.take(m * (m + 1) // 2)  # store contents
        steer = [[cf16(w) for w in tokens.take(m)] for _ in range(angles)]
        pivots = tokens.take(m)
        roots = tokens.take(m)
        pairs = [cf16(w) for w in tokens.take(m)]
        upper = [cf16(w) for w in tokens.take(upper_count)]
        tokens.take(write_count)
        zs = [[cf16(w) for w in tokens.take(m)] for _ in range(angles)]
        dens = tokens.take(angles)
        tokens.take()  # flags
        cases.append(dict(name=tokens.names.get(index, "case{}".format(index)), steer=steer,
                          pivots=pivots, roots=roots, pairs=pairs, upper=upper, zs=zs,
                          dens=dens))
    return m, cases


# SUBSTITUTION TRACE

def column_base(i):
    return i * (i - 1) // 2


def trace_angle(case, angle, m):
    """Lane steps of one angle chain as (opc, x, y, e, result, status)."""
    steps = []
    w = case["steer"][angle]
    den = ZERO_PAIR
    z = []
    for i in range(m):
        acc = fp.cf16_to_cf32(w[i])
        for k in range(i):
            u = case["upper"][column_base(i) + k]
            result, status = lane_op(LOP_NMACC, z[k], u, acc)
            steps.append((LOP_NMACC, z[k], u, acc, result, status))
            acc = result
        x = fp.cf32_to_cf16(acc)
        scaled, status = lane_op(LOP_SCALE2, x, case["pairs"][i], NEG_ZERO_PAIR)
        steps.append((LOP_SCALE2, x, case["pairs"][i], NEG_ZERO_PAIR, scaled, status))
        z.append(fp.cf32_to_cf16(scaled))
        result, status = lane_op(LOP_SQMAG, z[i], ZERO_PAIR, den)
        steps.append((LOP_SQMAG, z[i], ZERO_PAIR, den, result, status))
        den = result
    if z != case["zs"][angle] or den[0] != case["dens"][angle]:
        raise SystemExit("trace of angle {} of case {} ends off the case file".format(
            angle, case["name"]))

    # the model's own substitution of the same chain
    factor = [[None] * m for _ in range(m)]
    for i in range(1, m):
        for k in range(i):
            factor[k][i] = case["upper"][column_base(i) + k]
    pivots = list(zip(case["pivots"], case["roots"], case["pairs"]))
    model_den, _ = request.substitute(factor, pivots, w, PRODUCTION)
    if model_den != den[0]:
        raise SystemExit("model disagrees on d[{}] of case {}".format(angle, case["name"]))
    return steps


def hex16(pair):
    return "{:08x}".format((pair[1] << 16) | pair[0])


def hex32(pair):
    return "{:016x}".format((pair[1] << 32) | pair[0])


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--chol", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    m, cases = read_cases(args.chol)
    lines = ["{} {} {} {}".format(LANES, ANGLES, m, len(cases))]
    steps_total = 0
    for index, case in enumerate(cases):
        lines.append("case {} {}".format(index, case["name"]))
        lines.append(" ".join(hex16(pair) for pair in case["pairs"]))
        lines.append(" ".join(hex16(u) for u in case["upper"]))
        for angle in range(ANGLES):
            lines.append(" ".join(hex16(w) for w in case["steer"][angle]))
        for angle in range(ANGLES):
            for opc, x, y, e, result, status in trace_angle(case, angle, m):
                lines.append("{} {} {} {} {} {}".format(opc, hex16(x), hex16(y), hex32(e),
                                                        hex32(result), status))
                steps_total += 1
        lines.append(" ".join("{:08x}".format(d) for d in case["dens"][:ANGLES]))
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "subst_gates.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("gen_gates_subst: {} cases, {} lane steps, every denominator equal to the model's".format(
        len(cases), steps_total))


if __name__ == "__main__":
    main()
