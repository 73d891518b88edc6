#!/usr/bin/env python3
"""Top-level gap test: gap flags, counters and logs against the model."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402
import gen  # noqa: E402
from cor_model import checker  # noqa: E402

GAP_IRQ = 1 << 0
ONEPOL_IRQ = 1 << 1


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_gaps")
    config, beats = gen.stimulus(seed)
    result = io.model_stream(beats, config)
    flagged = [frame.number for frame in result.frames if frame.flags["gap"]]
    verdict.info(f"model: {result.ingest.gap_count} gaps, frames flagged {flagged}")

    frames, _ = io.received_frames(outdir)
    report = checker.check_frame_sequence(frames, result.frames, tolerance=1, allow_drops=False,
                                          max_tail=0)
    verdict.extend(report.errors)
    verdict.check(not report.errors, f"{len(report.matched)} frames, gap flags and content")
    decided = {frame.number for frame in result.frames if frame.flags["gap"] is not None}
    got = [number for (index, number) in report.matched
           if number in decided and frames[index].flags["gap"]]
    verdict.check(got == flagged, f"gap-flagged frames {got}")

    regs = io.read_regs(outdir)
    expected_log, seen_log = result.ingest.gap_log[-1]
    checks = {
        "GAP_COUNT": result.ingest.gap_count,
        "ONEPOL_COUNT": result.ingest.onepol_count,
        "GAP_EXP_LO": expected_log & 0xFFFFFFFF,
        "GAP_EXP_HI": expected_log >> 32,
        "GAP_SEEN_LO": seen_log & 0xFFFFFFFF,
        "GAP_SEEN_HI": seen_log >> 32,
        "FRAME_COUNT": result.frame_count,
        "FRAME_DROP_COUNT": 0,
    }
    for name, want in checks.items():
        verdict.check(regs.get(name) == want, f"{name} {regs.get(name)}, model {want}")
    irq = regs.get("IRQ_STATUS", 0)
    verdict.check(irq & GAP_IRQ and irq & ONEPOL_IRQ, f"IRQ_STATUS {irq:#x} has gap and one-pol")
    verdict.finish()


if __name__ == "__main__":
    main()
