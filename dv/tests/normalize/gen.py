#!/usr/bin/env python3
"""Write the normalizer stimulus: streams of power samples with SK, zero-DM and flag lookups."""

import sys
from pathlib import Path

import numpy as np

INST = 2
SPACING = 64
LOOKUP_WAIT = 400
BOUNDS_WIDE = (0x0B33, 0x1599)
BOUNDS_NARROW = (0x0E66, 0x1199)

# Each stream: channels, samples, k_n, window base, restart clocks with fetch busy,
# SK enable, N_sk code, zero-DM, N_t, N_f, sample at which the SK bounds narrow
STREAMS = [
    dict(channels=16, samples=100, log2=2, base=0x10_0000_0000, busy=0, sk=0, code=0, zdm=0,
         nt=1, nf=1, narrow_at=None),
    dict(channels=48, samples=800, log2=3, base=0x20_0004_0000, busy=300, sk=1, code=0, zdm=1,
         nt=1, nf=16, narrow_at=300),
    dict(channels=64, samples=530, log2=4, base=0x30_0000_0000, busy=0, sk=1, code=1, zdm=0,
         nt=1, nf=4, narrow_at=None),
    dict(channels=96, samples=300, log2=0, base=0x40_0000_0000, busy=0, sk=0, code=0, zdm=1,
         nt=2, nf=8, narrow_at=None),
    dict(channels=16, samples=1100, log2=5, base=0x50_0000_0000, busy=0, sk=1, code=2, zdm=1,
         nt=3, nf=1, narrow_at=None),
]


def powers(rng, stream):
    """Gamma-distributed power with a few channels that break the Gaussian statistics."""
    channels = stream["channels"]
    shape = 2 * stream["nt"] * stream["nf"]
    level = rng.uniform(1e3, 1e8, size=channels)
    level[1] = 40.0
    samples = stream["samples"]
    power = level * rng.gamma(shape, 1.0 / shape, size=(samples, channels))

    # Steady, silent, bursty and clipped channels
    power[:, 2] = level[2]
    power[:, 3] = 0
    burst = rng.random(samples) < 0.03
    power[burst, 5] *= 20
    power[:, 7] = level[7] * (1 + 0.9 * np.sin(np.arange(samples) * 0.3))
    for t in range(samples):
        if rng.random() < 0.05:
            power[t, int(rng.integers(0, channels))] = 2**32 - 1
    return np.clip(np.round(power), 0, 2**32 - 1).astype(np.int64)


def main():
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])
    rng = np.random.default_rng(seed)
    lines = []

    def line(stream, bounds, valid=0, sample=0, chan=0, sos=0, eos=0, excise=0, power=(0, 0, 0, 0),
             restart=0, busy=0, lookup=None):
        request = (1, *lookup) if lookup else (0, 0, 0, 0)
        fields = [valid, sample, chan, sos, eos, excise, *power, 1, restart, stream["log2"],
                  stream["base"], busy, stream["sk"], stream["code"], stream["zdm"], *bounds,
                  stream["nt"], stream["nf"], *request]
        lines.append(" ".join(f"{int(f):x}" for f in fields))

    for number, stream in enumerate(STREAMS):
        channels = stream["channels"]
        window = 256 << stream["code"]
        print(f"gen: stream {number}, C = {channels}, {stream['samples']} samples, "
              f"k = {stream['log2']}, SK {'on' if stream['sk'] else 'off'} over {window}, "
              f"zero-DM {'on' if stream['zdm'] else 'off'}")
        power = powers(rng, stream)
        bounds = BOUNDS_WIDE
        busy = int(stream["busy"] > 0)
        line(stream, bounds, restart=1, busy=busy)
        for _ in range(max(stream["busy"], 20)):
            line(stream, bounds, busy=busy)
        groups = channels // 4
        for t in range(stream["samples"]):
            if stream["narrow_at"] is not None and t >= stream["narrow_at"]:
                bounds = BOUNDS_NARROW
            excise = int(rng.random() < 0.06)
            for group in range(groups):
                line(stream, bounds, 1, t, 4 * group, int(group == 0), int(group == groups - 1),
                     excise, power[t, 4 * group:4 * group + 4])
            for _ in range(SPACING - groups):
                line(stream, bounds)

        # Look up every closed window, then words of the other instances
        for _ in range(9 * channels + LOOKUP_WAIT):
            line(stream, bounds)
        words = (channels + 31) // 32
        closed = stream["samples"] // window
        requests = [(INST, w % 64, word) for w in range(closed) for word in range(words)]
        requests += [(inst, 0, 0) for inst in range(4) if inst != INST]
        for count, request in enumerate(requests):
            line(stream, bounds, lookup=request)
            if count % 3 == 2:
                line(stream, bounds)
        for _ in range(20):
            line(stream, bounds)
    (outdir / "stim.txt").write_text("\n".join(lines) + "\n")
    print(f"gen: {len(lines)} clocks")


if __name__ == "__main__":
    main()
