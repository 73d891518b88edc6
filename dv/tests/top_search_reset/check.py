#!/usr/bin/env python3
"""Search reset test: the run after the reset against the model."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import search_stim as ss  # noqa: E402
from cor_model import checker  # noqa: E402
from search_stim import io, search  # noqa: E402

CHAN_TOLERANCE = 2


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_search_reset")
    insts, config, table, pulses, frames = gen.stimulus(seed)
    regs = io.read_regs(outdir)

    verdict.check(regs.get("BLOCKS_BEFORE_RESET", 0) >= 1,
                  f"instance 0 searched {regs.get('BLOCKS_BEFORE_RESET')} blocks before the reset")
    verdict.check(regs.get("FRAME_COUNT") == frames,
                  f"FRAME_COUNT {regs.get('FRAME_COUNT')} after the reset, expected {frames}")
    for name in ("RING_DROP_COUNT", "FRAME_DROP_COUNT"):
        verdict.check(regs.get(name) == 0, f"{name} {regs.get(name)}")

    model, beats = ss.model_frames(seed, config, table, pulses, frames)

    # Channel frames after the reset, from the first frame of the new stream on. The gain is
    # unity with no shift, so each 8-bit output is an 18-bit FFT value, which is not bit-exact,
    # and two LSBs are allowed. A stream without a reset before it deviates as often.
    after = io.model_stream(beats, config)
    received, trailing = checker.parse_chan_stream(
        *checker.read_beats(os.path.join(outdir, "chan_after.txt")))
    report = checker.check_frame_sequence(received, after.frames, tolerance=CHAN_TOLERANCE,
                                          allow_drops=False, max_tail=0)
    verdict.extend(report.errors)
    verdict.check(not report.errors and len(report.matched) == len(after.frames),
                  f"{len(report.matched)} of {len(after.frames)} channel frames after the reset "
                  f"match the model")
    verdict.check(trailing == 0, f"{trailing} channel beats after the last frame")
    for index, inst in enumerate(insts):
        cfg = inst.cfg
        prefix = f"inst{index}_"
        start = regs.get(prefix + "START_FRAME")
        if start is None:
            verdict.check(False, f"instance {index}: START_FRAME not read")
            continue
        blocks = ss.expected_blocks(frames, cfg, start)
        state = regs.get(prefix + "STATE", 0)
        verdict.check(state & (ss.STATE_MASK | ss.FAULT_MASK) == ss.STATE_RUNNING,
                      f"instance {index}: running with no fault (STATE {state:#x})")
        verdict.check(regs.get(prefix + "BLOCK_COUNT") == blocks,
                      f"instance {index}: BLOCK_COUNT {regs.get(prefix + 'BLOCK_COUNT')} counted "
                      f"from the reset, expected {blocks}")
        _, _, result, _ = ss.model_search(model, start, cfg, table, integer=True, blocks=blocks)
        found, _ = ss.parse_candidates(regs, index, 16)
        found = [item for item in found if any(item.words)]
        ss.match_sets(verdict, f"instance {index}", found, result.queued,
                      cfg.snr_thresh / (1 << search.SNR_FRAC_BITS))
    verdict.finish()


if __name__ == "__main__":
    main()
