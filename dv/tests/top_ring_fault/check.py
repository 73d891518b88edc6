#!/usr/bin/env python3
"""Top-level ring fault test: fault bits, interrupt and the memory written before the fault."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402
import gen  # noqa: E402

ring_check = io.load_script("top_ring", "check")

RING_FAULT_IRQ = 1 << 4


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_ring_fault")
    config, beats, clocks = gen.stimulus(seed)
    frames = io.model_stream(io.cut_beats(beats, clocks), config).frames
    image, other = ring_check.ring_images(frames, gen.ring_gen.RING_BASE, gen.ring_gen.SEG_LOG2,
                                          gen.ring_gen.NSEG)

    # Segment 0 is written in full before the first write to segment 1 fails
    memory = ring_check.read_dump(os.path.join(outdir, "ring.txt"))
    mismatches = ring_check.compare(verdict, image, other, memory, segments=(0,))
    verdict.check(mismatches == 0, f"{mismatches} beats of segment 0 differ from the model")
    regs = io.read_regs(outdir)
    verdict.check(regs.get("mem_bytes_written") == image.seg_bytes,
                  f"{regs.get('mem_bytes_written')} bytes stored, segment 0 only")

    status = regs.get("RING_STATUS", 0)
    verdict.check(status & 0x4 != 0, f"RING_STATUS {status:#x} has the fault bit")
    verdict.check(status & 0x1 == 0, f"RING_STATUS {status:#x} not running")
    verdict.check(regs.get("RING_CTRL") == 1, f"RING_CTRL {regs.get('RING_CTRL')} still 1")
    verdict.check(regs.get("IRQ_STATUS", 0) & RING_FAULT_IRQ != 0,
                  f"IRQ_STATUS {regs.get('IRQ_STATUS', 0):#x} has the ring fault bit")
    verdict.check(regs.get("RING_STATUS_STOPPED", 0) & 0x5 == 0,
                  f"RING_STATUS {regs.get('RING_STATUS_STOPPED', 0):#x} after RING_CTRL = 0")
    verdict.check(regs.get("FRAME_COUNT") == len(frames),
                  f"FRAME_COUNT {regs.get('FRAME_COUNT')}, model {len(frames)}")
    verdict.finish()


if __name__ == "__main__":
    main()
