#!/usr/bin/env python3
"""Candidate queue test: level, counted drops, order and content of everything popped."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402

IRQ_CAND = 1 << 0
IRQ_QUEUE_DROP = 1 << 2


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_search_queue")
    inst, config, table, pulses, frames = gen.stimulus(seed)
    cfg = inst.cfg
    regs = io.read_regs(outdir)
    prefix = f"inst{gen.INDEX}_"

    start = regs.get(prefix + "START_FRAME")
    verdict.check(start is not None, f"START_FRAME read ({start})")
    if start is None:
        verdict.finish()
    blocks = ss.expected_blocks(frames, cfg, start)
    live = gen.live_blocks(inst, blocks)
    offered = gen.QUOTA * live
    depth = search.QUEUE_DEPTH
    verdict.info(f"F0 {start}, {blocks} blocks, {live} live, {offered} candidates offered")

    # Counters with the queue full
    verdict.check(regs.get("LEVEL_EMPTY") == 0, f"pop of the empty queue left level "
                  f"{regs.get('LEVEL_EMPTY')}")
    verdict.check(regs.get(prefix + "BLOCK_COUNT") == blocks,
                  f"BLOCK_COUNT {regs.get(prefix + 'BLOCK_COUNT')}, expected {blocks}")
    verdict.check(regs.get(prefix + "CAND_LEVEL") == depth,
                  f"CAND_LEVEL {regs.get(prefix + 'CAND_LEVEL')} with the queue full")
    verdict.check(regs.get(prefix + "QUEUE_DROP_COUNT") == offered - depth,
                  f"QUEUE_DROP_COUNT {regs.get(prefix + 'QUEUE_DROP_COUNT')}, expected "
                  f"{offered - depth}")
    quota_drops = regs.get(prefix + "QUOTA_DROP_COUNT")
    least = live * (cfg.ndm - gen.QUOTA)
    verdict.check(quota_drops is not None and quota_drops >= least,
                  f"QUOTA_DROP_COUNT {quota_drops}, at least {least}")
    irq = regs.get("IRQ_FULL", 0)
    verdict.check(irq & (IRQ_CAND | IRQ_QUEUE_DROP) == IRQ_CAND | IRQ_QUEUE_DROP,
                  f"candidate and queue drop interrupts set (IRQ_STATUS {irq:#x})")

    # Everything popped, then the empty queue
    found, missing = ss.parse_candidates(regs, gen.INDEX, depth + gen.EMPTY_POPS)
    verdict.check(missing is None, f"every head read logged (first missing {missing})")
    popped = found[:depth]
    extra = found[depth:]
    verdict.check(all(any(item.words) for item in popped), "256 non-empty heads popped")
    verdict.check(all(not any(item.words) for item in extra),
                  f"heads read 0 on the {len(extra)} pops of an empty queue")
    verdict.check(regs.get("LEVEL_AFTER") == 0, f"CAND_LEVEL {regs.get('LEVEL_AFTER')} at the end")
    verdict.check(regs.get("QUEUE_DROP_AFTER") == offered - depth,
                  "empty pops counted nothing")

    # Order: blocks in turn, trials in sweep order, no entry twice
    seen = set()
    order_errors = []
    for k, item in enumerate(popped):
        block = cfg.warmup + k // gen.QUOTA
        if item.sample // search.BLOCK != block:
            order_errors.append(f"entry {k}: t {item.sample} outside block {block}")
        if (item.sample, item.dm) in seen:
            order_errors.append(f"entry {k}: t {item.sample} DM {item.dm} duplicated")
        seen.add((item.sample, item.dm))
        if k % gen.QUOTA and item.dm < popped[k - 1].dm:
            order_errors.append(f"entry {k}: DM {item.dm} after DM {popped[k - 1].dm}")
        if item.dm >= cfg.ndm or item.dm_extent != 0 or not 1 <= item.peaks <= search.ROWS:
            order_errors.append(f"entry {k}: DM {item.dm} extent {item.dm_extent} peaks "
                                f"{item.peaks}")
    verdict.extend(order_errors)
    verdict.check(not order_errors, "entries in block and trial order, none duplicated")

    # Against the model's queue, whose tail beyond 256 was dropped
    model, _ = ss.model_frames(seed, config, table, pulses, frames)
    _, _, result, _ = ss.model_search(model, start, cfg, table, integer=True, blocks=blocks)
    expected = result.queued
    verdict.check(len(expected) == depth and result.queue_drops == offered - depth,
                  f"model queue {len(expected)} with {result.queue_drops} drops")
    verdict.info(f"model QUOTA_DROP_COUNT {result.quota_drops}, design {quota_drops}")
    dm_errors = []
    loose = 0
    for k, (got, want) in enumerate(zip(popped, expected)):
        if got.sample // search.BLOCK != want.sample // search.BLOCK or abs(got.dm - want.dm) > 1:
            dm_errors.append(f"entry {k}: {ss.describe(got)}, model {ss.describe(want)}")
        elif ss.match(got, want):
            loose += 1
    verdict.extend(dm_errors)
    verdict.check(not dm_errors, "every entry in the model's block and within one trial")
    verdict.info(f"{loose} of {len(popped)} noise-level entries differ from the model in time, "
                 f"width or S/N beyond the candidate tolerances")
    verdict.finish()


if __name__ == "__main__":
    main()
