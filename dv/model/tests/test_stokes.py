"""Full-Stokes cross-product and term tests."""

import math
import sys

import numpy as np
from common import Checks

from cor_model import channelizer, prototype, stokes

LOW = -(1 << 17)
HIGH = (1 << 17) - 1
NOISE_TERMS = 1 << 19


def full_array_product(a, b):
    # Sum the whole Baugh-Wooley array with Python integers
    a_bits = [(a >> i) & 1 for i in range(18)]
    b_bits = [(b >> j) & 1 for j in range(18)]
    total = (1 << 18) + (1 << 35)
    for i in range(18):
        for j in range(18):
            term = a_bits[i] & b_bits[j]
            if (i == 17) != (j == 17):
                term = 1 - term
            total += term << (i + j)
    total &= (1 << 36) - 1
    return total - (1 << 36) if total >= 1 << 35 else total


def reference_round(value, shift):
    # Round half away from zero with Python integers
    magnitude = (abs(value) + (1 << (shift - 1))) >> shift
    return magnitude if value >= 0 else -magnitude


def pattern_operands(rng, count):
    # Operands whose low bits reach the product's largest or smallest error
    table = stokes.product_error_table()
    pairs = np.concatenate([np.argwhere(table == table.max()), np.argwhere(table == table.min())])
    chosen = pairs[rng.integers(0, len(pairs), size=(count, 2))]
    high = rng.integers(-(1 << 10), 1 << 10, size=(count, 4)) << 7
    low = np.stack([chosen[:, 0, 0], chosen[:, 1, 0], chosen[:, 0, 1], chosen[:, 1, 1]], axis=1)
    operands = high + low

    # Pair a largest error with a smallest one for V's extremes
    high_pair, low_pair = pairs[0], pairs[-1]
    operands[0] = (high_pair[0], high_pair[0], high_pair[1], high_pair[1])
    operands[1] = (low_pair[0], low_pair[0], low_pair[1], low_pair[1])
    operands[2] = (high_pair[0], low_pair[0], low_pair[1], high_pair[1])
    operands[3] = (low_pair[0], high_pair[0], high_pair[1], low_pair[1])
    return operands


def check_budget(checks):
    lines = []
    ok = stokes.check_budget(report=lines.append)
    for line in lines:
        print(f"[stokes] {line}", flush=True)
    checks.check("kept columns 7 to 35 meet the quarter-LSB budget, columns 8 up do not", ok)

    # The product error is the stated function of the low 7 bits
    table = stokes.product_error_table()
    checks.check("product error spans -167 to 167 over all 2^14 low-bit pairs",
                 (int(table.min()), int(table.max())) == stokes.PRODUCT_ERROR)
    mean = float(table.mean())
    checks.check("product mean error over uniform low bits is -1/4", mean == -0.25, f"{mean}")


def check_array(checks, rng):
    # The full array without truncation is the exact product
    pairs = [(LOW, LOW), (LOW, HIGH), (HIGH, HIGH), (0, LOW), (-1, -1), (1, -1)]
    pairs += [tuple(int(v) for v in rng.integers(LOW, HIGH + 1, size=2)) for _ in range(300)]
    bad = [(a, b) for a, b in pairs if full_array_product(a & 0x3FFFF, b & 0x3FFFF) != a * b]
    checks.check("full Baugh-Wooley array gives the exact product", not bad, f"{bad[:3]}")

    # The truncated array equals the product plus the low-bit error, for any high bits
    low = np.arange(1 << 7, dtype=np.int64)
    a_low, b_low = (grid.ravel() for grid in np.meshgrid(low, low, indexing="ij"))
    worst = 0
    for _ in range(4):
        a = rng.integers(LOW >> 7, (HIGH >> 7) + 1, size=a_low.shape) * 128 + a_low
        b = rng.integers(LOW >> 7, (HIGH >> 7) + 1, size=b_low.shape) * 128 + b_low
        worst = max(worst, int(np.abs(stokes.truncated_product(a, b) - a * b - stokes.product_error(a, b)).max()))
    a = rng.integers(LOW, HIGH + 1, size=200000)
    b = rng.integers(LOW, HIGH + 1, size=200000)
    worst = max(worst, int(np.abs(stokes.truncated_product(a, b) - a * b - stokes.product_error(a, b)).max()))
    checks.check("truncated array equals a b + error(a mod 2^7, b mod 2^7)", worst == 0, f"worst {worst}")

    # The array is symmetric in its operands
    checks.check("truncated product is symmetric in a and b",
                 np.array_equal(stokes.truncated_product(a, b), stokes.truncated_product(b, a)))


