#!/usr/bin/env python3
"""Top-level reconstruction test: M = 768 on odd seeds, 4,096 on even seeds."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402
from cor_model import channelizer  # noqa: E402

FRAMES = 24
OUT_RMS = 32.0


def size_of(seed):
    return 768 if seed % 2 else 4096


def stimulus(seed):
    """Complex noise over the band, with the output at an rms of OUT_RMS per part.

    Noise fills every channel, so the 8-bit rounding error stays near 1/12 LSB^2
    a part, and clipping at 4 rms is rare.
    """
    M = size_of(seed)
    rng = np.random.default_rng(2000 + seed)
    config = io.channel_config(M)
    count = 3 * io.stream_clocks(config, FRAMES)
    x = io.random_samples(rng, count, 24.0)
    y = io.random_samples(rng, count, 24.0)
    frame = config.frame(x, y, 0)
    rms = np.sqrt(np.mean(np.abs(frame.chan18_double) ** 2) / 2)
    req_shift = 0
    while req_shift < 15 and OUT_RMS * 2 ** (9 + req_shift) / rms <= 65535:
        req_shift += 1
    gain = int(round(OUT_RMS * 2 ** (8 + req_shift) / rms))
    config = channelizer.Channelizer(M, config.coef18, np.full(M, gain), config.pfb_shift,
                                     config.fft_scale, req_shift)
    beats = channelizer.make_beats(x, y, start_count=0)
    return config, beats, x, y


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    config, beats, _, _ = stimulus(seed)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    script = io.Script()
    io.load_mode(script, config)
    script.poll(io.CHAN_STATUS, 0, io.STATUS_PENDING, io.COMMIT_CLOCKS)
    script.add("adc", "beats.txt")
    script.add("wait_adc")
    script.add("wait_frames", io.STARTUP_INVALID + FRAMES, 4 * config.M + 20000)
    script.read(io.FRAME_DROP_COUNT, "FRAME_DROP_COUNT")
    script.add("stats")
    script.save(outdir)
    print(f"gen: M = {config.M}, {len(beats)} beats, {FRAMES} frames", flush=True)


if __name__ == "__main__":
    main()
