"""Spectral kurtosis flags of the normalizer."""

from dataclasses import dataclass

import numpy as np

from . import search

SK_FRAC_BITS = 12
SK_ONE = 1 << SK_FRAC_BITS
SK_BOUND_W = 16
SK_SAMPLE_W = 16
SK_MEAN_BITS = 11


@dataclass
class SkResult:
    """SK windows of one stream.

    Attributes:
        flags: (W, C) booleans of the W closed windows.
        estimate: (W, C) SK estimator in floating point, nan where n < 2 or S1 = 0.
        counted: (W,) samples counted in each window.
        shift: (W, C) shifts r fixed at each window's first sample.
    """

    flags: np.ndarray
    estimate: np.ndarray
    counted: np.ndarray
    shift: np.ndarray

    @property
    def flag_count(self):
        """SK_FLAG_COUNT after the closed windows."""
        return int(self.flags.sum())


def msb(value):
    """Position of the highest set bit, 0 for 0."""
    return max(int(value).bit_length() - 1, 0)


def window_shift(y):
    """Shift r = max(0, msb(y) - 11) of a channel's window."""
    return max(0, msb(y) - SK_MEAN_BITS)


def sk_shape(nf, nt):
    """N d = 2 N_t N_f of Stokes I summed from two polarizations."""
    return 2 * nf * nt


def window_test(n, sum1, sum2, shape, low, high):
    """Integer SK test of one window and channel, as (low, high).

    The bounds are register codes with 12 fraction bits. Both sides are 0
    when n < 2 or S1 = 0, so neither test holds.
    """
    spread = n * sum2 - sum1 * sum1
    weight = n * shape + 1
    left = SK_ONE * spread * weight
    right = (n - 1) * sum1 * sum1
    return left < low * right, left > high * right


def window_estimate(n, sum1, sum2, shape):
    """SK = ((n N d + 1) / (n - 1)) (n S2 / S1^2 - 1) in floating point."""
    if n < 2 or sum1 == 0:
        return float("nan")
    return (n * shape + 1) / (n - 1) * (n * float(sum2) / float(sum1) ** 2 - 1.0)


def sk_windows(samples, excise, cfg, low, high, enable=True):
    """SK flags of every closed window of a stream, bit-exact to the specification.

    Arguments:
        samples: (T, C) integer instance samples I_c(t) from t = 0, the
            samples the normalizer has processed.
        excise: (T,) excised samples.
        cfg: SearchConfig (N_sk, k_n, N_f and N_t are used).
        low, high: SK_LOW and SK_HIGH codes.
        enable: SK enable. While it is off no window is flagged.

    The shift of each window comes from the normalizer's mean before its
    update at the window's first sample, so the normalizer is run alongside.
    """
    samples = np.asarray(samples)
    excise = np.asarray(excise, dtype=bool)
    count, channels = samples.shape
    nsk = cfg.nsk
    windows = count // nsk
    shape = sk_shape(cfg.nf, cfg.nt)
    limit = (1 << SK_SAMPLE_W) - 1
    flags = np.zeros((windows, channels), dtype=bool)
    estimate = np.full((windows, channels), np.nan)
    counted = np.zeros(windows, dtype=np.int64)
    shifts = np.zeros((windows, channels), dtype=np.int64)
    state = None
    for w in range(windows):
        first = w * nsk
        rows = slice(first, first + nsk)

        # Fix each channel's shift from the state before the first sample
        if state is None:
            mean = [0] * channels
            valid = [False] * channels
        else:
            mean = state.mean
            valid = state.valid
        for c in range(channels):
            if first != 0 and valid[c]:
                y = int(mean[c]) >> 8
            elif not excise[first]:
                y = int(samples[first, c])
            else:
                y = 0
            shifts[w, c] = window_shift(y)
        _, state = search.normalize_int(samples[rows], excise[rows], cfg.norm_log2, state=state)

        # Sum the counted samples
        kept = samples[rows][~excise[rows]].astype(np.int64)
        n = kept.shape[0]
        counted[w] = n
        values = np.minimum(limit, kept >> shifts[w][None, :])
        sums1 = values.sum(axis=0)
        sums2 = (values * values).sum(axis=0)
        for c in range(channels):
            sum1 = int(sums1[c])
            sum2 = int(sums2[c])
            below, above = window_test(n, sum1, sum2, shape, low, high)
            flags[w, c] = enable and (below or above)
            estimate[w, c] = window_estimate(n, sum1, sum2, shape)
    return SkResult(flags, estimate, counted, shifts)


def flagged_samples(flags, nsk, count):
    """(count, C) booleans of the samples that the engine reads as 0."""
    flags = np.asarray(flags, dtype=bool)
    mask = np.zeros((count, flags.shape[1]), dtype=bool)
    for w in range(flags.shape[0]):
        mask[w * nsk:min((w + 1) * nsk, count)] = flags[w]
    return mask


def bound_code(value):
    """SK_LOW or SK_HIGH code of a bound, rounded and saturated to 16 bits."""
    return int(min(max(round(value * SK_ONE), 0), (1 << SK_BOUND_W) - 1))
