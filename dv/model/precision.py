#!/usr/bin/env python3
"""Run the 500 two-target trials and print the hit rate, the worst error and every miss."""

import argparse
import functools
import multiprocessing
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hakea import precision  # noqa: E402
from hakea.scenario import half_power_beamwidth  # noqa: E402


def summarize(outcomes, variant):
    hits = sum(1 for o in outcomes if o[variant]["hit"])
    errors = [o[variant]["error"] for o in outcomes if o[variant]["error"] is not None]
    worst = max(errors) if errors else float("nan")
    return hits, worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=precision.TRIALS)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--lam", type=float, default=precision.LAMBDA,
                        help="loading factor; the acceptance figure uses the default")
    args = parser.parse_args()

    start = time.time()
    with multiprocessing.Pool(args.jobs) as pool:
        outcomes = pool.map(functools.partial(precision.run_trial, lam=args.lam),
                            range(args.trials), chunksize=4)
    elapsed = time.time() - start

    print("two targets %.4f apart in sine space (half the half-power beamwidth), "
          "SNR %.0f dB, lambda %g, seed %d" % (0.5 * half_power_beamwidth(), precision.SNR_DB,
                                               args.lam, precision.SEED))
    failed = False
    for variant, label in (("split", "split reciprocal pivot (specified)"),
                           ("unsplit", "unsplit pivot y = (H(r), +0)")):
        for o in outcomes:
            if not o[variant]["hit"]:
                ref = o["reference"]
                print("MISS %s trial %d: %s; model %s %s; reference %s %s" % (
                    variant, o["index"], o[variant]["reason"], o[variant]["angles"][:2],
                    ["%.4g" % p for p in o[variant]["powers"][:2]], ref["angles"][:2],
                    ["%.4g" % p for p in ref["powers"][:2]]))
        hits, worst = summarize(outcomes, variant)
        rate = hits / len(outcomes)
        print("%s: %d of %d hits (%.1f%%), worst power error %.4f dB" % (
            label, hits, len(outcomes), 100.0 * rate, worst))
        if variant == "split":
            failed = rate < precision.HIT_RATE_TARGET
    print("the reference resolved both targets within two grid steps in %d of %d trials" % (
        sum(1 for o in outcomes if o["resolved"]), len(outcomes)))
    print("%d trials in %.1f s on %d processes" % (len(outcomes), elapsed, args.jobs))
    print("MEASURED precision_hit_rate %.4f target %.2f" % (
        summarize(outcomes, "split")[0] / len(outcomes), precision.HIT_RATE_TARGET))
    if failed:
        print("PRECISION FAILED")
        return 1
    print("PRECISION PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
