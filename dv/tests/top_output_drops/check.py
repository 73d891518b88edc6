#!/usr/bin/env python3
"""Top-level output drop test: no drop with tready high or single stalls, whole-frame drops."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402
import gen  # noqa: E402
from cor_model import checker  # noqa: E402

FRAME_DROP_IRQ = 1 << 3


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_output_drops")
    config, beats = gen.stimulus(seed)
    result = io.model_stream(beats, config)
    frames, trailing = io.received_frames(outdir)
    report = checker.check_frame_sequence(frames, result.frames, tolerance=1, allow_drops=True)
    verdict.extend(report.errors)
    verdict.check(not report.errors, f"{len(report.matched)} received frames whole and matching")
    verdict.check(trailing == 0, f"{trailing} beats after the last frame")
    early = [number for number in report.missing if number < gen.STALL_FRAMES]
    verdict.check(not early, f"no frame missing before the long stall (missing {early})")
    # The FIFO stays nearly full after the stall, so the last frames may be dropped too
    dropped = report.missing + report.tail
    verdict.check(len(dropped) > 0, f"frames dropped from the long stall on: {dropped}")

    regs = io.read_regs(outdir)
    verdict.check(regs.get("FRAME_DROP_COUNT") == len(dropped),
                  f"FRAME_DROP_COUNT {regs.get('FRAME_DROP_COUNT')}, missing {len(dropped)}")
    verdict.check(regs.get("FRAME_COUNT") == result.frame_count,
                  f"FRAME_COUNT {regs.get('FRAME_COUNT')}, model {result.frame_count}")
    verdict.check(regs.get("IRQ_STATUS", 0) & FRAME_DROP_IRQ != 0,
                  f"IRQ_STATUS {regs.get('IRQ_STATUS', 0):#x} has the frame drop bit")
    verdict.finish()


if __name__ == "__main__":
    main()
