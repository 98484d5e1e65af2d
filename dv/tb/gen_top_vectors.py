#!/usr/bin/env python3
"""Vector files of the top-level tests that the model's own generator does not write.

Expected values come from the model package in dv/model (the float64 Capon
reference and the cycle-by-cycle corrector), in the formats of the
verification document, section "Vector files".

* ``host_accept_reference.txt``: per precision trial, in push order, the two
  strongest peaks of the float64 reference as ``trial angle0 angle1 power0
  power1`` (angles decimal, powers as decimal floats).
* ``iqc_w18_in.txt``, ``iqc_w18_out.txt``, ``iqc_w18_regs.txt``: one
  estimation window at W = 18 with tones near full scale, a WLOG write while
  that window is being solved, the swap at the next chirp marker and
  corrected output, checked against the model.
"""

import argparse
import math
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from hakea import capon_ref, gen_iqc, iqc, precision, scenario  # noqa: E402
from hakea.params import PRODUCTION, PROOF  # noqa: E402


def write_lines(out, name, lines):
    with open(os.path.join(out, name), "w") as handle:
        for line in lines:
            handle.write(line)
            handle.write("\n")


def accept_reference(params, trials):
    """Reference peaks of every trial in the order host_accept.txt pushes them."""
    steer = scenario.steering_words(params)
    lines = ["# trial angle0 angle1 power0 power1 of the float64 Capon reference"]
    for index in range(trials):
        inp, _ = precision.trial_input(index, params, steer)
        reference = capon_ref.capon_reference(inp.row, inp.cal, inp.steer, inp.lam, params)
        angles = list(reference["angles"][:2]) + [0xFFFF] * 2
        powers = list(reference["powers"][:2]) + [0.0] * 2
        lines.append("%d %d %d %.17g %.17g" % (index, angles[0], angles[1], powers[0],
                                               powers[1]))
    return lines


def w18_stream(seed=18):
    """W = 18 window with tones near full scale, solved, swapped and applied."""
    wlog = 18
    frames = 1 << wlog
    rng = np.random.default_rng(seed)
    writer = gen_iqc.StreamWriter(rng)
    writer.idle(4, ready=1)
    writer.config(iqc.ctrl_word(True, True, wlog))
    writer.check()

    # one tone per channel, the larger of I and Q near -3 dBFS (channel 0)
    # or up to -0.3 dBFS, with little noise
    gains = [1.528] + [float(g) for g in np.linspace(0.6, 1.9, iqc.CHANNELS - 1)]
    deltas = [30.0] + [float(d) for d in np.linspace(-35.0, 35.0, iqc.CHANNELS - 1)]
    after = 3000
    total = frames + after
    n = np.arange(total)
    x_i = np.zeros((iqc.CHANNELS, total), dtype=np.int64)
    x_q = np.zeros_like(x_i)
    for chan in range(iqc.CHANNELS):
        peak = 23170.0 if chan == 0 else 32400.0
        amplitude = peak / max(1.0, gains[chan]) - 200.0
        k = (97 + 131 * chan) | 1
        phase = rng.uniform(0, 2 * math.pi)
        s = amplitude * np.exp(1j * (2 * math.pi * k * n / frames + phase))
        s += 20.0 * (rng.standard_normal(total) + 1j * rng.standard_normal(total))
        dc_i, dc_q = rng.uniform(-100, 100, size=2)
        a, b = gen_iqc.iqsignal.impair(s, gains[chan], deltas[chan], dc_i, dc_q)
        x_i[chan] = a
        x_q[chan] = b

    for frame in range(frames):
        for chan in range(iqc.CHANNELS):
            writer.sample(chan, int(x_i[chan, frame]), int(x_q[chan, frame]))
    # the solver works on the W = 18 sums while WLOG changes for the next window
    writer.config(iqc.ctrl_word(True, True, iqc.WLOG_MIN))
    swapped = False
    for frame in range(frames, total):
        for chan in range(iqc.CHANNELS):
            chirp = 0
            if chan == 0 and not swapped and writer.can_chirp() and frame % 64 == 0:
                chirp = 1
                swapped = True
            writer.sample(chan, int(x_i[chan, frame]), int(x_q[chan, frame]), chirp)
    if not swapped:
        raise RuntimeError("no chirp marker fitted after the solve guard")
    writer.idle(16, ready=1)
    writer.check()
    return writer


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--proof-size", action="store_true",
                        help="only the reference of the proof-size acceptance script")
    parser.add_argument("--trials", type=int, default=precision.TRIALS)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    params = PROOF if args.proof_size else PRODUCTION
    write_lines(args.out, "host_accept_reference.txt", accept_reference(params, args.trials))
    if not args.proof_size:
        writer = w18_stream()
        write_lines(args.out, "iqc_w18_in.txt", writer.lines)
        write_lines(args.out, "iqc_w18_out.txt", writer.output_lines())
        write_lines(args.out, "iqc_w18_regs.txt", writer.checks)
        solved = writer.model.solved
        for entry in solved:
            print("solved W=%d: reasons %s" % (entry.wlog, entry.reasons))
            for chan, coef in enumerate(entry.coefs):
                if coef is not None:
                    print("  channel %2d c_iq %7d c_qq %7d dc %5d %5d" % (
                        chan, coef.c_iq, coef.c_qq, coef.dc_i, coef.dc_q))
    return 0


if __name__ == "__main__":
    sys.exit(main())