def check_extremes(checks):
    product = stokes.truncated_product
    checks.check("(-2^17)(-2^17) gives 2^34 - 32", int(product(LOW, LOW)) == (1 << 34) - 32)
    checks.check("(-2^17)(2^17 - 1) gives -2^34 + 2^17 - 32",
                 int(product(LOW, HIGH)) == -(1 << 34) + (1 << 17) - 32)
    zero = product(0, np.array([0, 1, LOW, HIGH, -1, 12345]))
    checks.check("a zero operand gives -32 whatever the other", bool((zero == -32).all()), f"{zero}")

    # Bound the product's range: the next exact products lie too far in for the error to pass the ends
    top, bottom = (1 << 34) - 32, -(1 << 34) + (1 << 17) - 32
    checks.check("no other product reaches past 2^34 - 32", LOW * (LOW + 1) + 167 < top)
    checks.check("no other product reaches below -2^34 + 2^17 - 32", (LOW + 1) * HIGH - 167 > bottom)
    checks.check("largest truncated square is 2^34, at magnitude 2^17 only",
                 int(stokes.SQUARE_TABLE.max()) == 1 << 34
                 and int(np.argmax(stokes.SQUARE_TABLE)) == 1 << 17
                 and int(np.sort(stokes.SQUARE_TABLE)[-2]) < 1 << 34)

    # Term ranges follow from the product and square ranges, and are reached
    bounds = {
        "u": (reference_round(2 * bottom, 11), reference_round(2 * top, 11)),
        "v": (reference_round(bottom - top, 11), reference_round(top - bottom, 11)),
        "q": (reference_round(-(1 << 35), 12), reference_round(1 << 35, 12)),
    }
    stated = {"u": stokes.U_RANGE, "v": stokes.V_RANGE, "q": stokes.Q_RANGE}
    for name in ("u", "v", "q"):
        checks.check(f"{name.upper()} range from the product ranges is {stated[name]}", bounds[name] == stated[name],
                     f"{bounds[name]}")
    cases = np.array([(LOW, LOW, LOW, LOW), (LOW, LOW, HIGH, HIGH), (LOW, LOW, HIGH, LOW),
                      (HIGH, LOW, LOW, LOW), (LOW, LOW, 0, 0), (0, 0, LOW, LOW), (0, 0, 0, 0)])
    values = stokes.terms(*cases.T)
    full = 2 * (1 << 34)
    high_square = int(stokes.SQUARE_TABLE[HIGH])
    square_sums = [(full, full), (full, 2 * high_square), (full, (1 << 34) + high_square),
                   ((1 << 34) + high_square, full), (full, 0), (0, full), (0, 0)]
    want = {
        "i": [(ax + ay) >> 12 for ax, ay in square_sums],
        "u": [stokes.U_RANGE[1], stokes.U_RANGE[0], 64, 64, 0, 0, 0],
        "v": [0, 0, stokes.V_RANGE[1], stokes.V_RANGE[0], 0, 0, 0],
        "q": [reference_round(ax - ay, 12) for ax, ay in square_sums],
    }
    for name, expected in want.items():
        got = [int(v) for v in values[name]]
        checks.check(f"{name.upper()} at the corner operands", got == expected, f"{got}")


