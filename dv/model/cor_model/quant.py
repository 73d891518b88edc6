"""Borrow-save constant quantization."""

import math

# Thresholds on the remainder, in units of 2^t
WIDE_LIMIT = 13 / 8
LAST_LIMIT = 3 / 2


def _nearest_exponent(remainder, last_digit):
    # Pick the power of two for the next digit. Ties stay on the lower power,
    # so the remainder keeps its sign and positive digits are preferred.
    magnitude = abs(remainder)
    exponent = math.floor(math.log2(magnitude))
    if magnitude > WIDE_LIMIT * 2.0**exponent:
        exponent += 1
    elif last_digit and magnitude > LAST_LIMIT * 2.0**exponent:
        exponent += 1
    return exponent


def _prefer_positive(digits):
    # Rewrite +2^a -2^(a-2) as +2^(a-1) +2^(a-2), and +2^a -2^(a-1) as
    # +2^(a-1). Both keep the value and the width and drop a negative digit.
    changed = True
    while changed:
        changed = False
        for index in range(len(digits) - 1):
            (sign_hi, exp_hi), (sign_lo, exp_lo) = digits[index], digits[index + 1]
            if sign_hi > 0 and sign_lo < 0 and exp_lo == exp_hi - 2:
                digits[index] = (1, exp_hi - 1)
                digits[index + 1] = (1, exp_hi - 2)
                changed = True
                break
            if sign_hi > 0 and sign_lo < 0 and exp_lo == exp_hi - 1:
                digits[index:index + 2] = [(1, exp_hi - 1)]
                changed = True
                break
    return digits


def bs_quantize(value, ndigits, precision_bits):
    """Quantize a constant to a borrow-save number with few nonzero digits.

    The method is the coefficient quantization of the thesis chapter
    "Opérateurs matériels pour l'évaluation de fonctions multiples",
    section 1.5.1: each step adds the power of two nearest the remainder.
    While more than one digit is left, the exponent is raised only when the
    remainder exceeds 13/8 of the lower power (narrowest width), and on the
    last digit when it exceeds 3/2 of it (nearest value).

    Arguments:
        value: the real constant.
        ndigits: the largest number of nonzero digits, n_i.
        precision_bits: l, the stop precision. No digit below 2^-l is added.

    Returns:
        A list of (sign, exponent) pairs, sign +1 or -1, in decreasing
        exponent order, whose value sum(sign * 2^exponent) approximates
        ``value``. An empty list stands for zero.
    """
    digits = []
    remainder = float(value)
    while len(digits) < ndigits and remainder != 0.0:
        last_digit = len(digits) + 1 >= ndigits
        exponent = _nearest_exponent(remainder, last_digit)
        if exponent < -precision_bits:
            break
        sign = 1 if remainder > 0 else -1
        digits.append((sign, exponent))
        remainder -= sign * 2.0**exponent
    return _prefer_positive(digits)


def bs_value(digits):
    """Value of a list of (sign, exponent) digits."""
    return sum(sign * 2.0**exponent for sign, exponent in digits)


def bs_width(digits):
    """Distance between the highest and lowest nonzero digit positions."""
    if not digits:
        return 0
    exponents = [exponent for _, exponent in digits]
    return max(exponents) - min(exponents)


def bs_string(digits):
    """Borrow-save digit string, with 'T' for a negative digit, e.g. '11.01'."""
    if not digits:
        return "0"
    positions = {exponent: sign for sign, exponent in digits}
    high = max(max(positions), 0)
    low = min(min(positions), 0)
    text = ""
    for exponent in range(high, low - 1, -1):
        sign = positions.get(exponent, 0)
        text += {1: "1", -1: "T", 0: "0"}[sign]
        if exponent == 0 and low < 0:
            text += "."
    return text


def bs_scaled(digits, frac_bits):
    """Integer value of the digits in units of 2^-frac_bits."""
    total = 0
    for sign, exponent in digits:
        if exponent + frac_bits < 0:
            raise ValueError("digit below the fixed-point precision")
        total += sign * (1 << (exponent + frac_bits))
    return total
