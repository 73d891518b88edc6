#!/usr/bin/env python3
"""Write FFT test frames for every size: noise, tones, saturating tones and a reset."""

import sys
from pathlib import Path

import numpy as np

SIZES = [256, 512, 768, 1024, 1536, 2048, 3072, 4096]
FULL_SCALE = 1 << 17
NOISE_RMS = FULL_SCALE / 10
LEVEL_TONE = 18000
LEVEL_NOISE_RMS = 2000
TONE_AMPLITUDE = FULL_SCALE - 64
KINDS = ["noise", "tone", "dc", "cw", "noise_alt", "edge", "level"]


def mode_code(size):
    return SIZES.index(size)


def stage_layout(size):
    radix3 = size % 3 == 0
    log2n = (size // 3 if radix3 else size).bit_length() - 1
    return radix3, list(range(12 - log2n, 12))


def schedule(size, kind):
    radix3, stages = stage_layout(size)
    scale = 0
    if kind in ("noise", "noise_alt"):
        # Scale every other stage. The other half goes with the largest radix-3
        # shift, which two more unscaled stages make up for.
        first = 1 if kind == "noise" else 0
        skip = 4 if kind == "noise_alt" and radix3 else 0
        if radix3:
            scale |= 1 if kind == "noise" else 3
        for index, stage in enumerate(stages):
            if index % 2 == first and index >= skip:
                scale |= 1 << (2 + stage)
    elif kind == "tone":
        if radix3:
            scale |= 2
        for stage in stages:
            scale |= 1 << (2 + stage)
    elif kind == "level":
        # Halve in every stage but the first radix-2 one, as the channelizer
        # does, which leaves the output about 10 bits above the rounding
        if radix3:
            scale |= 2
        for stage in stages[1:]:
            scale |= 1 << (2 + stage)
    return scale


def clip(values):
    return np.clip(np.round(values), -FULL_SCALE, FULL_SCALE - 1).astype(np.int64)


def noise(rng, size):
    return [clip(rng.normal(0, NOISE_RMS, size)) + 1j * clip(rng.normal(0, NOISE_RMS, size)) for _ in range(2)]


def level(rng, size):
    """Three tones off the bin centres in light noise, like a filter bank output.

    The magnitude stays near 3 x LEVEL_TONE at most, so the one unscaled stage
    stays clear of the clamp.
    """
    result = []
    index = np.arange(size)
    for _ in range(2):
        values = rng.normal(0, LEVEL_NOISE_RMS, size) + 1j * rng.normal(0, LEVEL_NOISE_RMS, size)
        for _ in range(3):
            bin_place = rng.uniform(0, size)
            phase = rng.uniform(0, 2 * np.pi)
            values = values + LEVEL_TONE * np.exp(1j * (2 * np.pi * bin_place * index / size + phase))
        result.append(clip(values.real) + 1j * clip(values.imag))
    return result


def tone(rng, size, amplitude):
    result = []
    for _ in range(2):
        bin_index = rng.integers(0, size)
        phase = rng.uniform(0, 2 * np.pi)
        values = amplitude * np.exp(1j * (2 * np.pi * bin_index * np.arange(size) / size + phase))
        result.append(clip(values.real) + 1j * clip(values.imag))
    return result


def main():
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])
    rng = np.random.default_rng(seed)
    outdir.mkdir(parents=True, exist_ok=True)
    frames = []
    frame_number = int(rng.integers(0, 1 << 20))
    reset_size = SIZES[seed % len(SIZES)]

    def add(size, kind, pols, gap=0, reset=0, scale=None):
        nonlocal frame_number
        frames.append({
            "size": size,
            "kind": kind,
            "scale": schedule(size, kind) if scale is None else scale,
            "gap": gap,
            "reset": reset,
            "frame": frame_number,
            "epoch": int(rng.integers(0, 256)),
            "flags_on_eof": int(rng.integers(0, 2)),
            "flags": int(rng.integers(0, 8)) << 1,
            "pols": pols,
        })
        frame_number += 1

    # Noise and tones for every size, back to back with one gap
    for size in SIZES:
        add(size, "noise", noise(rng, size))
        add(size, "noise", noise(rng, size))
        add(size, "noise", noise(rng, size), gap=int(rng.integers(1, 40)))
        add(size, "noise", noise(rng, size), reset=int(size == reset_size))
        add(size, "tone", tone(rng, size, TONE_AMPLITUDE))
        add(size, "tone", tone(rng, size, TONE_AMPLITUDE))
        add(size, "noise_alt", noise(rng, size))
        add(size, "level", level(rng, size))

    # Full-scale tones with no scaling must clamp
    dc_size = SIZES[(seed + 3) % len(SIZES)]
    ones = np.ones(dc_size)
    add(dc_size, "dc", [(FULL_SCALE - 1) * ones + 0j, -FULL_SCALE * ones + 0j], scale=0)
    add(768, "dc", [-FULL_SCALE * np.ones(768) + 0j, (FULL_SCALE - 1) * np.ones(768) + 0j], scale=0)
    add(4096, "cw", tone(rng, 4096, FULL_SCALE - 1), scale=0)

    # A tone in the last channel that overflows only in the last stage, so only
    # the frame's last beat into the reorder buffer saturates
    last = np.exp(2j * np.pi * 255 * np.arange(256) / 256)
    edge = TONE_AMPLITUDE * last
    add(256, "edge", [clip(edge.real) + 1j * clip(edge.imag), clip(edge.real) + 1j * clip(edge.imag)],
        scale=schedule(256, "tone") & ~(1 << (2 + 11)))

    with open(outdir / "stim.txt", "w") as stim:
        stim.write(f"{len(frames)}\n")
        for frame in frames:
            stim.write(f"{mode_code(frame['size'])} {frame['scale']} {frame['gap']} {frame['reset']} "
                       f"{frame['frame']} {frame['epoch']} {frame['flags_on_eof']} {frame['flags']} "
                       f"{KINDS.index(frame['kind'])}\n")
            x, y = frame["pols"]
            for index in range(frame["size"]):
                stim.write(f"{int(x[index].real)} {int(x[index].imag)} {int(y[index].real)} {int(y[index].imag)}\n")
    kinds = ", ".join(f"{frame['size']}:{frame['kind']}" for frame in frames)
    print(f"gen: {len(frames)} frames, reset before a {reset_size}-point frame, dc at {dc_size}")
    print(f"gen: {kinds}")


if __name__ == "__main__":
    main()
