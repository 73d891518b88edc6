#!/usr/bin/env python3
"""Write cross-product cases for the full-Stokes detector arithmetic.

Run as ``gen.py OUTDIR SEED`` it writes OUTDIR/cross_cases.txt, the corner
cases followed by random cases drawn from SEED. Run as ``gen.py --corners``
it rewrites dv/tests/cases/cross_corner.txt, the corner cases alone. The
runner mode fails when the committed corner file differs from the model.

A case file has one case per line, 11 hexadecimal fields separated by one
space, each in two's complement at its width and zero-padded:

=====  ==========================  =====  ======
Field  Value                       Width  Digits
=====  ==========================  =====  ======
1-4    operands Xr, Xi, Yr, Yi     18     5
5-8    truncated products XrYr,    36     9
       XiYi, XrYi, XiYr
9-11   terms U, V, Q (power LSBs)  26     7
=====  ==========================  =====  ======

Lines that begin with ``#`` are comments and carry no case. Every expected
value comes from cor_model.stokes.
"""

import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from cor_model import stokes  # noqa: E402

CORNER_FILE = ROOT / "dv" / "tests" / "cases" / "cross_corner.txt"
CASES = "cross_cases.txt"
FIELDS = (("xr", 18), ("xi", 18), ("yr", 18), ("yi", 18),
          ("rr", 36), ("ii", 36), ("ri", 36), ("ir", 36),
          ("u", 26), ("v", 26), ("q", 26))
HEADER = "# Cross-product corner cases, written by dv/tests/cross/gen.py --corners from cor_model.stokes"
LOW = -(1 << 17)
HIGH = (1 << 17) - 1
RANDOM_CASES = 12000


def expected(xr, xi, yr, yi):
    """Model values of every field for operand arrays."""
    values = stokes.terms(xr, xi, yr, yi)
    values.update(xr=np.asarray(xr, dtype=np.int64), xi=np.asarray(xi, dtype=np.int64),
                  yr=np.asarray(yr, dtype=np.int64), yi=np.asarray(yi, dtype=np.int64))
    return values


def format_lines(operands):
    """Case lines for an (N, 4) operand array."""
    operands = np.asarray(operands, dtype=np.int64)
    values = expected(*operands.T)
    lines = []
    for index in range(operands.shape[0]):
        fields = []
        for name, width in FIELDS:
            digits = (width + 3) // 4
            fields.append(f"{int(values[name][index]) & ((1 << width) - 1):0{digits}x}")
        lines.append(" ".join(fields))
    return lines


def parse_line(line, count=len(FIELDS)):
    """Signed values of the first ``count`` fields of a case line, or None for a comment."""
    line = line.strip()
    if not line or line.startswith("#"):
        return None
    words = line.split()
    if len(words) != count:
        raise ValueError(f"expected {count} fields, got {len(words)}: {line}")
    return [int(stokes.signed(int(word, 16), width)) for word, (_, width) in zip(words, FIELDS)]


def error_patterns():
    """Low 7-bit operand pairs that reach the product's largest and smallest error."""
    table = stokes.product_error_table()
    high = np.argwhere(table == table.max())
    low = np.argwhere(table == table.min())
    return [tuple(int(v) for v in high[0]), tuple(int(v) for v in high[-1]),
            tuple(int(v) for v in low[0]), tuple(int(v) for v in low[-1])]


def find_ties(rng, count=4000, scale=1 << 9):
    """Small operands whose V or Q lands exactly half way, of either sign."""
    operands = rng.integers(-scale, scale, size=(count, 4))
    values = expected(*operands.T)
    found = []
    cross = values["ri"] - values["ir"]
    squares = values["ax"] - values["ay"]
    for tied, half in ((cross, 1 << 10), (squares, 1 << 11)):
        for sign in (1, -1):
            hits = np.flatnonzero((tied % (2 * half) == half) & (np.sign(tied) == sign))
            found += [tuple(int(v) for v in operands[index]) for index in hits[:2]]
    return found


def corner_operands():
    cases = [
        (0, 0, 0, 0),
        (1, 0, 1, 0),
        (-1, -1, -1, -1),
        (1, -1, -1, 1),
        # Product extremes
        (LOW, LOW, LOW, LOW),
        (LOW, HIGH, HIGH, LOW),
        (HIGH, HIGH, HIGH, HIGH),
        (LOW, 0, HIGH, 0),
        (0, LOW, 0, HIGH),
        (LOW, LOW, 0, 0),
        (0, 0, LOW, LOW),
        # U, V and Q at their ends
        (LOW, LOW, HIGH, HIGH),
        (HIGH, HIGH, LOW, LOW),
        (LOW, LOW, HIGH, LOW),
        (LOW, LOW, LOW, HIGH),
        (HIGH, LOW, LOW, LOW),
        (LOW, HIGH, LOW, LOW),
        (LOW + 1, LOW + 1, LOW + 1, LOW + 1),
    ]

    # Reach each product's error extremes with small, large and negative operands
    for a_low, b_low in error_patterns():
        for a_high, b_high in ((0, 0), (LOW, LOW), (LOW, 1 << 16), (-(1 << 7), 1 << 10)):
            a, b = a_high + a_low, b_high + b_low
            cases.append((a, a, b, b))
            cases.append((a, b, b, a))

    # Half-way values of V and Q
    cases += find_ties(np.random.default_rng(1))
    return np.array(cases, dtype=np.int64)


def random_operands(rng, count):
    full = rng.integers(LOW, HIGH + 1, size=(count // 3, 4))
    small = rng.integers(-(1 << 8), 1 << 8, size=(count // 3, 4))

    # Error extremes in the low bits under random high parts
    patterns = np.array(error_patterns(), dtype=np.int64)
    rest = count - 2 * (count // 3)
    chosen = patterns[rng.integers(0, len(patterns), size=(rest, 2))]
    high = rng.integers(-(1 << 10), 1 << 10, size=(rest, 4)) << 7
    low = np.stack([chosen[:, 0, 0], chosen[:, 1, 0], chosen[:, 0, 1], chosen[:, 1, 1]], axis=1)
    edge = high + low
    return np.concatenate([full, small, edge])


def write_corners(path=CORNER_FILE):
    lines = [HEADER] + format_lines(corner_operands())
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(lines) + "\n")
    print(f"gen: {len(lines) - 1} corner cases in {path.relative_to(ROOT)}")


def main():
    if sys.argv[1:] == ["--corners"]:
        write_corners()
        return 0
    if len(sys.argv) != 3:
        print("usage: gen.py OUTDIR SEED, or gen.py --corners")
        return 2
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])

    # Check that the committed corner file is the model's
    corners = format_lines(corner_operands())
    committed = [line for line in CORNER_FILE.read_text().splitlines() if not line.startswith("#")]
    if committed != corners:
        print(f"gen: {CORNER_FILE.relative_to(ROOT)} differs from the model, run gen.py --corners")
        return 1
    print(f"gen: {len(corners)} corner cases match {CORNER_FILE.relative_to(ROOT)}")

    # Add random cases
    rng = np.random.default_rng(seed)
    lines = corners + format_lines(random_operands(rng, RANDOM_CASES))
    outdir.mkdir(parents=True, exist_ok=True)
    (outdir / CASES).write_text("\n".join(lines) + "\n")
    print(f"gen: {len(lines)} cases in {CASES}, seed {seed}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
