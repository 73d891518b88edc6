#!/usr/bin/env python3
"""Generate the FFT constant package: twiddle tables, borrow-save digit sets
and the kept-column count of the truncated twiddle multipliers."""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

PACKAGE = "cor_fft_const_pkg"
TWIDDLE_W = 19
TWIDDLE_FRAC = 17
DATA_W = 18
CONST_FRAC = 20
CONST_MAX_DIGITS = 8
BIG_CIRCLE = 4096
R3_CIRCLE = 3072

# Error budget of one twiddle multiplier, in output LSBs: rms error at most
# 1.5 times that of ideal rounding, and a mean below 1/32 LSB
MUL_RMS_BUDGET = math.sqrt(1.5 / 12.0)
MUL_MEAN_BUDGET = 1.0 / 32.0
MUL_TRIALS = 40000


# Quantize to borrow-save digits, as in the thesis chapter "Opérateurs
# matériels pour l'évaluation de fonctions multiples", section 1.5.1
def next_exponent(remainder, digits_used, max_digits):
    magnitude = abs(remainder)
    exponent = math.floor(math.log2(magnitude))
    if magnitude > 13 / 8 * 2.0**exponent:
        exponent += 1
    elif digits_used + 1 >= max_digits and magnitude > 3 / 2 * 2.0**exponent:
        exponent += 1
    return exponent


def quantize(value, max_digits, precision):
    digits = []
    remainder = value
    while len(digits) < max_digits and remainder != 0.0:
        exponent = next_exponent(remainder, len(digits), max_digits)
        if exponent < -precision:
            break
        sign = 1 if remainder > 0 else -1
        digits.append((sign, exponent))
        remainder -= sign * 2.0**exponent
    return prefer_positive(digits)


