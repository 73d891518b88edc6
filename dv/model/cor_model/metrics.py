"""Accuracy metrics."""

import numpy as np


def dbc(rtl, ref):
    """Error power of ``rtl`` against ``ref`` relative to the power of ``ref``, in dB.

    Both are arrays of the same shape (one frame, both polarizations, or a
    stack of frames). For a tone the reference power is the carrier power.
    Returns -inf for an exact match.
    """
    rtl = np.asarray(rtl, dtype=np.complex128)
    ref = np.asarray(ref, dtype=np.complex128)
    if rtl.shape != ref.shape:
        raise ValueError(f"shapes differ: {rtl.shape} and {ref.shape}")
    signal = float(np.sum(np.abs(ref) ** 2))
    error = float(np.sum(np.abs(rtl - ref) ** 2))
    if signal == 0.0:
        raise ValueError("reference has no power")
    if error == 0.0:
        return -np.inf
    return 10.0 * np.log10(error / signal)


def dbc_peak(rtl, ref):
    """Error power relative to the strongest reference channel, in dB.

    The carrier is the largest |ref|^2 in the array, and the error is the
    total error power of the array.
    """
    rtl = np.asarray(rtl, dtype=np.complex128)
    ref = np.asarray(ref, dtype=np.complex128)
    carrier = float(np.max(np.abs(ref) ** 2))
    error = float(np.sum(np.abs(rtl - ref) ** 2))
    if carrier == 0.0:
        raise ValueError("reference has no power")
    if error == 0.0:
        return -np.inf
    return 10.0 * np.log10(error / carrier)
