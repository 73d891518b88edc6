"""Full-Stokes detector arithmetic."""

import numpy as np

OPERAND_W = 18
PRODUCT_W = 36
POWER_SHIFT = 12

# Cross products: kept columns 7 to 35, column 6 counted twice, and a
# correction constant of -2^5 that centres the error of the kept array
KEEP_COLUMN = 7
DOUBLED_COLUMN = KEEP_COLUMN - 1
CORRECTION = -32
LOW_BITS = KEEP_COLUMN
PRODUCT_ERROR = (-167, 167)

# Squarers of the I path: kept columns 8 to 35, column 7 counted twice
SQUARE_KEEP_COLUMN = 8
SQUARE_ERROR = (-233, 199)

# Term scaling: U and V from (sum of two products) / 2^11, Q from
# (difference of two square sums) / 2^12
CROSS_SHIFT = POWER_SHIFT - 1
Q_SHIFT = POWER_SHIFT

# Term errors against the exact value before scaling, in product units
U_ERROR = (4 * PRODUCT_ERROR[0], 4 * PRODUCT_ERROR[1])
V_ERROR = (2 * (PRODUCT_ERROR[0] - PRODUCT_ERROR[1]), 2 * (PRODUCT_ERROR[1] - PRODUCT_ERROR[0]))
Q_ERROR = (2 * (SQUARE_ERROR[0] - SQUARE_ERROR[1]), 2 * (SQUARE_ERROR[1] - SQUARE_ERROR[0]))
TERM_BUDGET = 1 << (POWER_SHIFT - 2)

# Term ranges in power LSBs
I_RANGE = (0, 1 << 24)
Q_RANGE = (-(1 << 23), 1 << 23)
U_RANGE = (-(1 << 24) + 128, 1 << 24)
V_RANGE = (-(1 << 24) + 64, (1 << 24) - 64)

# Integration and output
SUM_W = 38
I_SUM_CLAMP = (1 << 32) - 1
OUT_W = 16
MAX_TERMS = 16 * 256


def signed(values, width):
    """Read unsigned ``width``-bit fields as two's complement."""
    values = np.asarray(values, dtype=np.int64) & ((1 << width) - 1)
    return np.where(values >= 1 << (width - 1), values - (1 << width), values)


def _bit(values, index):
    return (values >> index) & 1


def truncated_product(a, b):
    """Bit-exact VCT-truncated signed 18 x 18 product.

    The array is the Baugh-Wooley form: a_i b_j at column i + j for i, j < 17,
    the complemented a_17 b_j and a_i b_17 at columns 17 + j and 17 + i,
    a_17 b_17 at column 34, and the constant 2^18 + 2^35. Columns 7 to 35 are
    kept, column 6 counts twice (its bits enter at weight 2^7), columns 0 to 5
    are dropped, and -32 is added. The result is read as a 36-bit two's
    complement value, which it never overflows.
    """
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    a_bits = [_bit(a, i) for i in range(OPERAND_W)]
    b_bits = [_bit(b, j) for j in range(OPERAND_W)]
    top = OPERAND_W - 1
    total = np.zeros(np.broadcast(a, b).shape, dtype=np.int64)

    # Sum the kept partial products
    for i in range(OPERAND_W):
        for j in range(OPERAND_W):
            column = i + j
            if column < DOUBLED_COLUMN:
                continue
            term = a_bits[i] & b_bits[j]
            if (i == top) != (j == top):
                term = 1 - term
            weight = KEEP_COLUMN if column == DOUBLED_COLUMN else column
            total += term << weight

    # Add the array constants and the correction, then wrap to 36 bits
    total += (1 << (OPERAND_W)) + (1 << (PRODUCT_W - 1)) + CORRECTION
    return signed(total, PRODUCT_W)


def product_error(a, b):
    """Truncated product less the exact product, from the low 7 bits of each operand."""
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    error = np.full(np.broadcast(a, b).shape, CORRECTION, dtype=np.int64)
    for i in range(LOW_BITS):
        for j in range(LOW_BITS - i):
            term = _bit(a, i) & _bit(b, j)
            if i + j == DOUBLED_COLUMN:
                error += term << DOUBLED_COLUMN
            else:
                error -= term << (i + j)
    return error


def product_error_table():
    """Error of every pair of low operand bits, indexed [a mod 2^7, b mod 2^7]."""
    low = np.arange(1 << LOW_BITS, dtype=np.int64)
    return product_error(low[:, None], low[None, :])


