"""Integer rounding and reciprocal functions."""

import numpy as np


def bitlen(value):
    """Bits needed for a nonnegative integer (0 for 0)."""
    return int(value).bit_length()


def shift_round(value, shift):
    """Round half up of value / 2^shift; a negative shift is an exact left shift."""
    if shift <= 0:
        return value << (-shift)
    return (value + (1 << (shift - 1))) >> shift


def shift_round_array(values, shift):
    """shift_round on an integer NumPy array (int64 or object)."""
    if shift <= 0:
        return values * (1 << (-shift))
    return (values + (1 << (shift - 1))) >> shift


def saturate(value, width):
    """Clamp to the signed range of width bits."""
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    return max(low, min(high, value))


def saturate_array(values, width):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    return np.clip(values, low, high)


def saturate_unsigned(value, width):
    return max(0, min((1 << width) - 1, value))


def round_away(value, shift):
    """Round half away from zero of value / 2^shift (used for LLRs only)."""
    if shift <= 0:
        return value << (-shift)
    half = 1 << (shift - 1)
    if value >= 0:
        return (value + half) >> shift
    return -((-value + half) >> shift)


def round_away_array(values, shift):
    half = 1 << (shift - 1)
    magnitude = (np.abs(values) + half) >> shift
    return np.where(values < 0, -magnitude, magnitude)


# Reciprocal: 256-entry seed table, indexed by the 8 bits below the leading one
RECIP_SEED = [int(round(2 ** 16 / (1 + (i + 0.5) / 256))) for i in range(256)]

# Reciprocal square root: 256 entries, 128 for a mantissa in [1/4, 1/2)
# and 128 for [1/2, 1), each indexed by the 7 bits below the leading one
RSQRT_SEED = [int(round(2 ** 15 / (0.25 + (i + 0.5) / 512) ** 0.5)) for i in range(128)] + \
    [int(round(2 ** 15 / (0.5 + (i + 0.5) / 256) ** 0.5)) for i in range(128)]


RECIP_STEPS = 2


def recip(value, width=32):
    """Newton-Raphson reciprocal of a positive integer.

    Returns (y, n) with 1/value ~= y * 2^-(n + width - 2), y in
    [2^(width-2), 2^(width-1)] and n = bitlen(value). Two iterations from the
    seed table on a width-bit mantissa.
    """
    value = int(value)
    if value <= 0:
        raise ValueError("recip of a nonpositive value")
    n = bitlen(value)
    mant = value << (width - n) if n <= width else value >> (n - width)
    index = (mant >> (width - 9)) & 0xFF
    y = RECIP_SEED[index] << (width - 17)
    for _ in range(RECIP_STEPS):
        product = (mant * y) >> (width - 1)
        y = (y * ((1 << width) - product)) >> (width - 1)
    return y, n


def rsqrt(value):
    """Newton-Raphson reciprocal square root of a positive integer below 2^32.

    Returns (y, n) with n even and 1/sqrt(value) ~= y * 2^-(30 + n/2),
    y in (2^30, 2^31]. One iteration from the seed table.
    """
    value = int(value)
    if value <= 0 or value >= 1 << 32:
        raise ValueError("rsqrt argument out of range")
    n = bitlen(value)
    n += n & 1
    mant = value << (32 - n)
    if mant >> 31:
        index = 128 + ((mant >> 24) & 0x7F)
    else:
        index = (mant >> 23) & 0x7F
    y0 = RSQRT_SEED[index] << 15
    square = (y0 * y0) >> 30
    scaled = (mant * square) >> 32
    error = 3 * (1 << 30) - scaled
    y1 = (y0 * error) >> 31
    return y1, n
