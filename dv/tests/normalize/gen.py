#!/usr/bin/env python3
"""Write the normalizer stimulus: streams of power samples with SK, zero-DM and flag lookups."""

import sys
from pathlib import Path

import numpy as np

INST = 2
SPACING = 64
LOOKUP_WAIT = 400
LOOKUP_MARGIN = 100
BOUNDS_WIDE = (0x0B33, 0x1599)
BOUNDS_NARROW = (0x0E66, 0x1199)
OLDEST_LAG_BLOCKS = 32


def close_clocks(channels):
    """Clocks from a window's last beat until its flags are surely stored."""
    return 9 * channels + LOOKUP_MARGIN


# Each stream: channels, samples, k_n, window base, clocks from the restart with fetch
# busy, SK enable, N_sk code, zero-DM, N_t, N_f, sample at which the SK bounds narrow,
# clocks per sample, excised samples, clocks before the next restart (None waits for
# the window test and looks up every closed window), lookups during the stream, clocks
# from the restart to the first sample, fetch busy held from the last sample's first
# beat to the next restart, and idle clocks with the instance stopped before it.
# From stream 9 on, streams restart while their last full tile waits for its write: held
# by fetch busy in the first tile half, with another C after the restart, with its mean
# still being computed, with the instance stopped before the restart, with the window
# moved at the restart and held until the next stream has filled its first tile. Only
# the first two keep the tile. The last stream excises its first 12 samples, as a mode
# change does, and gives channels 4 and 6 fixed powers that differ by one at t = 15 only,
# so that one reaches t = 2^k with a variance of 0 and the other with a variance of 1.
STREAMS = [
    dict(channels=16, samples=100, log2=2, base=0x10_0000_0000, busy=0, sk=0, code=0, zdm=0,
         nt=1, nf=1),
    dict(channels=48, samples=800, log2=3, base=0x20_0004_0000, busy=300, sk=1, code=0, zdm=1,
         nt=1, nf=16, narrow_at=300, excise=[0, 1, 512]),
    dict(channels=64, samples=530, log2=4, base=0x30_0000_0000, busy=0, sk=1, code=1, zdm=0,
         nt=1, nf=4),
    dict(channels=96, samples=300, log2=0, base=0x40_0000_0000, busy=0, sk=0, code=0, zdm=1,
         nt=2, nf=8),
    dict(channels=16, samples=1100, log2=5, base=0x50_0000_0000, busy=0, sk=1, code=2, zdm=1,
         nt=256, nf=16, excise=[0]),
    dict(channels=16, samples=16900, log2=6, base=0x60_0000_0000, busy=0, sk=1, code=0, zdm=0,
         nt=4, nf=1, spacing=16, during=True, excise=[256, 257]),
    dict(channels=32, samples=257, log2=3, base=0x70_0000_0000, busy=0, sk=1, code=0, zdm=1,
         nt=1, nf=2, end_wait=20),
    dict(channels=32, samples=300, log2=3, base=0x80_0000_0000, busy=0, sk=1, code=0, zdm=1,
         nt=1, nf=2),
    dict(channels=4096, samples=260, log2=2, base=0x90_0000_0000, busy=0, sk=1, code=0, zdm=1,
         nt=1, nf=1, spacing=1024),
    dict(channels=64, samples=272, log2=2, base=0xA0_0000_0000, busy=0, sk=0, code=0, zdm=1,
         nt=1, nf=1, hold=True),
    dict(channels=32, samples=64, log2=2, base=0xA0_0000_0000, busy=600, sk=0, code=0, zdm=1,
         nt=1, nf=2, lead=20),
    dict(channels=1024, samples=48, log2=1, base=0xC0_0000_0000, busy=0, sk=0, code=0, zdm=1,
         nt=1, nf=1, spacing=256, end_wait=0),
    dict(channels=16, samples=112, log2=2, base=0xC0_0000_0000, busy=0, sk=0, code=0, zdm=0,
         nt=1, nf=1, hold=True, stop=40),
    dict(channels=16, samples=96, log2=2, base=0xC0_0000_0000, busy=0, sk=1, code=0, zdm=1,
         nt=1, nf=1, hold=True),
    dict(channels=16, samples=40, log2=2, base=0xF0_0000_0000, busy=0, sk=0, code=0, zdm=0,
         nt=1, nf=1),
    dict(channels=1024, samples=32, log2=1, base=0xF0_0000_0000, busy=0, sk=0, code=0, zdm=1,
         nt=1, nf=1, spacing=256, hold=True),
    dict(channels=16, samples=64, log2=2, base=0xF0_0000_0000, busy=400, sk=0, code=0, zdm=1,
         nt=1, nf=1, spacing=16, lead=20),
    dict(channels=16, samples=48, log2=4, base=0xD0_0000_0000, busy=0, sk=0, code=0, zdm=0,
         nt=1, nf=1, excise=list(range(12)), excise_rate=0.0,
         fixed={4: [0] * 12 + [87, 82, 89, 86, 112], 6: [0] * 12 + [87, 82, 89, 85, 112]}),
]


