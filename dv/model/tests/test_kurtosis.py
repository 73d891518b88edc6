"""Spectral kurtosis, zero-DM subtraction and engine zeroing of the search model."""

import sys

import numpy as np
from common import Checks

from cor_model import kurtosis, search


def direct_flags(samples, excise, cfg, low, high):
    """SK flags written from the register-level rules with plain loops, one channel at a time."""
    count, channels = samples.shape
    windows = count // cfg.nsk
    shape = 2 * cfg.nf * cfg.nt
    flags = np.zeros((windows, channels), dtype=bool)
    k = cfg.norm_log2
    for c in range(channels):
        mean = 0
        valid = False
        shift = 0
        n = sum1 = sum2 = 0
        for t in range(windows * cfg.nsk):
            x = int(samples[t, c])

            # Fix the shift at the window's first sample
            if t % cfg.nsk == 0:
                if t != 0 and valid:
                    y = mean >> 8
                else:
                    y = 0 if excise[t] else x
                top = y.bit_length() - 1 if y > 0 else 0
                shift = max(0, top - 11)
                n = sum1 = sum2 = 0

            # Count the sample and step the normalizer mean
            if excise[t]:
                if t == 0:
                    valid = False
            else:
                value = min(x >> shift, 65535)
                n += 1
                sum1 += value
                sum2 += value * value
                if t != 0 and valid:
                    mean += ((x << 8) - mean) >> k
                else:
                    mean = x << 8
                    valid = True

            # Test the window at its last sample
            if t % cfg.nsk == cfg.nsk - 1:
                spread = n * sum2 - sum1 * sum1
                left = 4096 * spread * (n * shape + 1)
                right = (n - 1) * sum1 * sum1
                flags[t // cfg.nsk, c] = left < low * right or left > high * right
    return flags


def test_flags(checks, rng):
    cfg = search.SearchConfig(nf=2, nt=4, nsk=256, norm_log2=5)
    shape = kurtosis.sk_shape(cfg.nf, cfg.nt)
    count, channels = 256 * 6 + 40, 24
    level = 3.0e5
    samples = rng.gamma(shape, level / shape, size=(count, channels))

    # Add impulsive power to one window and steady power to another
    samples[256:512, 5] *= np.where(rng.random(256) < 0.2, 6.0, 1.0)
    samples[768:1024, 9] = level
    samples[1024:1280, 11] = level * 40.0
    samples = samples.round().astype(np.int64)
    excise = np.zeros(count, dtype=bool)
    excise[[3, 700, 1300]] = True
    low = kurtosis.bound_code(0.6)
    high = kurtosis.bound_code(1.6)
    result = kurtosis.sk_windows(samples, excise, cfg, low, high)
    expect = direct_flags(samples, excise, cfg, low, high)
    checks.check("flags match the plain-loop rules", np.array_equal(result.flags, expect),
                 f"{np.argwhere(result.flags != expect).tolist()[:4]}")
    checks.check("only whole windows close", result.flags.shape == (6, channels))
    checks.check("impulsive power is flagged high", bool(result.flags[1, 5]) and result.estimate[1, 5] > 1.6,
                 f"SK {result.estimate[1, 5]:.2f}")
    checks.check("steady power is flagged low", bool(result.flags[3, 9]) and result.estimate[3, 9] < 0.6,
                 f"SK {result.estimate[3, 9]:.2f}")
    checks.check("power far above 16 times the window's mean is clipped and flagged",
                 bool(result.flags[4, 11]))
    noise = np.ones_like(result.flags)
    noise[1, 5] = noise[3, 9] = noise[4, 11] = False
    centre = float(np.nanmean(result.estimate[noise]))
    checks.check("Gaussian noise gives SK near 1 and no flag", abs(centre - 1.0) < 0.03
                 and not result.flags[noise].any(), f"mean SK {centre:.3f}")
    checks.check("excised samples are not counted",
                 result.counted.tolist() == [255, 256, 255, 256, 256, 255], f"{result.counted.tolist()}")
    checks.check("SK_FLAG_COUNT counts flagged channel windows", result.flag_count == int(expect.sum()))

    # Flag nothing while disabled, and everything with both bounds at 0
    off = kurtosis.sk_windows(samples, excise, cfg, low, high, enable=False)
    checks.check("no window is flagged while SK is disabled", off.flag_count == 0)
    reset = kurtosis.sk_windows(samples, excise, cfg, 0, 0)
    checks.check("reset bounds flag every window with A > 0",
                 np.array_equal(reset.flags, result.estimate > 0) and reset.flag_count > 100)

    # Take the shift from the mean, or from the first sample of a new stream
    big = (samples * 64).astype(np.int64)
    scaled = kurtosis.sk_windows(big, excise, cfg, low, high)
    checks.check("a 64 times larger power gives a larger shift and the same flags",
                 np.array_equal(scaled.flags, result.flags)
                 and np.all(scaled.shift[1:] == result.shift[1:] + 6), f"{scaled.shift[1, :4]}")
    expect_first = [kurtosis.window_shift(int(value)) for value in samples[0]]
    checks.check("the first window's shift comes from sample 0", result.shift[0].tolist() == expect_first)

    # Clip the first window when the stream's first sample is excised
    late = excise.copy()
    late[0] = True
    clipped = kurtosis.sk_windows(samples, late, cfg, low, high)
    checks.check("an excised first sample gives the first window a shift of 0, which clips power "
                 "above 65,535 so that the window is flagged low",
                 not clipped.shift[0].any() and clipped.flags[0].all()
                 and np.array_equal(clipped.flags[1:], result.flags[1:]))

    # Test the bounds strictly, at the exact boundary
    n, sum1, sum2 = 4, 8, 19
    spread = n * sum2 - sum1 * sum1
    exact = kurtosis.SK_ONE * spread * (n * shape + 1) / ((n - 1) * sum1 * sum1)
    code = int(exact)
    checks.check("the boundary value is a whole code", code == exact, f"{exact}")
    checks.check("SK equal to a bound is not flagged",
                 kurtosis.window_test(n, sum1, sum2, shape, code, code) == (False, False))
    checks.check("SK one code past a bound is flagged",
                 kurtosis.window_test(n, sum1, sum2, shape, code + 1, 0xFFFF) == (True, False)
                 and kurtosis.window_test(n, sum1, sum2, shape, 0, code - 1) == (False, True))
    checks.check("a window of one sample or of zero power is never flagged",
                 kurtosis.window_test(1, 5, 25, shape, 0xFFFF, 0) == (False, False)
                 and kurtosis.window_test(9, 0, 0, shape, 0xFFFF, 0) == (False, False))


def test_zero_dm(checks):
    channels = 16
    rows = np.zeros((6, channels), dtype=np.int64)
    rows[0, :] = 5
    rows[1, 0] = 8
    rows[2, 0] = -8
    rows[3, 0] = 7
    rows[4, :] = 127
    rows[4, 0] = -128
    rows[5, :] = 90
    excise = np.array([False, False, False, False, False, True])
    out = search.zero_dm_int(rows, excise)
    checks.check("zero-DM removes a common level", not out[0].any())
    checks.check("a mean of +1/2 rounds away from zero", out[1, 0] == 7 and out[1, 1] == -1)
    checks.check("a mean of -1/2 rounds away from zero", out[2, 0] == -7 and out[2, 1] == 1)
    checks.check("a mean below 1/2 rounds to 0", out[3, 0] == 7 and out[3, 1] == 0)
    checks.check("the difference saturates to 8 bits", out[4, 0] == -128 and out[4, 1] == 16)
    checks.check("an excised sample stays 0", not out[5].any())


def test_engine_zeroing(checks, rng):
    cfg = search.SearchConfig(ndm=6, dm0=0, dm_step=1024, nsk=256)
    channels = 32
    table = search.unit_table(channels)
    out = rng.integers(-20, 21, size=(256 * 3 + 64, channels))
    flags = np.zeros((3, channels), dtype=bool)
    flags[1, 3] = flags[2, 7] = True
    mask = kurtosis.flagged_samples(flags, cfg.nsk, out.shape[0])
    delay = search.delays(cfg, table)
    series = search.dedisperse(out, delay, 1, sk_zero=mask)
    direct = np.zeros_like(series)
    for d in range(cfg.ndm):
        for t in range(256, 512):
            for c in range(channels):
                sample = t + int(delay[d, c])
                if sample < 768 and flags[sample // 256, c]:
                    continue
                direct[d, t - 256] += out[sample, c]
    checks.check("the engine reads every sample of a flagged window as 0", np.array_equal(series, direct))


def main():
    checks = Checks("kurtosis")
    rng = np.random.default_rng(41)
    print("[kurtosis] flags", flush=True)
    test_flags(checks, rng)
    print("[kurtosis] zero-DM", flush=True)
    test_zero_dm(checks)
    print("[kurtosis] engine zeroing", flush=True)
    test_engine_zeroing(checks, rng)
    return checks.finish()


if __name__ == "__main__":
    sys.exit(main())
