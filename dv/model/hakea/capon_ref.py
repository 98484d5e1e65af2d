"""NumPy float64 Capon reference beside the bit-exact model."""

import numpy as np

from .fp import f16_to_float
from .params import PRODUCTION


def words_to_complex(words):
    return np.array([complex(f16_to_float(w & 0xFFFF), f16_to_float((w >> 16) & 0xFFFF))
                     for w in words])


def capon_denominators(row, cal, steer, lam, params=PRODUCTION):
    """Capon denominators d[a] = w^H (R_fb + Ld I)^-1 w in the model's units."""
    size = params.sub_len
    x = words_to_complex(row) * words_to_complex(cal)
    snaps = np.array([x[s:s + size] for s in range(params.snapshots)])
    cov = snaps.T @ snaps.conj()
    flip = np.eye(size)[::-1]
    cov_fb = 0.5 * (cov + flip @ cov.conj() @ flip)
    load = f16_to_float(lam) * np.real(np.trace(cov_fb)) / size
    loaded = cov_fb + load * np.eye(size)
    inverse = np.linalg.inv(loaded)
    weights = words_to_complex(steer).reshape(params.angles, size)
    dens = np.real(np.einsum("ai,ij,aj->a", weights.conj(), inverse, weights))
    return dens


def reference_peaks(dens, params=PRODUCTION):
    """Peaks of float denominators by the specification's rule, strongest first."""
    count = len(dens)
    candidates = []
    for a in range(count):
        if np.isnan(dens[a]):
            continue
        is_peak = True
        for b in (a - 1, a + 1):
            if b < 0 or b >= count or np.isnan(dens[b]):
                continue
            if not (dens[a] < dens[b] or (dens[a] == dens[b] and b > a)):
                is_peak = False
        if is_peak:
            candidates.append((dens[a], a))
    candidates.sort()
    chosen = [a for _, a in candidates[:params.peaks]]
    return chosen, [1.0 / dens[a] for a in chosen]


def capon_reference(row, cal, steer, lam, params=PRODUCTION):
    dens = capon_denominators(row, cal, steer, lam, params)
    angles, powers = reference_peaks(dens, params)
    return {"d": dens, "angles": angles, "powers": powers}
