#!/usr/bin/env python3
"""Mode change isolation test: restarts, quiet memory port and candidates of the new mode."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import iso_stim as iso  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import channelizer, io, search  # noqa: E402
from cor_model import checker  # noqa: E402

RULES = ("record write-backs from the commit", "window fetches after the restart",
         "record prefetches after the restart")


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_iso_mode")
    wide, narrow, tables, beats = gen.stimulus(seed)
    regs = io.read_regs(outdir)
    commit_beat = regs.get("commit_beats")
    if commit_beat is None:
        verdict.check(False, "the mode change was never committed")
        verdict.finish()
        return
    landing = channelizer.change_beat(beats, commit_beat, gen.OLD_M)
    verdict.info(f"first fetch of instance 0 at beat {regs.get('fetch_beats')}, commit at beat "
                 f"{commit_beat}, change lands at beat {landing}")

    # Channel stream across the change, with the design's first new hop
    received, _ = io.received_frames(outdir)
    changes = [channelizer.ModeChange(0, wide, ss.FIRST_HOP),
               channelizer.ModeChange(landing, narrow)]
    hops, result, report = checker.check_mode_changes(received, beats, wide, changes,
                                                      tolerance=iso.CHANNEL_LSB,
                                                      allow_drops=False, max_tail=0)
    verdict.extend(report.errors)
    verdict.check(not report.errors, f"channel stream: first hops {hops}, "
                  f"{len(report.matched)} frames match the model")
    last_epoch = result.frames[-1].epoch
    first_new = next(frame.number for frame in result.frames if frame.epoch == last_epoch)
    verdict.info(f"first frame of the new mode {first_new}, {len(result.frames)} frames")
    verdict.check(regs.get("FRAME_COUNT") == result.frame_count,
                  f"FRAME_COUNT {regs.get('FRAME_COUNT')}, model {result.frame_count}")

    # Memory port quiet for the old streams' jobs
    for rule, what in enumerate(RULES):
        hits = regs.get(f"mem_rule{rule}_hits")
        verdict.check(hits == 0, f"{hits} {what}")

    for index, inst in enumerate(gen.instances()):
        cfg = inst.cfg
        prefix = f"inst{index}_"
        what = "the job in progress dropped" if index == 0 else "no block of the old mode"
        verdict.check(regs.get(f"restart{index}_BLOCK_COUNT") == 0,
                      f"instance {index}: BLOCK_COUNT {regs.get(f'restart{index}_BLOCK_COUNT')} "
                      f"at the restart, {what}")
        verdict.check(regs.get(f"restart{index}_CAND_LEVEL") == 0,
                      f"instance {index}: no candidate from the old mode")
        start = regs.get(prefix + "START_FRAME")
        verdict.check(start == first_new, f"instance {index}: restarted at frame {start}, the "
                      f"first frame of the new mode {first_new}")
        state = regs.get(prefix + "STATE", 0)
        verdict.check(state & (ss.STATE_MASK | ss.FAULT_MASK) == ss.STATE_RUNNING,
                      f"instance {index}: running (STATE {state:#x})")
        if start is None:
            continue
        blocks = iso.check_block_count(verdict, f"instance {index} new mode",
                                       regs.get(prefix + "BLOCK_COUNT"), result.frame_count, cfg,
                                       start)
        model = iso.model_search_frames(result.frames, start, cfg, tables[gen.NEW_M], blocks)
        found = iso.parse_tagged(regs, f"cand{index}", gen.READS)
        verdict.info(f"instance {index}: {blocks} blocks of the new mode, {len(found)} design "
                     f"and {len(model.queued)} model candidates")
        verdict.check(len(model.queued) >= 1, f"instance {index}: model candidates to compare")
        ss.match_sets(verdict, f"instance {index}", found, model.queued,
                      cfg.snr_thresh / (1 << search.SNR_FRAC_BITS))
    verdict.finish()


if __name__ == "__main__":
    main()
