#!/usr/bin/env python3
"""Top-level output drop test at M = 4,096."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402

M = 4096
FRAMES = 16
HIGH_FRAMES = io.STARTUP_INVALID + 4
STALL_FRAMES = io.STARTUP_INVALID + 8
STALL_PERIOD = 61
HOLD_CLOCKS = 4000


def stimulus(seed):
    return io.noise_stream(M, FRAMES, np.random.default_rng(6000 + seed))


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    config, beats = stimulus(seed)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    script = io.Script()
    io.load_mode(script, config)
    script.poll(io.CHAN_STATUS, 0, io.STATUS_PENDING, io.COMMIT_CLOCKS)
    script.add("chan_ready", 100, 0)
    script.add("adc", "beats.txt")
    script.log("tready high")
    script.add("wait_frames", HIGH_FRAMES, 40000)
    script.expect(io.FRAME_DROP_COUNT, 0)
    script.log("single-clock stalls")
    script.add("chan_ready", 100, STALL_PERIOD)
    script.add("wait_frames", STALL_FRAMES, 20000)
    script.expect(io.FRAME_DROP_COUNT, 0)
    script.log("tready held low")
    script.add("chan_hold", HOLD_CLOCKS)
    script.add("wait_clocks", HOLD_CLOCKS)
    script.add("chan_ready", 100, 0)
    script.add("wait_adc")
    script.add("wait_clocks", 8000)
    script.read(io.FRAME_DROP_COUNT, "FRAME_DROP_COUNT")
    script.read(io.FRAME_COUNT, "FRAME_COUNT")
    script.read(io.IRQ_STATUS, "IRQ_STATUS")
    script.add("stats")
    script.save(outdir)
    print(f"gen: M = {M}, {len(beats)} beats, {FRAMES} frames", flush=True)


if __name__ == "__main__":
    main()
