"""Borrow-save quantization tests."""

import math
import random
import sys

from common import Checks

from cor_model import quant


def main():
    checks = Checks("quant")

    # Reproduce the worked example of the thesis chapter
    expected = {
        1: [(1, 0)],
        2: [(1, 0), (1, -9)],
        3: [(1, 0), (1, -9), (-1, -12)],
    }
    for ndigits, digits in expected.items():
        got = quant.bs_quantize(1.0017332478, ndigits, 16)
        checks.check(f"1.0017332478 with n={ndigits}", got == digits, f"{got}")
    got = quant.bs_quantize(1.0017332478, 3, 16)
    checks.check(
        "1.0017332478 n=3 error", abs(1.0017332478 - quant.bs_value(got) - 0.0000242634) < 1e-9
    )

    # Check the width and sign preferences
    got = quant.bs_quantize(3.25, 3, 12)
    checks.check("3.25 n=3 gives (11.01)bs", quant.bs_string(got) == "11.01", quant.bs_string(got))
    got = quant.bs_quantize(3.25, 1, 12)
    checks.check("3.25 n=1 gives (100)bs", quant.bs_string(got) == "100", quant.bs_string(got))
    got = quant.bs_quantize(1.375, 3, 12)
    checks.check("1.375 n=3 gives (1.011)bs", quant.bs_string(got) == "1.011", quant.bs_string(got))
    got = quant.bs_quantize(-0.1522095004, 3, 12)
    checks.check("p3 n=3 gives -2^-3 -2^-5 +2^-8", got == [(-1, -3), (-1, -5), (1, -8)], f"{got}")

    # Check the stop precision
    got = quant.bs_quantize(1.0 + 2.0**-20, 3, 12)
    checks.check("digits below 2^-l are not added", got == [(1, 0)], f"{got}")
    checks.check("zero quantizes to no digits", quant.bs_quantize(0.0, 3, 12) == [])

    # Sweep random constants for the algorithm's invariants
    rng = random.Random(7)
    bad = []
    for _ in range(3000):
        value = rng.uniform(-4.0, 4.0)
        ndigits = rng.randint(1, 5)
        precision = rng.randint(6, 20)
        digits = quant.bs_quantize(value, ndigits, precision)
        exponents = [exponent for _, exponent in digits]
        if len(digits) > ndigits or exponents != sorted(exponents, reverse=True):
            bad.append((value, ndigits, digits))
            continue
        if len(set(exponents)) != len(exponents) or any(e < -precision for e in exponents):
            bad.append((value, ndigits, digits))
            continue
        for (sign_hi, exp_hi), (sign_lo, exp_lo) in zip(digits, digits[1:]):
            if sign_hi > 0 > sign_lo and exp_hi - exp_lo <= 2:
                bad.append((value, ndigits, digits))
    checks.check("random sweep keeps the digit invariants", not bad, f"{bad[:3]}")

    # Compare one digit with the nearest power of two
    nearest_bad = []
    for _ in range(2000):
        value = rng.uniform(0.01, 8.0)
        digits = quant.bs_quantize(value, 1, 30)
        best = min(range(-10, 5), key=lambda e: (abs(value - 2.0**e), e))
        if digits != [(1, best)]:
            nearest_bad.append((value, digits, best))
    checks.check("one digit is the nearest power of two", not nearest_bad, f"{nearest_bad[:3]}")

    # Bound the error with unlimited digits
    bound_bad = []
    for _ in range(2000):
        value = rng.uniform(-2.0, 2.0)
        digits = quant.bs_quantize(value, 30, 14)
        if abs(value - quant.bs_value(digits)) > 2.0**-14:
            bound_bad.append((value, digits))
    checks.check("unlimited digits stay within 2^-l", not bound_bad, f"{bound_bad[:2]}")

    # Scale constants to integers for the RTL tables
    digits = quant.bs_quantize(math.sqrt(3) / 2, 4, 16)
    checks.check(
        "scaled digits match the value",
        quant.bs_scaled(digits, 16) == round(quant.bs_value(digits) * 2**16),
    )
    return checks.finish()


if __name__ == "__main__":
    sys.exit(main())