def powers(rng, stream):
    """Gamma-distributed power with a few channels that break the Gaussian statistics."""
    channels = stream["channels"]
    shape = 2 * stream["nt"] * stream["nf"]
    level = rng.uniform(1e3, 1e8, size=channels)
    level[1] = 40.0
    samples = stream["samples"]
    power = level * rng.gamma(shape, 1.0 / shape, size=(samples, channels))

    # Steady, silent, bursty, modulated and clipped channels
    power[:, 2] = level[2]
    power[:, 3] = 0
    burst = rng.random(samples) < 0.03
    power[burst, 5] *= 20
    power[:, 7] = level[7] * (1 + 0.9 * np.sin(np.arange(samples) * 0.3))
    clipped = rng.random(samples) < 0.02
    power[clipped, rng.integers(0, channels, size=samples)[clipped]] = 2**32 - 1

    # Fixed powers from the first sample on
    for channel, values in stream.get("fixed", {}).items():
        power[:len(values), channel] = values
    return np.clip(np.round(power), 0, 2**32 - 1).astype(np.int64)


def main():
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])
    rng = np.random.default_rng(seed)
    lines = []

    busy_until = 0
    held = False

    def line(stream, bounds, valid=0, sample=0, chan=0, sos=0, eos=0, excise=0, power=(0, 0, 0, 0),
             restart=0, lookup=None, oldest=0, state=1):
        request = (1, *lookup) if lookup else (0, 0, 0, 0)
        busy = int(held or len(lines) < busy_until)
        fields = [valid, sample, chan, sos, eos, excise, *power, state, restart, stream["log2"],
                  stream["base"], busy, stream["sk"], stream["code"], stream["zdm"], *bounds,
                  stream["nt"], stream["nf"], *request, oldest]
        lines.append(" ".join(f"{int(f):x}" for f in fields))

    for number, stream in enumerate(STREAMS):
        channels = stream["channels"]
        window = 256 << stream["code"]
        spacing = stream.get("spacing", SPACING)
        words = (channels + 31) // 32
        print(f"gen: stream {number}, C = {channels}, {stream['samples']} samples, "
              f"k = {stream['log2']}, SK {'on' if stream['sk'] else 'off'} over {window}, "
              f"zero-DM {'on' if stream['zdm'] else 'off'}, {spacing} clocks per sample")
        power = powers(rng, stream)
        bounds = BOUNDS_WIDE
        oldest = 0
        held = False
        busy_until = len(lines) + (stream["busy"] + 1 if stream["busy"] else 0)
        line(stream, bounds, restart=1)
        for _ in range(stream.get("lead", max(stream["busy"], 20))):
            line(stream, bounds)

        # Samples, with lookups of closed windows in the gaps when asked for
        groups = channels // 4
        closes = []
        pending = []
        for t in range(stream["samples"]):
            if stream.get("narrow_at") is not None and t >= stream["narrow_at"]:
                bounds = BOUNDS_NARROW
            if t % 256 == 0:
                oldest = 256 * max(0, t // 256 - OLDEST_LAG_BLOCKS)
            excise = int(t in stream.get("excise", []) or rng.random() < stream.get("excise_rate", 0.06))
            if stream.get("hold") and t == stream["samples"] - 1:
                held = True
            for group in range(groups):
                line(stream, bounds, 1, t, 4 * group, int(group == 0), int(group == groups - 1),
                     excise, power[t, 4 * group:4 * group + 4], oldest=oldest)
            if t % window == window - 1:
                closes.append((len(lines) + close_clocks(channels), t // window))
            for _ in range(spacing - groups):
                request = None
                if stream.get("during"):
                    while closes and closes[0][0] <= len(lines):
                        w = closes.pop(0)[1]
                        pending += [(INST, w % 64, word) for word in range(words)]
                    if pending and rng.random() < 0.5:
                        request = pending.pop(0)
                line(stream, bounds, lookup=request, oldest=oldest)

        # Look up every closed window, then words of the other instances
        if stream.get("end_wait") is not None:
            for _ in range(stream["end_wait"]):
                line(stream, bounds, oldest=oldest)
            continue
        for _ in range(close_clocks(channels) + LOOKUP_WAIT):
            line(stream, bounds, oldest=oldest)
        closed = stream["samples"] // window
        requests = [(INST, w % 64, word) for w in range(max(0, closed - 64), closed)
                    for word in range(words)]
        requests += [(inst, 0, 0) for inst in range(4) if inst != INST]
        for count, request in enumerate(requests):
            line(stream, bounds, lookup=request, oldest=oldest)
            if count % 3 == 2:
                line(stream, bounds, oldest=oldest)
        for _ in range(20):
            line(stream, bounds, oldest=oldest)
        for _ in range(stream.get("stop", 0)):
            line(stream, bounds, oldest=oldest, state=0)
    (outdir / "stim.txt").write_text("\n".join(lines) + "\n")
    print(f"gen: {len(lines)} clocks")


if __name__ == "__main__":
    main()