def check_rounding(checks, rng):
    values = np.concatenate([rng.integers(-(1 << 40), 1 << 40, size=2000),
                             np.arange(-5000, 5000), (np.arange(-40, 40) * 2048 + 1024)])
    for shift in (11, 12, 20):
        got = stokes.round_away(values, shift)
        want = np.array([reference_round(int(v), shift) for v in values])
        checks.check(f"round_away({shift}) rounds half away from zero", np.array_equal(got, want))

    # U never ties, V and Q do, and V and Q change sign when X and Y swap
    operands = rng.integers(-(1 << 9), 1 << 9, size=(200000, 4))
    values = stokes.terms(*operands.T)
    cross_u = values["rr"] + values["ii"]
    cross_v = values["ri"] - values["ir"]
    checks.check("U's product sum is 64 mod 128, so never half way", bool((cross_u % 128 == 64).all()))
    ties = cross_v[cross_v % 2048 == 1024]
    checks.check("V meets half-way sums of both signs", bool((ties > 0).any() and (ties < 0).any()),
                 f"{ties.size} ties")
    swapped = stokes.terms(operands[:, 2], operands[:, 3], operands[:, 0], operands[:, 1])
    checks.check("V with X and Y swapped is exactly -V", np.array_equal(swapped["v"], -values["v"]))
    checks.check("Q with X and Y swapped is exactly -Q", np.array_equal(swapped["q"], -values["q"]))
    checks.check("U with X and Y swapped is unchanged", np.array_equal(swapped["u"], values["u"]))


def check_accuracy(checks, rng):
    operands = np.concatenate([
        rng.integers(LOW, HIGH + 1, size=(100000, 4)),
        rng.integers(-(1 << 8), 1 << 8, size=(100000, 4)),
        pattern_operands(rng, 100000),
        np.array([(LOW, LOW, LOW, LOW), (LOW, HIGH, HIGH, LOW), (0, 0, 0, 0)]),
    ])
    xr, xi, yr, yi = operands.T
    values = stokes.terms(xr, xi, yr, yi)
    exact = stokes.stokes_double(xr, xi, yr, yi)

    # Errors before scaling, in product units, with Python-exact integers in int64
    before = {
        "u": 2 * (values["rr"] + values["ii"]) - 2 * (xr * yr + xi * yi),
        "v": 2 * (values["ri"] - values["ir"]) - 2 * (xr * yi - xi * yr),
        "q": (values["ax"] - values["ay"]) - (xr * xr + xi * xi - yr * yr - yi * yi),
    }
    stated = {"u": stokes.U_ERROR, "v": stokes.V_ERROR, "q": stokes.Q_ERROR}
    for name, error in before.items():
        low, high = int(error.min()), int(error.max())
        inside = stated[name][0] <= low and high <= stated[name][1] and max(-low, high) < stokes.TERM_BUDGET
        checks.check(f"{name.upper()} error before scaling {low} to {high} within {stated[name]}", inside)
    checks.check("U and V reach their stated error ends",
                 all((int(before[n].min()), int(before[n].max())) == stated[n] for n in ("u", "v")))

    # Scaled terms against double precision
    limits = {"u": (668 + 1920) / 4096, "v": (668 + 2048) / 4096, "q": (864 + 2048) / 4096}
    for name, limit in limits.items():
        error = values[name] - exact[name]
        worst = float(np.abs(error).max())
        rms = float(np.sqrt(np.mean(error[:100000] ** 2)))
        checks.check(f"{name.upper()} within {limit:.3f} LSB of double precision", worst <= limit,
                     f"worst {worst:.4f}, rms {rms:.4f} LSB on full-range operands")
    checks.check("I within one LSB of floor of the exact power",
                 bool((np.abs(values["i"] - np.floor(exact["i"])) <= 1).all()))


