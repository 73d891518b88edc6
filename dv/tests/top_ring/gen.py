#!/usr/bin/env python3
"""Top-level voltage ring test: ring writes at memory latency 100 with backpressure."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402

M = 256
FRAMES = 160
RING_BASE = 0x12_0040_0000
SEG_LOG2 = 16
NSEG = 2

# Enabling the ring clears its 1,024-entry segment table first
RING_CLEAR_CLOCKS = 1100


def stimulus(seed):
    return io.noise_stream(M, FRAMES, np.random.default_rng(7000 + seed))


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    config, beats = stimulus(seed)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    script = io.Script()
    script.add("mem_latency", 100, 100, 8)
    script.add("mem_backpressure", 90, 90)
    script.add("axil_timing", 3, 70)
    script.add("chan_ready", 90, 0)
    io.load_mode(script, config)
    script.poll(io.CHAN_STATUS, 0, io.STATUS_PENDING, io.COMMIT_CLOCKS)
    script.log("ring configuration")
    script.write(io.RING_BASE_LO, RING_BASE & 0xFFFFFFFF)
    script.write(io.RING_BASE_HI, RING_BASE >> 32)
    script.write(io.RING_SEG, SEG_LOG2 | (NSEG << 16))
    script.write(io.RING_CTRL, 1)
    script.log("wait for the segment table clear")
    script.add("wait_clocks", RING_CLEAR_CLOCKS)
    script.expect(io.RING_STATUS, 0, 0x6)
    script.add("adc", "beats.txt")
    script.add("wait_adc")
    script.add("wait_frames", io.STARTUP_INVALID + FRAMES, 20000)
    script.add("wait_clocks", 4000)
    for name in ("RING_STATUS", "RING_SLOT", "RING_DROP_COUNT", "FRAME_COUNT"):
        script.read(getattr(io, name), name)
    script.add("dump", f"{RING_BASE:x}", f"{NSEG << SEG_LOG2:x}", "ring.txt")
    script.add("stats")
    script.save(outdir)
    print(f"gen: M = {M}, {FRAMES} frames into {NSEG} segments of {1 << SEG_LOG2} bytes",
          flush=True)


if __name__ == "__main__":
    main()
