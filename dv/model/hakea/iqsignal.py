"""Imbalanced multi-tone test signals and the image-rejection measurement."""

import math

import numpy as np

from . import iqc

# tone bins of a 2^16-sample window, scaled for shorter windows
TONE_BINS_64K = (1031, 4099, 12011, 23003)
TONE_AMPLITUDE = 2600.0
NOISE_RMS = 368.0  # per part, total SNR 20 dB over the four tones


def tone_bins(length):
    scale = length / 65536.0
    return [max(1, int(round(b * scale))) | 1 for b in TONE_BINS_64K]


def clean_signal(rng, length, amplitude=TONE_AMPLITUDE, noise_rms=NOISE_RMS):
    """Complex multi-tone at positive frequencies plus circular white noise."""
    n = np.arange(length)
    s = np.zeros(length, dtype=complex)
    for k in tone_bins(length):
        s += amplitude * np.exp(1j * (2 * math.pi * k * n / length + rng.uniform(0, 2 * math.pi)))
    s += noise_rms * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
    return s


def impair(s, gain, delta_deg, dc_i=0.0, dc_q=0.0):
    """x_I = s_I and x_Q = g*cos(delta)*s_Q - g*sin(delta)*s_I, offset and quantized."""
    delta = math.radians(delta_deg)
    x_i = s.real + dc_i
    x_q = gain * math.cos(delta) * s.imag - gain * math.sin(delta) * s.real + dc_q
    x_i = np.clip(np.round(x_i), -32768, 32767).astype(np.int64)
    x_q = np.clip(np.round(x_q), -32768, 32767).astype(np.int64)
    return x_i, x_q


def moment_sums(x_i, x_q):
    """Exact integer window sums (int64 holds them for 16-bit samples up to 2^18)."""
    return (int(x_i.sum()), int(x_q.sum()), int((x_i * x_i).sum()),
            int((x_q * x_q).sum()), int((x_i * x_q).sum()))


def correct_array(coef, x_i, x_q):
    """Vectorized bit-exact correction, identical to iqc.correct."""
    d_i = x_i - coef.dc_i
    d_q = x_q - coef.dc_q
    y_q = (coef.c_iq * d_i + coef.c_qq * d_q + (1 << (iqc.COEF_FRAC - 1))) >> iqc.COEF_FRAC
    return np.clip(d_i, -32768, 32767), np.clip(y_q, -32768, 32767)


def image_rejection_db(y_i, y_q):
    """Worst image rejection over the tones, in dB, of a window of corrected samples."""
    length = len(y_i)
    spectrum = np.abs(np.fft.fft(y_i.astype(float) + 1j * y_q.astype(float))) ** 2
    worst = math.inf
    for k in tone_bins(length):
        ratio = spectrum[k] / max(spectrum[length - k], 1e-300)
        worst = min(worst, 10 * math.log10(ratio))
    return worst
