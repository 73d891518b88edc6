#!/usr/bin/env python3
"""Compare the cross-product testbench's output with the model.

The testbench writes OUTDIR/cross_out.txt with one line per case of
OUTDIR/cross_cases.txt, in the same order and in the case format of gen.py:
the four operands, then the unit's four products, U and V, and Q when the
unit forms it (10 or 11 fields, the same on every line). Every value is
checked against cor_model.stokes computed from the operands.
"""

import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen  # noqa: E402
from cor_model import stokes  # noqa: E402

OUTPUT = "cross_out.txt"
SHOWN = 10


def read_rows(path, widths):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        try:
            row = gen.parse_line(line, widths)
        except ValueError as error:
            raise ValueError(f"{path.name}:{number}: {error}") from None
        if row is not None:
            rows.append(row)
    return np.array(rows, dtype=np.int64).reshape(-1, widths)


def main():
    outdir = Path(sys.argv[1])
    cases = read_rows(outdir / gen.CASES, len(gen.FIELDS))
    print(f"check: {len(cases)} cases in {gen.CASES}")
    out_path = outdir / OUTPUT
    if not out_path.is_file():
        print(f"check: no {OUTPUT}")
        return 1
    first = next((line for line in out_path.read_text().splitlines() if line.strip() and not line.startswith("#")),
                 "")
    width = len(first.split())
    if width not in (len(gen.FIELDS) - 1, len(gen.FIELDS)):
        print(f"check: {OUTPUT} lines have {width} fields, expected 10 or 11")
        return 1
    try:
        rows = read_rows(out_path, width)
    except ValueError as error:
        print(f"check: {error}")
        return 1
    names = [name for name, _ in gen.FIELDS[:width]]
    print(f"check: {len(rows)} results with fields {' '.join(names)}")
    if width < len(gen.FIELDS):
        print("check: the output carries no Q, so Q is not checked here")

    errors = 0
    if len(rows) != len(cases):
        print(f"check: {len(rows)} results for {len(cases)} cases")
        errors += 1
    count = min(len(rows), len(cases))
    if count == 0:
        print("check: nothing to compare")
        return 1

    # Operands must come back in case order
    moved = np.flatnonzero((rows[:count, :4] != cases[:count, :4]).any(axis=1))
    if moved.size:
        print(f"check: {moved.size} results out of case order, first at line {moved[0] + 1}")
        errors += moved.size

    # Compare every value with the model
    values = gen.expected(*rows[:count, :4].T)
    for column, name in enumerate(names[4:], 4):
        want = values[name]
        wrong = np.flatnonzero(rows[:count, column] != want)
        print(f"check: {name} {count - wrong.size} of {count} equal the model")
        for index in wrong[:SHOWN]:
            operands = " ".join(str(v) for v in rows[index, :4])
            print(f"check:   case {index + 1} ({operands}) {name} {rows[index, column]}, model {want[index]}")
        errors += wrong.size

    # The model's expected fields in the case file must still hold
    model = gen.expected(*cases[:, :4].T)
    stale = sum(int((cases[:, column] != model[name]).sum()) for column, (name, _) in enumerate(gen.FIELDS[4:], 4))
    if stale:
        print(f"check: {stale} expected values in {gen.CASES} differ from the model")
        errors += stale

    # Report what the cases reached
    table = stokes.product_error_table()
    products = np.concatenate([values[name] for name in ("rr", "ii", "ri", "ir")])
    pairs = np.stack([np.concatenate([rows[:count, 0], rows[:count, 1], rows[:count, 0], rows[:count, 1]]),
                      np.concatenate([rows[:count, 2], rows[:count, 3], rows[:count, 3], rows[:count, 2]])])
    error = table[pairs[0] & 127, pairs[1] & 127]
    print(f"check: product errors reached {error.min()} to {error.max()}, "
          f"products {products.min()} to {products.max()}")
    print(f"check: U {values['u'].min()} to {values['u'].max()}, V {values['v'].min()} to {values['v'].max()}")
    if errors:
        print(f"check: FAILED with {errors} errors")
        return 1
    print("check: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
