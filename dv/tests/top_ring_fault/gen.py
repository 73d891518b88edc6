#!/usr/bin/env python3
"""Top-level ring fault test: an error response on the second segment."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402

ring_gen = io.load_script("top_ring", "gen")

FRAMES = 100
RESP_SLVERR = 2

# Enabling the ring clears its 1,024-entry segment table first
RING_CLEAR_CLOCKS = 1100


def stimulus(seed):
    """The ring test's stream and ring, cut to FRAMES frames."""
    config, beats = ring_gen.stimulus(seed)
    clocks = io.stream_clocks(config, FRAMES)
    return config, beats, clocks


def error_range():
    low = ring_gen.RING_BASE + (1 << ring_gen.SEG_LOG2)
    return low, low + (1 << ring_gen.SEG_LOG2) - 1


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    config, beats, clocks = stimulus(seed)
    io.write_beats(os.path.join(outdir, "beats.txt"), io.cut_beats(beats, clocks))
    low, high = error_range()
    script = io.Script()
    script.add("mem_latency", 100, 100, 8)
    script.add("mem_error", f"{low:x}", f"{high:x}", RESP_SLVERR)
    io.load_mode(script, config)
    script.poll(io.CHAN_STATUS, 0, io.STATUS_PENDING, io.COMMIT_CLOCKS)
    script.write(io.IRQ_STATUS, 0xFF)
    script.write(io.RING_BASE_LO, ring_gen.RING_BASE & 0xFFFFFFFF)
    script.write(io.RING_BASE_HI, ring_gen.RING_BASE >> 32)
    script.write(io.RING_SEG, ring_gen.SEG_LOG2 | (ring_gen.NSEG << 16))
    script.write(io.RING_CTRL, 1)
    script.log("wait for the segment table clear")
    script.add("wait_clocks", RING_CLEAR_CLOCKS)
    script.add("adc", "beats.txt")
    script.add("wait_adc")
    script.add("wait_clocks", 4000)
    for name in ("RING_STATUS", "RING_CTRL", "IRQ_STATUS", "FRAME_COUNT"):
        script.read(getattr(io, name), name)
    script.log("clearing the fault")
    script.write(io.RING_CTRL, 0)
    script.add("wait_clocks", 100)
    script.read(io.RING_STATUS, "RING_STATUS_STOPPED")
    script.add("dump", f"{ring_gen.RING_BASE:x}", f"{ring_gen.NSEG << ring_gen.SEG_LOG2:x}",
               "ring.txt")
    script.add("stats")
    script.save(outdir)
    print(f"gen: {FRAMES} frames, error response on {low:#x} to {high:#x}", flush=True)


if __name__ == "__main__":
    main()
