#!/usr/bin/env python3
"""Check the normalizer's ring writes against a NumPy model of its arithmetic."""

import math
import sys
from pathlib import Path

import numpy as np

MEAN_FRAC = 8
NORM_SCALE = 16
RSQRT_FIRST = 64
TILE = 16
RING_TILES = 1024
BEAT = 64
PAGE = 4096
BURST_MAX = 64
OWNER = 2
RSQRT_TABLE = [math.floor(65536.0 / math.sqrt((i + 0.5) / 64.0) + 0.5) for i in range(64, 256)]


def read_stimulus(path):
    """Split the stimulus into streams, each a list of (t, excise, powers) and its settings."""
    streams = []
    current = None
    for line in path.read_text().split("\n"):
        if not line.strip():
            continue
        f = [int(v, 16) for v in line.split()]
        valid, sample, chan, sos, eos, excise = f[:6]
        power = f[6:10]
        state, restart, log2, base, busy = f[10:15]
        if restart:
            current = {"log2": log2, "base": base, "samples": []}
            streams.append(current)
        if valid and state == 1:
            if sos:
                current["samples"].append((sample, excise, []))
            current["samples"][-1][2].extend(power)
    return streams


def normalize(stream):
    """Ring samples s_c(t) of one stream, exactly as the stated arithmetic defines them."""
    k = stream["log2"]
    samples = stream["samples"]
    channels = len(samples[0][2])
    valid = [False] * channels
    mean = [0] * channels
    var = [0] * channels
    out = np.zeros((len(samples), channels), dtype=np.int64)
    for t, excise, power in samples:
        first = t == 0
        warm = (t >> k) == 0
        for c in range(channels):
            x = power[c]
            live = not first and valid[c]
            if excise:
                if first:
                    valid[c] = False
                continue
            d = x - (mean[c] >> MEAN_FRAC)
            value = 0
            if live and not warm and var[c] != 0:
                exponent = (var[c].bit_length() - 1) // 2
                even = 2 * exponent
                index = (var[c] >> (even - 6)) if even >= 6 else (var[c] << (6 - even))
                mantissa = RSQRT_TABLE[(index & 0xFF) - RSQRT_FIRST]
                shift = 16 - int(math.log2(NORM_SCALE)) + exponent
                q = (abs(d) * mantissa + (1 << (shift - 1))) >> shift
                value = max(-128, min(127, -q if d < 0 else q))
            out[t, c] = value
            if live:
                mean[c] = mean[c] + (((x << MEAN_FRAC) - mean[c]) >> k)
                var[c] = var[c] + ((d * d - var[c]) >> k)
            else:
                mean[c] = x << MEAN_FRAC
                var[c] = 0
            valid[c] = True
    return out


def main():
    outdir = Path(sys.argv[1])
    errors = 0
    streams = read_stimulus(outdir / "stim.txt")
    print(f"check: {len(streams)} streams")

    # Burst rules
    requests = []
    for line in (outdir / "requests.txt").read_text().split("\n"):
        if line.strip():
            cycle, addr, length, owner = line.split()
            requests.append((int(cycle), int(addr, 16), int(length), int(owner)))
    for cycle, addr, length, owner in requests:
        beats = length + 1
        if beats > BURST_MAX or addr % BEAT or (addr % PAGE) + beats * BEAT > PAGE or owner != OWNER:
            errors += 1
            print(f"check: bad burst at cycle {cycle}: {addr:x} len {length} owner {owner}")
    print(f"check: {len(requests)} bursts, longest {max(r[2] for r in requests) + 1} beats")

    # Memory image, the last write of each beat wins
    image = {}
    for line in (outdir / "beats.txt").read_text().split("\n"):
        if line.strip():
            addr, data = line.split()
            image[int(addr, 16)] = int(data, 16)

    expected = {}
    for number, stream in enumerate(streams):
        out = normalize(stream)
        samples, channels = out.shape
        tiles = samples // TILE
        base = stream["base"]
        nonzero = int(np.count_nonzero(out[:tiles * TILE]))
        saturated = int(np.count_nonzero(np.abs(out) >= 127))
        print(f"check: stream {number}: C = {channels}, {samples} samples, {tiles} tiles, "
              f"{nonzero} non-zero and {saturated} saturated samples, k = {stream['log2']}")
        for tile in range(tiles):
            for group in range(channels // 4):
                addr = base + 16 * channels * (tile % RING_TILES) + BEAT * group
                value = 0
                for j in range(4):
                    for s in range(TILE):
                        byte = int(out[TILE * tile + s, 4 * group + j]) & 0xFF
                        value |= byte << (8 * (16 * j + s))
                expected[addr] = value
        last_tiles = tiles

    mismatches = 0
    for addr, value in expected.items():
        if image.get(addr) != value:
            mismatches += 1
            if mismatches <= 4:
                got = image.get(addr)
                print(f"check: beat {addr:x} expected {value:0128x}")
                print(f"check: beat {addr:x}      got {got:0128x}" if got is not None else
                      f"check: beat {addr:x} never written")
    stray = [addr for addr in image if addr not in expected]
    print(f"check: {len(expected)} ring beats expected, {mismatches} wrong, {len(stray)} stray")
    errors += mismatches + len(stray)

    summary = dict(line.split(None, 1) for line in (outdir / "summary.txt").read_text().split("\n")
                   if line.strip())
    ring_samples = int(summary["ring_samples"])
    if ring_samples != TILE * last_tiles:
        errors += 1
        print(f"check: o_ring_samples {ring_samples}, expected {TILE * last_tiles}")
    if summary["outstanding"].split() != ["0", "0"]:
        errors += 1
        print(f"check: bursts still outstanding at the end: {summary['outstanding']}")

    if errors:
        print(f"check: FAILED with {errors} errors")
        return 1
    print("check: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