def check_tone(checks):
    # A tone whose y input lags x by a quarter period, through the channelizer
    M = 256
    channel = 16
    coef18, _ = prototype.design(M)
    config = channelizer.Channelizer(M, coef18, pfb_shift=8, fft_scale=0xFF << 6)
    n = np.arange(20 * M)
    lag = M // (4 * channel)
    for k, sign in ((channel, -1), (M - channel, 1)):
        x = np.rint(100 * np.exp(2j * np.pi * k * n / M))
        y = np.rint(100 * np.exp(2j * np.pi * k * (n - lag) / M))
        frames = config.run(x, y)
        chan = np.rint(frames[4].chan18_double)
        values = stokes.terms_of(chan)
        i, q, u, v = (int(values[name][k]) for name in ("i", "q", "u", "v"))
        label = "positive" if sign > 0 else "negative"
        checks.check(f"y lagging x by a quarter period in channel {k} gives {label} V equal to I",
                     sign * v == i and i > 1000 and abs(q) < i // 100 and abs(u) < i // 100,
                     f"I {i} Q {q} U {u} V {v}")

        # A linear tone, y equal to x, puts the power in U instead
        values = stokes.terms_of(np.rint(config.run(x, x)[4].chan18_double))
        i, u, v = (int(values[name][k]) for name in ("i", "u", "v"))
        checks.check(f"y equal to x in channel {k} gives U equal to I", u == i and abs(v) <= 1, f"I {i} U {u} V {v}")


def noise(rng, sigma, count):
    parts = np.clip(np.rint(rng.standard_normal((4, count)) * sigma), LOW, HIGH).astype(np.int64)
    return parts


def check_noise(checks, rng):
    for sigma in (64.0, 600.0):
        xr, xi, yr, yi = noise(rng, sigma, NOISE_TERMS)
        values = stokes.terms(xr, xi, yr, yi)
        floored = (values["rr"] + values["ii"]) >> stokes.CROSS_SHIFT
        for name in ("u", "v", "q"):
            term = values[name].astype(np.float64)
            mean = term.mean()
            error = term.std() / np.sqrt(term.size)
            checks.check(f"unpolarized noise at sigma {sigma:g}: mean {name.upper()} within 3 standard errors of 0",
                         abs(mean) < 3 * error, f"mean {mean:.5f}, standard error {error:.5f} LSB")

        # Scaling U by truncation instead would show, where the noise is small enough to see it
        if sigma < 100.0:
            mean = floored.astype(np.float64).mean()
            error = floored.std() / np.sqrt(floored.size)
            checks.check(f"truncated U scaling at sigma {sigma:g} would fail the same test", abs(mean) > 3 * error,
                         f"mean {mean:.4f}")

        # Sums of N_f N_t = 4,096 terms
        for name in ("u", "v"):
            sums = stokes.integrate(values[name].reshape(-1, 16 * 64), 16, 256)
            mean = sums.astype(np.float64).mean()
            error = sums.std() / np.sqrt(sums.size)
            checks.check(f"sigma {sigma:g}: mean of {sums.size} {name.upper()} sums over 4,096 terms near 0",
                         abs(mean) < 3 * error, f"mean {mean:.2f}, standard error {error:.2f}")


def gaussian_pmf(sigma):
    values = np.arange(-int(8 * sigma) - 2, int(8 * sigma) + 3)
    edges = np.array([0.5 * (1.0 + math.erf(edge / (sigma * math.sqrt(2.0)))) for edge in values + 0.5])
    weights = np.diff(np.concatenate([[0.0], edges]))
    return values, weights / weights.sum()


def grid_histogram(values, weights, step, offset):
    # Weights of values on the grid step m + offset, indexed by m from its lowest
    index = (values - offset) // step
    if ((values - offset) % step).any():
        raise ValueError("value off its grid")
    histogram = np.zeros(int(index.max() - index.min()) + 1)
    np.add.at(histogram, index - index.min(), weights)
    return histogram, int(index.min())


