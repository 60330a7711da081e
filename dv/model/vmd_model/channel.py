"""Channels, symbols and noise for the case generator and the studies."""

import numpy as np

from .numerics import MOD_NORM, QM


def rayleigh(rng, antennas, layers, correlation=0.0):
    """Unit-power channel [antenna][layer], optionally with exponential
    receive correlation r^|i-j| between antennas."""
    white = (rng.standard_normal((antennas, layers))
             + 1j * rng.standard_normal((antennas, layers))) / np.sqrt(2)
    if correlation == 0.0:
        return white
    index = np.arange(antennas)
    matrix = correlation ** np.abs(index[:, None] - index[None, :])
    root = np.linalg.cholesky(matrix)
    return root @ white


def pam_levels(bits, per_dim):
    """TS 38.211 section 5.1 Gray PAM level of one dimension, odd integers.

    bits is [n][per_dim], the dimension's bits in order (b0, b2, ... for I).
    """
    sign = 1 - 2 * bits[:, 0]
    if per_dim == 1:
        return sign
    level = 2 - (1 - 2 * bits[:, per_dim - 1])
    for k in range(per_dim - 2, 0, -1):
        level = (1 << (per_dim - k)) - (1 - 2 * bits[:, k]) * level
    return sign * level


def modulate(bits, mod):
    """Unit-power symbols from bits [n][Qm] for modulation code 1 to 4."""
    qm = QM[mod]
    per_dim = qm // 2
    i_level = pam_levels(bits[:, 0::2], per_dim)
    q_level = pam_levels(bits[:, 1::2], per_dim)
    return (i_level + 1j * q_level) / np.sqrt(MOD_NORM[mod])


def random_bits(rng, count, mod):
    return rng.integers(0, 2, size=(count, QM[mod]))


def quantize(values, scale):
    """Round and saturate complex values times scale to 16-bit I/Q."""
    re = np.clip(np.round(values.real * scale), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(values.imag * scale), -32768, 32767).astype(np.int64)
    return re, im


def complex_noise(rng, shape, variance):
    return (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) * np.sqrt(variance / 2)
