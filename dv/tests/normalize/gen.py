#!/usr/bin/env python3
"""Write the normalizer stimulus: power samples for C = 16 and 64 with a restart between."""

import sys
from pathlib import Path

import numpy as np

SPACING = 64
PHASES = [
    # channels, samples, norm_log2, window base, restart clocks with fetch busy
    (16, 100, 2, 0x10_0000_0000, 0),
    (64, 90, 4, 0x20_0004_0000, 300),
]


def main():
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])
    rng = np.random.default_rng(seed)
    lines = []

    def line(valid=0, sample=0, chan=0, sos=0, eos=0, excise=0, power=(0, 0, 0, 0), state=1,
             restart=0, log2=0, base=0, busy=0):
        fields = [valid, sample, chan, sos, eos, excise, *power, state, restart, log2, base, busy]
        lines.append(" ".join(f"{int(f):x}" for f in fields))

    for phase, (channels, samples, log2, base, busy_clocks) in enumerate(PHASES):
        print(f"gen: phase {phase}, C = {channels}, {samples} samples, k = {log2}")
        level = rng.uniform(1e5, 1e8, size=channels)
        line(restart=1, log2=log2, base=base, busy=int(busy_clocks > 0))
        for _ in range(max(busy_clocks, 20)):
            line(log2=log2, base=base, busy=int(busy_clocks > 0))
        for t in range(samples):
            power = level * (1 + 0.2 * rng.standard_normal(channels))
            if rng.random() < 0.05:
                power[int(rng.integers(0, channels))] = 2**32 - 1
            power = np.clip(np.round(power), 0, 2**32 - 1).astype(np.int64)
            excise = int(rng.random() < 0.06)
            groups = channels // 4
            for group in range(groups):
                line(1, t, 4 * group, int(group == 0), int(group == groups - 1), excise,
                     power[4 * group:4 * group + 4], log2=log2, base=base)
            for _ in range(SPACING - groups):
                line(log2=log2, base=base)
    for _ in range(600):
        line(log2=PHASES[-1][2], base=PHASES[-1][3])
    (outdir / "stim.txt").write_text("\n".join(lines) + "\n")
    print(f"gen: {len(lines)} clocks")


if __name__ == "__main__":
    main()