def check_bias(checks):
    # Exact mean term of rounded Gaussian noise, by convolving the term's distributions
    for sigma in (16.0, 64.0):
        values, weights = gaussian_pmf(sigma)
        a, b = values[:, None], values[None, :]
        pair_weights = (weights[:, None] * weights[None, :]).ravel()
        products = stokes.truncated_product(a, b).ravel()
        histogram, first = grid_histogram(products, pair_weights, 128, 96)
        both = np.convolve(histogram, histogram)
        sums = 128 * (np.arange(both.size) + 2 * first) + 192
        u_bias = float((both * stokes.round_away(sums, 11)).sum())
        both = np.convolve(histogram, histogram[::-1])
        sums = 128 * (np.arange(both.size) + first - (first + histogram.size - 1))
        v_bias = float((both * stokes.round_away(sums, 11)).sum())
        squares, square_first = grid_histogram(stokes.square(values), weights, 256, 0)
        power = np.convolve(squares, squares)
        both = np.convolve(power, power[::-1])
        sums = 256 * (np.arange(both.size) - (power.size - 1))
        q_bias = float((both * stokes.round_away(sums, 12)).sum())
        checks.check(f"exact mean U of noise at sigma {sigma:g} below 2^-10 LSB", abs(u_bias) < 2.0 ** -10,
                     f"{u_bias:.2e} LSB")
        checks.check(f"exact mean V and Q of noise at sigma {sigma:g} are 0", abs(v_bias) < 1e-12
                     and abs(q_bias) < 1e-12, f"V {v_bias:.1e}, Q {q_bias:.1e} LSB")


def check_integration(checks):
    # Full-scale polarized terms at N_f = 16, N_t = 256
    nf, nt = 16, 256
    corners = {
        "q": stokes.Q_RANGE,
        "u": stokes.U_RANGE,
        "v": stokes.V_RANGE,
    }
    for name, (low, high) in corners.items():
        for value in (low, high):
            frames = np.full((nt, 4 * nf), value, dtype=np.int64)
            sums = stokes.integrate(frames, nf, nt)
            exact = value * nf * nt
            checks.check(f"{name.upper()} sum of {nf} x {nt} terms of {value} is exact in 38 bits",
                         sums.shape == (1, 4) and bool((sums == exact).all())
                         and -(1 << 37) <= exact < 1 << 37, f"{int(sums[0, 0])}")
            out, saturated = stokes.scale_output(sums, 31)
            checks.check(f"{name.upper()} sum {exact} at shift 31 gives {reference_round(exact, 31)} unsaturated",
                         bool((out == reference_round(exact, 31)).all() and not saturated.any()))
            out, saturated = stokes.scale_output(sums, 12)
            clamp = 32767 if value > 0 else -32768
            checks.check(f"{name.upper()} sum {exact} at shift 12 saturates to {clamp}",
                         bool((out == clamp).all() and saturated.all()))

    # Mixed signs in any order give the same sum
    rng = np.random.default_rng(5)
    frames = rng.choice([stokes.U_RANGE[0], stokes.U_RANGE[1], -7, 3], size=(nt, 4 * nf))
    shuffled = frames[rng.permutation(nt)]
    exact = [sum(int(v) for v in frames[:, c * nf:(c + 1) * nf].ravel()) for c in range(4)]
    checks.check("a sum of mixed-sign terms is exact in any order",
                 stokes.integrate(frames, nf, nt).ravel().tolist() == exact
                 and stokes.integrate(shuffled, nf, nt).ravel().tolist() == exact)

    # I clamps at 2^32 - 1 and counts as saturated there
    frames = np.full((nt, nf), 1 << 24, dtype=np.int64)
    sums = stokes.integrate(frames, nf, nt, signed_sum=False)
    out, saturated = stokes.scale_output(sums, 31, signed_sum=False)
    checks.check("an I sum held at 2^32 - 1 counts as saturated", int(sums[0, 0]) == (1 << 32) - 1
                 and int(out[0, 0]) == 2 and bool(saturated.all()))
    sums = np.array([[(1 << 32) - 2, 65535 << 4, (65535 << 4) + 8, 0]])
    out, saturated = stokes.scale_output(sums, 4, signed_sum=False)
    checks.check("I below its clamp rounds half up and saturates only past 2^16 - 1",
                 out.ravel().tolist() == [65535, 65535, 65535, 0]
                 and saturated.ravel().tolist() == [True, False, True, False], f"{out} {saturated}")


def main():
    checks = Checks("stokes")
    rng = np.random.default_rng(23)
    check_budget(checks)
    check_array(checks, rng)
    check_extremes(checks)
    check_rounding(checks, rng)
    check_accuracy(checks, rng)
    check_tone(checks)
    check_noise(checks, rng)
    check_bias(checks)
    check_integration(checks)
    return checks.finish()


if __name__ == "__main__":
    sys.exit(main())
