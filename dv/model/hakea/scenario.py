"""Stimulus for the request path: steering table and two-target rows."""

import math

import numpy as np

from .fp import float_to_f16
from .params import PRODUCTION


def grid_sines(params=PRODUCTION):
    return np.array([-1.0 + 2.0 * a / params.angles for a in range(params.angles)])


def pack_complex_f16(value):
    return (float_to_f16(float(value.imag)) << 16) | float_to_f16(float(value.real))


def steering_words(params=PRODUCTION):
    """Steering table words, word a*M + i."""
    words = []
    for u in grid_sines(params):
        for i in range(params.sub_len):
            words.append(pack_complex_f16(np.exp(1j * math.pi * u * i)))
    return words


def half_power_beamwidth(params=PRODUCTION):
    """Half-power beamwidth of one subarray in sine space at broadside.

    A uniform M-element array at half-wavelength spacing has its half-power
    beamwidth at 0.886 * 2 / M in sine space.
    """
    return 0.886 * 2.0 / params.sub_len


def two_target_row(rng, params=PRODUCTION, snr_db=20.0, amplitude=1.0, span=0.75):
    """Row words and the true target sines for one trial.

    Two unit targets half a beamwidth apart with independent uniform phases,
    their centre uniform in [-span, span] of sine space, plus complex white
    Gaussian noise at the given per-element SNR.
    """
    separation = 0.5 * half_power_beamwidth(params)
    centre = rng.uniform(-span, span)
    sines = (centre - separation / 2, centre + separation / 2)
    phases = rng.uniform(0.0, 2.0 * math.pi, size=2)
    n = np.arange(params.row_len)
    row = np.zeros(params.row_len, dtype=complex)
    for u, phase in zip(sines, phases):
        row += amplitude * np.exp(1j * (math.pi * u * n + phase))
    noise_power = amplitude ** 2 * 10.0 ** (-snr_db / 10.0)
    noise = rng.standard_normal(params.row_len) + 1j * rng.standard_normal(params.row_len)
    row += noise * math.sqrt(noise_power / 2.0)
    return [pack_complex_f16(v) for v in row], sines
