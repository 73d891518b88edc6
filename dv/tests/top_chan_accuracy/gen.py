#!/usr/bin/env python3
"""Top-level channel accuracy test: one channel count per seed."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402
from cor_model import channelizer  # noqa: E402

FRAMES = 3


def size_of(seed):
    """Seeds 1 to 8 take the eight channel counts in turn."""
    return channelizer.SIZES[(seed - 1) % len(channelizer.SIZES)]


def stimulus(seed):
    """Two tones in noise, scaled so that no stage saturates."""
    M = size_of(seed)
    rng = np.random.default_rng(1000 + seed)
    config = io.channel_config(M)
    count = 3 * io.stream_clocks(config, FRAMES)
    first = rng.uniform(4, M / 2 - 4)
    second = rng.uniform(M / 2 + 4, M - 4)
    x = io.tone_samples(count, first / M, 40.0) + io.random_samples(rng, count, 6.0)
    y = io.tone_samples(count, second / M, 30.0) + io.random_samples(rng, count, 6.0)
    x = np.clip(x, -128, 127)
    y = np.clip(y, -128, 127)
    config = io.fit_gain(io.relax_scale(config, x, y, FRAMES), x, y)
    beats = channelizer.make_beats(x, y, start_count=3 * int(rng.integers(0, 1 << 30)))
    return config, beats


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    config, beats = stimulus(seed)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    script = io.Script()
    io.load_mode(script, config)
    script.poll(io.CHAN_STATUS, 0, io.STATUS_PENDING, io.COMMIT_CLOCKS)
    script.add("adc", "beats.txt")

    # Clear the saturation flags once the invalid frames, which read old history, are out
    script.add("wait_frames", io.STARTUP_INVALID, 20 * config.M + 20000)
    script.write(io.FFT_SAT_FLAGS, 0x1FFF)
    script.add("wait_adc")
    script.add("wait_frames", io.STARTUP_INVALID + FRAMES, 4 * config.M + 20000)
    script.expect(io.CHAN_ACTIVE, channelizer.size_code(config.M), 0x7)
    script.read(io.FFT_SAT_FLAGS, "FFT_SAT_FLAGS")
    script.read(io.PFB_SAT_COUNT, "PFB_SAT_COUNT")
    script.add("stats")
    script.save(outdir)
    print(f"gen: M = {config.M}, {len(beats)} beats, {FRAMES} frames", flush=True)


if __name__ == "__main__":
    main()
