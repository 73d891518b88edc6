#!/usr/bin/env python3
"""Admission test: the values the script could not check as it ran."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_search_pins" if gen.PINS else "top_search_admission")
    insts, config, table, pulses, frames = gen.stimulus(seed)
    regs = io.read_regs(outdir)

    # Commit in mid-traffic left A searching
    at_commit = regs.get("A_BLOCKS_AT_COMMIT")
    final = regs.get("inst0_BLOCK_COUNT")
    verdict.check(at_commit is not None and final is not None and final > at_commit,
                  f"A searched on after its mid-traffic commits ({at_commit} then {final} blocks)")
    narrowed = gen.change(insts[0], ndm=2, dm_step=512)
    verdict.check(regs.get("inst0_LOAD") == search.load(narrowed.cfg),
                  f"A's LOAD {regs.get('inst0_LOAD')}, model {search.load(narrowed.cfg)}")

    # C's trigger pinned a span before the quota cut, and its dump completed
    if gen.PINS:
        cfg = insts[2].cfg
        model, _ = ss.model_frames(seed, config, table, pulses, frames)
        _, _, result, _ = ss.model_search(model, 0, cfg, table, integer=True, blocks=gen.PULSE_BLOCK + 1)
        for item in result.queued:
            first, end, count = search.trigger_span(item, cfg, 0, insts[2].dump_pre, insts[2].dump_post,
                                                    ss.M, gen.SEG_LOG2)
            verdict.info(f"model candidate of C {ss.describe(item)}, span {first} to {end}, {count} "
                         f"segments at most, quota {insts[2].pin_quota}")
        verdict.check(regs.get("C_CAND_LEVEL", 0) >= 1,
                      f"C queued the pulse before the quota cut (level {regs.get('C_CAND_LEVEL')})")
        verdict.check(regs.get("C_TRIG_REFUSED") == 0,
                      f"C's trigger accepted (TRIG_REFUSED_COUNT {regs.get('C_TRIG_REFUSED')})")
        verdict.check(regs.get("C_DUMP_COUNT", 0) >= 1,
                      f"C's span dumped after the sink was released ({regs.get('C_DUMP_COUNT')} "
                      f"packets)")

    # Mode commits: the epoch counts the change after reset, and the busy refusal comes last
    status = regs.get("CHAN_STATUS_AFTER_SETUP")
    verdict.check(status is not None and status >> 8 & 0xFF == 1,
                  f"epoch 1 once the first new-mode frame has started (CHAN_STATUS {status})")
    active = regs.get("CHAN_ACTIVE_AFTER_SETUP")
    verdict.check(active is not None and active & 0x707 == ss.ACTIVE_BANKS,
                  f"bank 1 of every table active after the first mode change (CHAN_ACTIVE {active})")
    status = regs.get("CHAN_STATUS_AFTER_BUSY")
    verdict.check(status is not None and status & 0xF2 == 0x92,
                  f"the second of two close mode commits, decided after the first, leaves refusal "
                  f"reason {ss.COMMIT_BUSY} (CHAN_STATUS {status})")

    # Every instance ended where the script left it
    for index in range(3):
        state = regs.get(f"inst{index}_STATE", 0)
        verdict.check(state & (ss.STATE_MASK | ss.FAULT_MASK) == ss.STATE_RUNNING,
                      f"instance {index} running (STATE {state:#x})")
    state = regs.get("inst3_STATE")
    verdict.check(state is not None and state & (ss.STATE_MASK | ss.FAULT_MASK) == ss.STATE_IDLE,
                  f"instance 3 idle after its fault was cleared (STATE {state})")
    verdict.finish()


if __name__ == "__main__":
    main()
