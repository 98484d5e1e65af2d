"""Two-target acceptance trials: bit-exact model against the float64 reference."""

import math

import numpy as np

from . import capon_ref, request, scenario
from .fp import f32_to_float, float_to_f16
from .params import PRODUCTION

SEED = 20240611
TRIALS = 500
SNR_DB = 20.0
LAMBDA = 0.01
POWER_TOLERANCE_DB = 0.5
HIT_RATE_TARGET = 0.95
COMPARED_PEAKS = 2


def trial_input(index, params=PRODUCTION, steer=None, lam=LAMBDA):
    """Row, tables and loading of trial ``index``, seeded by the trial number."""
    rng = np.random.default_rng([SEED, index])
    row, sines = scenario.two_target_row(rng, params, snr_db=SNR_DB)
    if steer is None:
        steer = scenario.steering_words(params)
    inp = request.RequestInput(row=row, cal=request.identity_cal(params), steer=steer,
                               lam=float_to_f16(lam), cell=index & 0xFFFF,
                               tag=index & 0xFFFF)
    return inp, sines


def compare(result, reference):
    """Hit test of one trial. Returns (hit, worst error in dB, reason)."""
    model_top = list(zip(result.angles, result.powers))[:COMPARED_PEAKS]
    ref_top = list(zip(reference["angles"], reference["powers"]))[:COMPARED_PEAKS]
    model_angles = sorted(a for a, _ in model_top)
    ref_angles = sorted(a for a, _ in ref_top)
    if model_angles != ref_angles:
        return False, None, "indices model %s reference %s" % (
            [a for a, _ in model_top], [a for a, _ in ref_top])
    ref_power = dict(ref_top)
    worst = 0.0
    for angle, power_bits in model_top:
        power = f32_to_float(power_bits)
        if not (power > 0 and math.isfinite(power)):
            return False, math.inf, "power %r at angle %d" % (power, angle)
        error = abs(10.0 * math.log10(power / ref_power[angle]))
        worst = max(worst, error)
    if worst > POWER_TOLERANCE_DB:
        return False, worst, "power error %.3f dB" % worst
    return True, worst, ""


def resolved(sines, angles, params=PRODUCTION):
    """Each true target has one of the given peaks within two grid steps."""
    step = 2.0 / params.angles
    grid = [-1.0 + step * a for a in angles]
    return all(any(abs(g - u) <= 2 * step for g in grid) for u in sines)


def run_trial(index, params=PRODUCTION, lam=LAMBDA):
    """Both pivot variants of one trial against the reference."""
    inp, sines = trial_input(index, params, lam=lam)
    reference = capon_ref.capon_reference(inp.row, inp.cal, inp.steer, inp.lam, params)
    front = request.run_front(inp, params)
    outcome = {"index": index, "sines": sines, "reference": reference,
               "resolved": resolved(sines, reference["angles"][:COMPARED_PEAKS], params)}
    for name, split in (("split", True), ("unsplit", False)):
        result = request.run_back(inp, front, params, split=split)
        hit, error, reason = compare(result, reference)
        outcome[name] = {"hit": hit, "error": error, "reason": reason,
                         "angles": result.angles,
                         "powers": [f32_to_float(p) for p in result.powers],
                         "flags": result.flags, "record": result.record}
    return outcome
