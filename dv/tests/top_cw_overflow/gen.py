#!/usr/bin/env python3
"""Top-level CW overflow test: full-scale tone with no FFT scaling."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402
from cor_model import channelizer  # noqa: E402

M = 256
FRAMES = 3


def stimulus(seed):
    """Full-scale tone on a channel centre, every FFT stage unscaled, unity gain."""
    rng = np.random.default_rng(3000 + seed)
    config = io.channel_config(M, pfb_shift=7, fft_scale=0, gain=256)
    count = 3 * io.stream_clocks(config, FRAMES)
    channel = int(rng.integers(8, M - 8))
    x = io.tone_samples(count, channel / M, 127.0)
    y = io.tone_samples(count, channel / M, 127.0, np.pi / 2)
    beats = channelizer.make_beats(x, y)
    return config, beats, channel


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    config, beats, channel = stimulus(seed)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    script = io.Script()
    io.load_mode(script, config)
    script.poll(io.CHAN_STATUS, 0, io.STATUS_PENDING, io.COMMIT_CLOCKS)
    script.write(io.IRQ_STATUS, 0xFF)
    script.add("adc", "beats.txt")
    script.add("wait_adc")
    script.add("wait_frames", io.STARTUP_INVALID + FRAMES, 20000)
    script.read(io.FFT_SAT_FLAGS, "FFT_SAT_FLAGS")
    script.read(io.REQ_SAT_COUNT, "REQ_SAT_COUNT")
    script.read(io.PFB_SAT_COUNT, "PFB_SAT_COUNT")
    script.read(io.IRQ_STATUS, "IRQ_STATUS")
    script.log("clearing FFT_SAT_FLAGS")
    script.write(io.FFT_SAT_FLAGS, 0x1FFF)
    script.read(io.FFT_SAT_FLAGS, "FFT_SAT_FLAGS_CLEARED")
    script.add("stats")
    script.save(outdir)
    print(f"gen: M = {M}, tone on channel {channel}", flush=True)


if __name__ == "__main__":
    main()