def truncated_square(magnitude):
    """Truncated square of an 18-bit magnitude (0 to 2^17), in product units.

    The folded square array has a_i at column 2i and a_i a_j (i < j) at
    column i + j + 1. Columns 8 to 35 are kept and column 7 counts twice.
    """
    magnitude = np.asarray(magnitude, dtype=np.int64)
    bits = [_bit(magnitude, i) for i in range(OPERAND_W)]
    total = np.zeros_like(magnitude)
    for i in range(OPERAND_W):
        for j in range(i, OPERAND_W):
            column = 2 * i if i == j else i + j + 1
            if column < SQUARE_KEEP_COLUMN - 1:
                continue
            weight = max(column, SQUARE_KEEP_COLUMN)
            total += (bits[i] & bits[j]) << weight
    return total


SQUARE_TABLE = truncated_square(np.arange(0, (1 << (OPERAND_W - 1)) + 1, dtype=np.int64))


def square(value):
    """Truncated square of a signed 18-bit value, through its magnitude."""
    return SQUARE_TABLE[np.abs(np.asarray(value, dtype=np.int64))]


def round_away(value, shift):
    """Divide by 2^shift and round to nearest, ties away from zero.

    Equal to floor((value + 2^(shift-1) - [value < 0]) / 2^shift), the form
    that a carry-in implements.
    """
    value = np.asarray(value, dtype=np.int64)
    if shift <= 0:
        return value.copy()
    half = np.int64(1) << np.int64(shift - 1)
    return (value + half - (value < 0)) >> np.int64(shift)


def cross_products(xr, xi, yr, yi):
    """The four truncated products (XrYr, XiYi, XrYi, XiYr)."""
    return (truncated_product(xr, yr), truncated_product(xi, yi),
            truncated_product(xr, yi), truncated_product(xi, yr))


def terms(xr, xi, yr, yi):
    """Bit-exact channel-frame terms of 18-bit X and Y.

    Returns a dict of int64 arrays: the four products, the square sums
    ax = |X|^2 and ay = |Y|^2 of the truncated squarers (product units), and
    the power-LSB terms i (the detector's power P), q, u and v.
    """
    for part in (xr, xi, yr, yi):
        part = np.asarray(part)
        if part.size and (part.min() < -(1 << (OPERAND_W - 1)) or part.max() >= 1 << (OPERAND_W - 1)):
            raise ValueError("operand outside 18 bits")
    rr, ii, ri, ir = cross_products(xr, xi, yr, yi)
    ax = square(xr) + square(xi)
    ay = square(yr) + square(yi)
    return {
        "rr": rr,
        "ii": ii,
        "ri": ri,
        "ir": ir,
        "ax": ax,
        "ay": ay,
        "i": (ax + ay) >> POWER_SHIFT,
        "q": round_away(ax - ay, Q_SHIFT),
        "u": round_away(rr + ii, CROSS_SHIFT),
        "v": round_away(ri - ir, CROSS_SHIFT),
    }


def terms_of(chan):
    """terms() of integer-valued complex channel values (..., 2, M), X row 0 and Y row 1."""
    chan = np.asarray(chan)
    real = np.rint(chan.real).astype(np.int64)
    imag = np.rint(chan.imag).astype(np.int64)
    return terms(real[..., 0, :], imag[..., 0, :], real[..., 1, :], imag[..., 1, :])


def stokes_double(xr, xi, yr, yi):
    """Exact I, Q, U and V in power LSBs (2^12 product units), in double precision."""
    xr, xi, yr, yi = (np.asarray(part, dtype=np.float64) for part in (xr, xi, yr, yi))
    scale = 2.0 ** -POWER_SHIFT
    px = xr * xr + xi * xi
    py = yr * yr + yi * yi
    return {
        "i": (px + py) * scale,
        "q": (px - py) * scale,
        "u": 2.0 * (xr * yr + xi * yi) * scale,
        "v": 2.0 * (xr * yi - xi * yr) * scale,
    }


def stokes_of(chan):
    """stokes_double() of complex channel values (..., 2, M)."""
    chan = np.asarray(chan, dtype=np.complex128)
    return stokes_double(chan.real[..., 0, :], chan.imag[..., 0, :],
                         chan.real[..., 1, :], chan.imag[..., 1, :])


