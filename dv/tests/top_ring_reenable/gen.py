#!/usr/bin/env python3
"""Top-level ring test: the ring enabled again while its stop waits for write responses."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402

RING_BASE = 0x13_0000_0000
SEG_LOG2 = 16
RING_ID = 0
BURST_BYTES = 1024

# Seed: channel count, clocks the write responses are held from the stop, NSEG, bursts of
# the frame in progress sent before the stop, and clocks from the stop's completion to the
# configuration writes that must be ignored
CASES = {
    1: {"M": 1024, "hold": 300, "nseg": 3, "into_frame": 1, "delay": 0},
    2: {"M": 1024, "hold": 1500, "nseg": 2, "into_frame": 2, "delay": 1},
    3: {"M": 256, "hold": 300, "nseg": 4, "into_frame": 0, "delay": 2},
    4: {"M": 256, "hold": 1500, "nseg": 5, "into_frame": 0, "delay": 0},
}

# Whole frames of the old ring's second slot written before the stop
STOP_FRAME = 5

# Enabling the ring clears its 1,024-entry segment table first, in 1,024 clocks
CLEAR_CLOCKS = 1024
RING_CLEAR_CLOCKS = 1100

# Write latency short enough that the bursts held at the stop stay well below the ring
# writer's 8 outstanding writes, so that no frame is dropped
WRITE_LATENCY = 20

# Register reads start at the write of 1 and end this many clocks before the hold does,
# so that the wait for the last response starts before it is given
HOLD_MARGIN = 80

# Register reads after the stop's completion, past the start of slot 0
AFTER_CLOCKS = 2600

# Frames of the new ring past its first slot
FRAMES_AFTER = 8


def case(seed):
    if seed not in CASES:
        raise ValueError(f"no case for seed {seed}")
    return CASES[seed]


def frame_bytes(M):
    return 4 * M


def frames_per_segment(M):
    return (1 << SEG_LOG2) // frame_bytes(M)


def stream_frames(M, hold):
    """Frames of the stream: the old ring up to the stop, the wait, and the new ring."""
    frame_clocks = M // 4
    before = frames_per_segment(M) + STOP_FRAME + 1
    wait = -(-(hold + CLEAR_CLOCKS + 4 * frame_clocks + 400) // frame_clocks)
    return before + wait + frames_per_segment(M) + FRAMES_AFTER


def stop_address(M, into_frame):
    """Address of the old ring's burst after whose grant RING_CTRL is written 0."""
    offset = STOP_FRAME * frame_bytes(M) + into_frame * BURST_BYTES
    return RING_BASE + (1 << SEG_LOG2) + offset


def stimulus(seed):
    settings = case(seed)
    M = settings["M"]
    return io.noise_stream(M, stream_frames(M, settings["hold"]), np.random.default_rng(7300 + seed))


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    settings = case(seed)
    M = settings["M"]
    nseg = settings["nseg"]
    hold = settings["hold"]
    config, beats = stimulus(seed)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    window_high = RING_BASE + (nseg << SEG_LOG2) - 1
    segment_1 = RING_BASE + (1 << SEG_LOG2)
    stop = stop_address(M, settings["into_frame"])
    frame_clocks = M // 4

    script = io.Script()
    script.add("mem_latency", 100, WRITE_LATENCY, 0)
    io.load_mode(script, config)
    script.poll(io.CHAN_STATUS, 0, io.STATUS_PENDING, io.COMMIT_CLOCKS)
    script.add("traffic_watch", f"{RING_BASE:x}", f"{window_high:x}")

    script.log("ring configuration")
    script.write(io.RING_BASE_LO, RING_BASE & 0xFFFFFFFF)
    script.write(io.RING_BASE_HI, RING_BASE >> 32)
    script.write(io.RING_SEG, SEG_LOG2 | (nseg << 16))
    script.write(io.RING_CTRL, 1)
    script.log("wait for the segment table clear")
    script.add("wait_clocks", RING_CLEAR_CLOCKS)
    script.add("adc", "beats.txt")

    script.log("wait for the second slot")
    script.add("wait_addr", 1, RING_ID, f"{segment_1:x}", f"{segment_1 + BURST_BYTES - 1:x}",
               (frames_per_segment(M) + 20) * frame_clocks + 20000)
    script.read(io.RING_STATUS, "RING_STATUS_RUNNING")
    script.read(io.RING_SLOT, "RING_SLOT_RUNNING")
    script.add("wait_addr", 1, RING_ID, f"{stop:x}", f"{stop + BURST_BYTES - 1:x}",
               (STOP_FRAME + 4) * frame_clocks)

    script.log(f"stop with the ring's write responses held for {hold} clocks")
    script.add("mem_hold_b", RING_ID, hold)
    script.add("mark", "stop")
    script.write(io.RING_CTRL, 0)
    script.read(io.RING_STATUS, "RING_STATUS_STOPPING")
    script.log("enable again while the ring is stopping")
    script.add("mark", "enable")
    script.write(io.RING_CTRL, 1)
    script.add("wait_clocks", 16)
    script.read(io.RING_CTRL, "RING_CTRL_ENABLED")
    script.read(io.RING_STATUS, "RING_STATUS_ENABLED")
    script.add("reg_log", hold - HOLD_MARGIN, f"{io.RING_STATUS:x}",
               f"{io.RING_SLOT:x}")

    script.log("configuration writes right after the stop completes")
    script.add("wait_write_idle", RING_ID, hold + 4 * frame_clocks)
    script.add("mark", "idle")
    if settings["delay"]:
        script.add("wait_clocks", settings["delay"])
    script.write(io.RING_BASE_LO, (RING_BASE + (1 << 24)) & 0xFFFFFFFF)
    script.write(io.RING_SEG, SEG_LOG2 | ((nseg + 1) << 16))
    script.read(io.RING_BASE_LO, "RING_BASE_LO_AFTER")
    script.read(io.RING_SEG, "RING_SEG_AFTER")
    script.add("reg_log", AFTER_CLOCKS, f"{io.RING_STATUS:x}", f"{io.RING_SLOT:x}")

    script.log("new ring running")
    script.add("wait_adc")
    script.add("wait_clocks", 4000)
    for name in ("RING_STATUS", "RING_SLOT", "RING_CTRL", "RING_DROP_COUNT", "FRAME_COUNT"):
        script.read(getattr(io, name), name)
    script.add("dump", f"{RING_BASE:x}", f"{nseg << SEG_LOG2:x}", "ring.txt")
    script.add("stats")
    script.save(outdir)
    print(f"gen: M = {M}, NSEG = {nseg}, responses held {hold} clocks, stop after the burst at "
          f"{stop:#x}, {stream_frames(M, hold)} frames", flush=True)


if __name__ == "__main__":
    main()
