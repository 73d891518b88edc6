#!/usr/bin/env python3
"""Top-level reset test: frames before and after the resets, registers back at reset values."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402
import gen  # noqa: E402
from cor_model import checker  # noqa: E402


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_reset")
    config, first, second = gen.stimulus(seed)

    # Frames before the reset are a prefix of the first stream's frames
    before = io.model_stream(first, config)
    frames, _ = io.received_frames(outdir)
    report = checker.check_frame_sequence(frames, before.frames, tolerance=1, allow_drops=False)
    verdict.extend(report.errors)
    verdict.check(len(report.matched) >= 1 and not report.errors,
                  f"{len(report.matched)} whole frames before the reset match the model")

    regs = io.read_regs(outdir)
    for name in ("FRAME_COUNT", "GAP_COUNT", "CHAN_MODE", "RING_CTRL", "CHAN_ACTIVE"):
        value = regs.get(f"AFTER_{name}")
        verdict.check(value == 0, f"{name} {value} right after the reset")

    value = regs.get("AFTER2_SCRATCH")
    verdict.check(value == 0, f"SCRATCH {value} after the second reset")

    # The stream after the second reset starts from frame 0
    after = io.model_stream(second, config)
    frames, trailing = checker.parse_chan_stream(
        *checker.read_beats(os.path.join(outdir, "chan2.txt")))
    report = checker.check_frame_sequence(frames, after.frames, tolerance=1, allow_drops=False,
                                          max_tail=0)
    verdict.extend(report.errors)
    verdict.check(not report.errors, f"{len(report.matched)} frames after the reset match")
    verdict.check(trailing == 0, f"{trailing} beats after the last frame")
    verdict.check(regs.get("FRAME_COUNT") == after.frame_count,
                  f"FRAME_COUNT {regs.get('FRAME_COUNT')}, model {after.frame_count}")
    verdict.check(regs.get("GAP_COUNT") == 0, f"GAP_COUNT {regs.get('GAP_COUNT')}")
    verdict.finish()


if __name__ == "__main__":
    main()
