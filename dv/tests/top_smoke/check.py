#!/usr/bin/env python3
"""Top-level smoke test: frames and counters against the model."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402
import gen  # noqa: E402
from cor_model import checker  # noqa: E402


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_smoke")
    config, beats = gen.stimulus(seed)
    result = io.model_stream(beats, config)
    expected = result.frames
    verdict.info(f"model has {len(expected)} frames, {io.STARTUP_INVALID} of them invalid")

    frames, trailing = io.received_frames(outdir)
    verdict.check(len(frames) == len(expected),
                  f"{len(frames)} frames received, {len(expected)} expected")
    verdict.check(trailing == 0, f"{trailing} beats after the last frame")
    report = checker.check_frame_sequence(frames, expected, tolerance=1, allow_drops=False)
    verdict.extend(report.errors)
    verdict.check(not report.errors, "frame numbers, tuser and 8-bit content match the model")

    regs = io.read_regs(outdir)
    verdict.check(regs.get("FRAME_COUNT") == result.frame_count,
                  f"FRAME_COUNT {regs.get('FRAME_COUNT')}, model {result.frame_count}")
    verdict.check(regs.get("GAP_COUNT") == 0, f"GAP_COUNT {regs.get('GAP_COUNT')}")
    verdict.check(regs.get("FRAME_DROP_COUNT") == 0,
                  f"FRAME_DROP_COUNT {regs.get('FRAME_DROP_COUNT')}")
    floor = io.pfb_sat_floor(result)
    verdict.check(regs.get("PFB_SAT_COUNT", -1) >= floor,
                  f"PFB_SAT_COUNT {regs.get('PFB_SAT_COUNT')}, at least {floor} from valid frames")
    verdict.finish()


if __name__ == "__main__":
    main()