# Rewrite a digit set with fewer negative digits at the same value, digit
# count and width, because a subtraction costs more than an addition
def prefer_positive(digits):
    if not digits:
        return digits
    low = min(exponent for _, exponent in digits)
    high = max(exponent for _, exponent in digits)
    target = sum(sign << (exponent - low) for sign, exponent in digits)
    width = high - low + 1
    best = {(0, 0): (0, [])}
    for position in range(width):
        following = {}
        for (carry, count), (negatives, chosen) in best.items():
            for digit in (0, 1, -1):
                total = carry + digit
                bit = (target >> position) & 1
                if (total - bit) % 2:
                    continue
                new_count = count + (digit != 0)
                if new_count > len(digits):
                    continue
                key = ((total - bit) // 2, new_count)
                entry = (negatives + (digit < 0), chosen + ([(digit, position + low)] if digit else []))
                if key not in following or entry[0] < following[key][0]:
                    following[key] = entry
        best = following
    remaining = target >> width
    candidates = [entry for (carry, _), entry in best.items() if carry == remaining]
    negatives, chosen = min(candidates, key=lambda entry: entry[0])
    original_negatives = sum(1 for sign, _ in digits if sign < 0)
    if negatives < original_negatives:
        return sorted(chosen, key=lambda digit: -digit[1])
    return digits


def digits_value(digits):
    return sum(sign * 2.0**exponent for sign, exponent in digits)


def check_worked_example():
    expected = {
        1: [(1, 0)],
        2: [(1, 0), (1, -9)],
        3: [(1, 0), (1, -9), (-1, -12)],
    }
    for count, digits in expected.items():
        got = quantize(1.0017332478, count, 24)
        if got != digits:
            sys.exit(f"quantizer gives {got} for 1.0017332478 with {count} digits, expected {digits}")
    if quantize(3.25, 3, 24) != [(1, 1), (1, 0), (1, -2)]:
        sys.exit("quantizer does not give the narrowest digit set for 3.25")
    if quantize(1.375, 3, 24) != [(1, 0), (1, -2), (1, -3)]:
        sys.exit("quantizer does not prefer positive digits for 1.375")


# Pick the fewest digits that meet the constant's precision
def constant_digits(value):
    for count in range(1, CONST_MAX_DIGITS + 1):
        digits = quantize(value, count, CONST_FRAC)
        if abs(digits_value(digits) - value) < 2.0**-CONST_FRAC:
            return digits
    return quantize(value, CONST_MAX_DIGITS, CONST_FRAC)


# Model the Baugh-Wooley array with variable-correction truncation
def truncated_product(a, b, drop):
    width = DATA_W + TWIDDLE_W
    total = np.zeros_like(a, dtype=np.int64)
    abits = [(a >> i) & 1 for i in range(DATA_W)]
    bbits = [(b >> j) & 1 for j in range(TWIDDLE_W)]
    for i in range(DATA_W):
        for j in range(TWIDDLE_W):
            bit = abits[i] & bbits[j]
            if (i == DATA_W - 1) != (j == TWIDDLE_W - 1):
                bit = 1 - bit
            column = i + j
            if column >= drop:
                total += bit << column
            elif column == drop - 1:
                total += bit << drop
    total += (1 << (DATA_W - 1)) + (1 << (TWIDDLE_W - 1)) + (1 << (width - 1))
    total &= (1 << width) - 1
    return total


def complex_error(drop, rng):
    limit = 1 << (DATA_W - 1)
    data = rng.integers(-limit, limit, size=(2, MUL_TRIALS))
    angle = rng.uniform(0, 2 * math.pi, MUL_TRIALS)
    cos = np.round(np.cos(angle) * 2**TWIDDLE_FRAC).astype(np.int64)
    sin = np.round(-np.sin(angle) * 2**TWIDDLE_FRAC).astype(np.int64)
    width = DATA_W + TWIDDLE_W
    mask = (1 << width) - 1

    def product(x, y):
        return truncated_product(x & ((1 << DATA_W) - 1), y & ((1 << TWIDDLE_W) - 1), drop)

    real = (product(data[0], cos) - product(data[1], sin) + (1 << (TWIDDLE_FRAC - 1))) & mask
    imag = (product(data[0], sin) + product(data[1], cos) + (1 << (TWIDDLE_FRAC - 1))) & mask
    result = []
    for value in (real, imag):
        value = np.where(value >= 1 << (width - 1), value - (1 << width), value)
        result.append(value >> TWIDDLE_FRAC)
    exact_real = (data[0] * cos - data[1] * sin) / 2.0**TWIDDLE_FRAC
    exact_imag = (data[0] * sin + data[1] * cos) / 2.0**TWIDDLE_FRAC
    error = np.concatenate([result[0] - exact_real, result[1] - exact_imag])
    return math.sqrt(np.mean(error**2)), np.mean(error)


def choose_drop():
    rng = np.random.default_rng(1)
    chosen = None
    for drop in range(1, TWIDDLE_FRAC):
        rms, mean = complex_error(drop, rng)
        if rms <= MUL_RMS_BUDGET and abs(mean) <= MUL_MEAN_BUDGET:
            chosen = (drop, rms, mean)
        else:
            break
    if chosen is None:
        sys.exit("no truncation meets the multiplier error budget")
    return chosen


def octant_table(circle):
    entries = []
    for index in range(circle // 8 + 1):
        angle = 2 * math.pi * index / circle
        entries.append((round(math.cos(angle) * 2**TWIDDLE_FRAC), round(math.sin(angle) * 2**TWIDDLE_FRAC)))
    return entries


def table_function(name, circle, entries):
    index_w = (circle // 8).bit_length()
    table = name.upper()
    lines = [
        f"  // cos and sin of 2 pi i / {circle} for the first octant, {{cos, sin}}",
        f"  localparam logic [2*TW_MAG_W-1:0] {table}[{len(entries)}] = '{{",
    ]
    for index, (cos, sin) in enumerate(entries):
        separator = "," if index < len(entries) - 1 else ""
        lines.append(f"      {{TW_MAG_W'({cos}), TW_MAG_W'({sin})}}{separator}")
    lines += [
        "  };",
        "",
        f"  function automatic logic [2*TW_MAG_W-1:0] {name}(input logic [{index_w - 1}:0] index);",
        f"    return (index <= {index_w}'d{len(entries) - 1}) ? {table}[index] : '0;",
        "  endfunction",
        "",
    ]
    return lines, index_w


def digit_lines(name, digits):
    shifts = ", ".join(str(CONST_FRAC + exponent) for _, exponent in digits)
    negs = ", ".join("1'b1" if sign < 0 else "1'b0" for sign, _ in digits)
    return [
        f"  localparam int {name}_DIGITS = {len(digits)};",
        f"  localparam int {name}_SHIFT[{name}_DIGITS] = '{{{shifts}}};",
        f"  localparam bit {name}_NEG[{name}_DIGITS] = '{{{negs}}};",
        "",
    ]


def render():
    check_worked_example()
    sqrt3_half = constant_digits(math.sqrt(3) / 2)
    sqrt_half = constant_digits(math.sqrt(0.5))
    drop, rms, mean = choose_drop()
    big_lines, big_w = table_function("tw_big_octant", BIG_CIRCLE, octant_table(BIG_CIRCLE))
    r3_lines, r3_w = table_function("tw_r3_octant", R3_CIRCLE, octant_table(R3_CIRCLE))

    def describe(digits):
        return " ".join(("+" if sign > 0 else "-") + f"2^{exponent}" for sign, exponent in digits)

    lines = [
        "// FFT constants, generated by rtl/gen/cor_fft_gen.py, do not edit",
        "",
        f"package {PACKAGE};",
        "",
        "  // Twiddle format",
        f"  localparam int TW_W = {TWIDDLE_W};",
        f"  localparam int TW_FRAC = {TWIDDLE_FRAC};",
        f"  localparam int TW_MAG_W = {TWIDDLE_FRAC + 1};",
        f"  localparam int TW_BIG_CIRCLE = {BIG_CIRCLE};",
        f"  localparam int TW_R3_CIRCLE = {R3_CIRCLE};",
        f"  localparam int TW_BIG_INDEX_W = {big_w};",
        f"  localparam int TW_R3_INDEX_W = {r3_w};",
        "",
        f"  // Truncated multiplier: {DATA_W + TWIDDLE_W - drop} of {DATA_W + TWIDDLE_W} columns kept,"
        f" rms error {rms:.3f} LSB, mean {mean:+.4f} LSB",
        f"  localparam int MUL_DROP_COLS = {drop};",
        "",
        f"  // Borrow-save constants, digit shifts in units of 2^-{CONST_FRAC}",
        f"  localparam int CONST_FRAC = {CONST_FRAC};",
        f"  // sqrt(3)/2 = {describe(sqrt3_half)}",
    ]
    lines += digit_lines("SQRT3_HALF", sqrt3_half)
    lines.append(f"  // sqrt(1/2) = {describe(sqrt_half)}")
    lines += digit_lines("SQRT_HALF", sqrt_half)
    lines += big_lines + r3_lines
    lines.append("endpackage")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="rtl/cor_fft_const_pkg.sv")
    parser.add_argument("--check", action="store_true", help="fail if the package differs from what would be written")
    args = parser.parse_args()
    text = render()
    path = Path(args.out)
    if args.check:
        if not path.exists() or path.read_text() != text:
            sys.exit(f"{path} is out of date")
        print(f"{path} is up to date")
        return
    path.write_text(text)
    print(f"wrote {path}")


if __name__ == "__main__":
    main()
