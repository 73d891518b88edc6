#!/usr/bin/env python3
"""Top-level mode change test: old frames, 12 invalid frames, first hop and new frames."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402
import gen  # noqa: E402
from cor_model import channelizer, checker  # noqa: E402


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_mode_change")
    wide, _, beats, _, changes = gen.plan(seed)
    frames, _ = io.received_frames(outdir)
    verdict.info(f"{len(frames)} frames received")

    hops, result, report = checker.check_mode_changes(frames, beats, io.reset_config(),
                                                      io.startup_changes(wide, changes),
                                                      allow_drops=False)
    verdict.info(f"first new hops chosen by the design: {hops}")
    verdict.extend(report.errors)
    verdict.check(not report.errors, f"{len(report.matched)} frames match the model")
    verdict.check(all(k is not None and k >= 3 for k in hops), f"first new hop k >= 3: {hops}")
    for epoch in (1, 2, 3):
        numbers = {frame.number for frame in result.frames if frame.epoch == epoch}
        invalid = [number for (index, number) in report.matched
                   if number in numbers and frames[index].flags["invalid"]]
        verdict.check(len(invalid) == channelizer.INVALID_FRAMES,
                      f"epoch {epoch}: {len(invalid)} invalid frames received")
    valid_new = [number for (index, number) in report.matched
                 if result.frames[number].epoch == 3 and not frames[index].flags["invalid"]]
    verdict.check(len(valid_new) >= 2, f"{len(valid_new)} valid frames after the return to 4096")

    regs = io.read_regs(outdir)
    verdict.check(regs.get("FRAME_DROP_COUNT") == 0, f"FRAME_DROP_COUNT {regs.get('FRAME_DROP_COUNT')}")
    verdict.check(regs.get("FRAME_COUNT") == result.frame_count,
                  f"FRAME_COUNT {regs.get('FRAME_COUNT')}, model {result.frame_count}")
    verdict.check((regs.get("CHAN_ACTIVE", 0) & 0x7) == 7, f"CHAN_ACTIVE {regs.get('CHAN_ACTIVE')}")
    epochs = (regs.get("STATUS_AFTER_FIRST", 0) >> 8 & 0xFF, regs.get("STATUS_AFTER_SECOND", 0) >> 8 & 0xFF)
    verdict.check(epochs[1] == (epochs[0] + 1) & 0xFF, f"epoch steps by one per change: {epochs}")
    end = regs.get("STATUS_END", 0)
    verdict.check(end >> 8 & 0xFF == 3 and end & 0x7 == 0,
                  f"CHAN_STATUS {end:#x} at the end: epoch 3 after three changes, nothing pending")
    verdict.finish()


if __name__ == "__main__":
    main()
