#!/usr/bin/env python3
"""Image rejection of the bit-exact corrector on imbalanced multi-tone windows."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hakea import iqc, iqsignal  # noqa: E402

SEED = 7
GAIN = 1.528
TARGET_DB = 45.0


def cases():
    return [(GAIN, 30.0)] + [(GAIN, float(d)) for d in range(-35, 36, 5)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--wlog", type=int, default=16)
    args = parser.parse_args()
    length = 1 << args.wlog
    rng = np.random.default_rng(SEED)
    sums = []
    corrected_windows = []
    for gain, delta in cases():
        dc_i, dc_q = rng.uniform(-300, 300, size=2)
        estimate = iqsignal.impair(iqsignal.clean_signal(rng, length), gain, delta, dc_i, dc_q)
        apply = iqsignal.impair(iqsignal.clean_signal(rng, length), gain, delta, dc_i, dc_q)
        sums.append(iqsignal.moment_sums(*estimate))
        corrected_windows.append(apply)
    reasons, coefs, mask = iqc.solve_set(sums, args.wlog)
    worst = np.inf
    failed = False
    print("window 2^%d samples per channel, tones at bins %s" % (
        args.wlog, iqsignal.tone_bins(length)))
    for chan, (gain, delta) in enumerate(cases()):
        x_i, x_q = corrected_windows[chan]
        before = iqsignal.image_rejection_db(x_i - int(round(x_i.mean())),
                                             x_q - int(round(x_q.mean())))
        if reasons[chan] != iqc.REJ_NONE:
            print("channel %2d g %.3f delta %+5.1f: rejected (%s)" % (
                chan, gain, delta, iqc.REJECT_NAMES[reasons[chan]]))
            failed = True
            continue
        coef = coefs[chan]
        y_i, y_q = iqsignal.correct_array(coef, x_i, x_q)
        after = iqsignal.image_rejection_db(y_i, y_q)
        worst = min(worst, after)
        print("channel %2d g %.3f delta %+5.1f: c_iq %7d c_qq %7d dc %5d %5d, "
              "image rejection %5.1f dB before, %5.1f dB after" % (
                  chan, gain, delta, coef.c_iq, coef.c_qq, coef.dc_i, coef.dc_q, before, after))
        if after < TARGET_DB:
            failed = True
    print("MEASURED image_rejection_db %.1f target %.1f" % (worst, TARGET_DB))
    if failed:
        print("IMAGE REJECTION FAILED")
        return 1
    print("IMAGE REJECTION PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
