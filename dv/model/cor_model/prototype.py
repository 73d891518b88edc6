"""Prototype filter design."""

import functools

import numpy as np
from scipy import optimize

TAPS = 12
COEF_W = 18
DEFAULT_BETA = 8.0

# Cutoff search range, in channel spacings
CUTOFF_RANGE = (0.45, 0.6)


def _kaiser_sinc(M, cutoff, beta):
    length = TAPS * M
    n = np.arange(length) - (length - 1) / 2
    return np.sinc(2.0 * cutoff / M * n) * np.kaiser(length, beta)


def nyquist_error(h, M):
    """Largest autocorrelation of h at a nonzero multiple of M, relative to lag 0.

    A prototype whose |H|^2 is Nyquist(M) has these near zero, which is what
    lets the adjoint bank rebuild the input.
    """
    h = np.asarray(h, dtype=np.float64)
    length = h.shape[0]
    zero = np.dot(h, h)
    lags = [np.dot(h[:length - lag * M], h[lag * M:]) for lag in range(1, TAPS)]
    return float(np.max(np.abs(lags)) / zero)


def design(M, beta=DEFAULT_BETA):
    """Design the 12M-tap symmetric prototype for 4/3 oversampling.

    The prototype is a Kaiser-windowed sinc. Its cutoff, near half a channel
    spacing, is tuned so that |H|^2 is as close to Nyquist(M) as possible,
    and the window puts the stopband past 2/(3M), where a 4/3-oversampled
    bank would alias.

    Arguments:
        M: channel count.
        beta: Kaiser window parameter.

    Returns:
        (coef18, prototype): coef18 is an int64 array of the 6M stored
        coefficients h[n], n < 6M, 18-bit two's complement with the peak at
        2^17 - 1. prototype is the float64 array of all 12M taps before
        quantization, scaled to a peak of 1.
    """
    coef18, prototype = _design_cached(M, float(beta))
    return coef18.copy(), prototype.copy()


@functools.lru_cache(maxsize=16)
def _design_cached(M, beta):
    found = optimize.minimize_scalar(
        lambda cutoff: nyquist_error(_kaiser_sinc(M, cutoff, beta), M),
        bounds=CUTOFF_RANGE,
        method="bounded",
        options={"xatol": 1e-6},
    )
    prototype = _kaiser_sinc(M, found.x, beta)
    prototype /= np.max(np.abs(prototype))
    full = np.rint(prototype * ((1 << (COEF_W - 1)) - 1)).astype(np.int64)
    return full[:TAPS * M // 2].copy(), prototype


def full_taps(coef18):
    """All 12M taps from the 6M stored ones, h[n] = h[12M - 1 - n]."""
    coef18 = np.asarray(coef18, dtype=np.int64)
    return np.concatenate([coef18, coef18[::-1]])