def integrate(values, nf, nt, signed_sum=True):
    """Sum channel-frame terms over N_f channels and N_t frames.

    Arguments:
        values: int64 terms (frames, M), frame index first.
        nf, nt: channel and frame counts of a sum.
        signed_sum: True for Q, U and V (exact 38-bit signed sums), False
            for I (32-bit unsigned, held at 2^32 - 1).

    Returns:
        (samples, M / N_f) sums over whole samples. Frames past the last
        whole sample are ignored.
    """
    values = np.asarray(values, dtype=np.int64)
    frames, channels = values.shape
    if channels % nf or nf * nt > MAX_TERMS:
        raise ValueError(f"N_f {nf} and N_t {nt} do not fit {channels} channels")
    samples = frames // nt
    blocks = values[:samples * nt].reshape(samples, nt, channels // nf, nf)
    sums = blocks.sum(axis=(1, 3))
    if signed_sum:
        limit = 1 << (SUM_W - 1)
        if sums.size and (sums.min() < -limit or sums.max() >= limit):
            raise OverflowError("a Stokes sum left 38 bits")
        return sums
    return np.minimum(sums, I_SUM_CLAMP)


def scale_output(sums, shift, signed_sum=True):
    """Shift sums to 16-bit outputs with rounding and saturation.

    Q, U and V are divided by 2^shift and rounded to nearest with ties away
    from zero, then clamped to [-2^15, 2^15 - 1]. I is rounded half up and
    clamped to [0, 2^16 - 1], and an I sum held at 2^32 - 1 counts as
    saturated as well.

    Returns:
        (values, saturated) arrays.
    """
    sums = np.asarray(sums, dtype=np.int64)
    if not 0 <= shift <= 31:
        raise ValueError(f"Stokes shift {shift} outside 0 to 31")
    rounded = round_away(sums, shift)
    if signed_sum:
        low, high = -(1 << (OUT_W - 1)), (1 << (OUT_W - 1)) - 1
        saturated = (rounded < low) | (rounded > high)
    else:
        low, high = 0, (1 << OUT_W) - 1
        saturated = (rounded > high) | (sums >= I_SUM_CLAMP)
    return np.clip(rounded, low, high), saturated


def term_error_ranges():
    """Worst-case errors of the products and terms before scaling, in product units.

    The low 7 columns of the Baugh-Wooley array hold only a_i b_j with i and
    j below 7, so a product's error depends on a mod 2^7 and b mod 2^7 alone,
    and the table of all 2^14 pairs gives its exact range over every operand.
    The two products of a term share no operand, so a term's extremes are
    the sums of the products' extremes. Q takes its range from the squarers'
    table over every magnitude in the same way.
    """
    table = product_error_table()
    low, high = int(table.min()), int(table.max())
    square_error = SQUARE_TABLE - np.arange(SQUARE_TABLE.shape[0], dtype=np.int64) ** 2
    square_low, square_high = int(square_error.min()), int(square_error.max())
    return {
        "product": (low, high),
        "square": (square_low, square_high),
        "u": (4 * low, 4 * high),
        "v": (2 * (low - high), 2 * (high - low)),
        "q": (2 * (square_low - square_high), 2 * (square_high - square_low)),
    }


def check_budget(report=print):
    """Reproduce the kept-column choice against the budget of a quarter LSB.

    Returns True when the product and square errors match the stated ranges,
    every term's error stays below 2^10 product units, and keeping one column
    fewer (columns 8 and up, column 7 twice) would break the V budget with
    any correction constant.
    """
    ranges = term_error_ranges()
    for name in ("product", "square", "u", "v", "q"):
        low, high = ranges[name]
        report(f"budget: {name} error {low} to {high} product units")
    ok = ranges["product"] == PRODUCT_ERROR and ranges["square"] == SQUARE_ERROR
    ok &= (ranges["u"], ranges["v"], ranges["q"]) == (U_ERROR, V_ERROR, Q_ERROR)
    worst = max(max(-low, high) for low, high in (ranges["u"], ranges["v"], ranges["q"]))
    report(f"budget: worst term error {worst} of {TERM_BUDGET} product units")
    ok &= worst < TERM_BUDGET

    # One kept column fewer: V's error spans twice the product's, whatever the constant
    low_bits = np.arange(1 << (LOW_BITS + 1), dtype=np.int64)
    a, b = low_bits[:, None], low_bits[None, :]
    coarse = np.zeros((a.shape[0], b.shape[1]), dtype=np.int64)
    for i in range(LOW_BITS + 1):
        for j in range(LOW_BITS + 1 - i):
            term = _bit(a, i) & _bit(b, j)
            coarse += (term << (i + j)) if i + j == LOW_BITS else -(term << (i + j))
    span = int(coarse.max() - coarse.min())
    report(f"budget: with columns 8 and up the product error spans {span}, V's {2 * span}")
    ok &= 2 * span >= TERM_BUDGET
    return bool(ok)
