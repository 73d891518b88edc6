#!/usr/bin/env python3
"""Write channel sums that probe the Stokes shift's rounding and saturation.

Usage: gen.py OUTDIR SEED. The generator writes OUTDIR/stim.txt with one line
per clock, in hexadecimal fields separated by spaces:

    first last shift i0 clamp0 q0 u0 v0 ... i3 clamp3 q3 u3 v3

Every clock carries 4 channels, and a sample is 16 channels in 4 clocks, so
it forms 2 beats. q, u and v are the low 38 bits of the sums in two's
complement. Idle clocks have first and last 0 and all sums 0, and the
testbench presents them with a count of 0.
"""

import sys
from pathlib import Path

import numpy as np

SUM_BITS = 38
SUM_MASK = (1 << SUM_BITS) - 1
I_MAX = (1 << 32) - 1
LANES = 4
CHANNELS = 16
SAMPLES = 600


def signed_value(rng, shift):
    """A Q, U or V sum near a tie of this shift, at any scale, or at a limit."""
    kind = int(rng.integers(0, 6))
    half = (1 << shift) >> 1
    if kind <= 2 and shift > 0:
        # Exact ties and their neighbours, on both signs
        multiple = int(rng.integers(-40000, 40001))
        value = (multiple << shift) + half + int(rng.choice([0, 0, 1, -1]))
    elif kind == 3:
        value = int(rng.integers(-(1 << 37), 1 << 37))
    elif kind == 4:
        value = int(rng.integers(-(4 << shift), (4 << shift) + 1))
    else:
        value = int(rng.choice([(1 << 37) - 1, -(1 << 37), -1, 0, 1, (32767 << shift) + half,
                                -(32768 << shift) - half, -(32768 << shift) - half - 1]))
    return max(-(1 << 37), min((1 << 37) - 1, value))


def unsigned_value(rng, shift):
    kind = int(rng.integers(0, 4))
    half = (1 << shift) >> 1
    if kind <= 1 and shift > 0:
        value = (int(rng.integers(0, 70000)) << shift) + half + int(rng.choice([0, 1, -1]))
    elif kind == 2:
        value = int(rng.integers(0, 1 << 32))
    else:
        value = int(rng.choice([0, 1, I_MAX, I_MAX - 1, 65535, 65536]))
    return max(0, min(I_MAX, value))


def main():
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])
    rng = np.random.default_rng(seed)
    print(f"gen: seed {seed}", flush=True)
    lines = ["0 0 0" + " 0 0 0 0 0" * LANES] * 10
    for sample in range(SAMPLES):
        shift = sample % 32 if sample < 64 else int(rng.integers(0, 32))
        for step in range(CHANNELS // LANES):
            fields = [int(step == 0), int(step == CHANNELS // LANES - 1), shift]
            for _ in range(LANES):
                i = unsigned_value(rng, shift)
                clamp = int(i == I_MAX and rng.random() < 0.5)
                fields += [i, clamp] + [signed_value(rng, shift) & SUM_MASK for _ in range(3)]
            lines.append(" ".join(f"{field:x}" for field in fields))
        for _ in range(int(rng.integers(0, 3))):
            lines.append("0 0 0" + " 0 0 0 0 0" * LANES)
    (outdir / "stim.txt").write_text("\n".join(lines) + "\n")
    print(f"gen: {len(lines)} clocks, {SAMPLES} samples", flush=True)


if __name__ == "__main__":
    main()
