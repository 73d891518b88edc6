#!/usr/bin/env python3
"""Top-level reset test: reset in mid-traffic, an access in the first clock after it, restart."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402
from cor_model import channelizer  # noqa: E402

M = 256
FIRST_FRAMES = 21
RESET_BEAT = 2000
SECOND_FRAMES = 4
SCRATCH_VALUE = 0x5EC0_2D17


def stimulus(seed):
    """Two streams: one cut by the reset a few hundred beats before it ends, one after it."""
    rng = np.random.default_rng(8000 + seed)
    config = io.channel_config(M)
    streams = []
    for frames in (FIRST_FRAMES, SECOND_FRAMES):
        count = 3 * io.stream_clocks(config, frames)
        x = io.random_samples(rng, count, 20.0)
        y = io.random_samples(rng, count, 20.0)
        streams.append((x, y))
    config = io.fit_gain(config, *streams[0], peak=100)
    first = channelizer.make_beats(*streams[0], start_count=3 * 77)
    second = channelizer.make_beats(*streams[1], start_count=3 * 123456)
    return config, first, second


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    config, first, second = stimulus(seed)
    io.write_beats(os.path.join(outdir, "beats1.txt"), first)
    io.write_beats(os.path.join(outdir, "beats2.txt"), second)
    script = io.Script()
    script.add("mem_backpressure", 80, 80)
    script.add("chan_ready", 90, 0)
    io.load_mode(script, config)
    script.poll(io.CHAN_STATUS, 0, io.STATUS_PENDING, io.COMMIT_CLOCKS)
    script.write(io.RING_BASE_LO, 0x0010_0000)
    script.write(io.RING_SEG, 16 | (4 << 16))
    script.write(io.RING_CTRL, 1)
    script.add("adc", "beats1.txt")
    script.add("wait_beats", RESET_BEAT)

    # Reset with traffic on every port, then a write in the first clock after it
    script.log("reset in mid-traffic")
    script.add("reset_access", 6, f"{io.SCRATCH:x}", f"{SCRATCH_VALUE:x}")
    script.add("chan_record", "chan_mid.txt")
    for name in ("FRAME_COUNT", "GAP_COUNT", "CHAN_MODE", "RING_CTRL", "CHAN_ACTIVE"):
        script.read(getattr(io, name), f"AFTER_{name}")
    script.add("wait_adc")

    # Second reset while idle, then a fresh configuration and stream
    script.add("reset", 4)
    script.read(io.SCRATCH, "AFTER2_SCRATCH")
    script.add("chan_record", "chan2.txt")
    script.add("chan_ready", 100, 0)
    io.load_mode(script, config)
    script.poll(io.CHAN_STATUS, 0, io.STATUS_PENDING, io.COMMIT_CLOCKS)
    script.add("adc", "beats2.txt")
    script.add("wait_adc")
    script.add("wait_clocks", 4000)
    script.read(io.FRAME_COUNT, "FRAME_COUNT")
    script.read(io.GAP_COUNT, "GAP_COUNT")
    script.add("stats")
    script.save(outdir)
    print(f"gen: reset at beat {RESET_BEAT}, then {SECOND_FRAMES} frames", flush=True)


if __name__ == "__main__":
    main()
