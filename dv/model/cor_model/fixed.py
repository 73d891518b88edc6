"""Fixed-point helpers."""

import numpy as np


def round_shift(value, shift):
    """Round an integer array right by ``shift`` bits, half up.

    Adds 2^(shift-1) and shifts right arithmetically, which is the rounding
    of the filter, the FFT stages and the requantizer. A shift of 0 returns
    the value unchanged.
    """
    value = np.asarray(value, dtype=np.int64)
    if shift <= 0:
        return value.copy()
    return (value + (np.int64(1) << np.int64(shift - 1))) >> np.int64(shift)


def saturate(value, width):
    """Clamp an integer array to signed ``width`` bits.

    Returns the clamped array and a boolean array marking clamped entries.
    """
    value = np.asarray(value, dtype=np.int64)
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    clamped = (value > high) | (value < low)
    return np.clip(value, low, high), clamped


def round_half_up(value):
    """Round a float array to the nearest integer, ties towards +infinity."""
    return np.floor(np.asarray(value, dtype=np.float64) + 0.5).astype(np.int64)
