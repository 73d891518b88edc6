#!/usr/bin/env python3
"""Boxcar history test: record ordering at the port and candidates across blocks."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402


def read_monitor(outdir):
    values = {}
    path = os.path.join(outdir, "history.txt")
    if not os.path.isfile(path):
        return None
    with open(path, encoding="ascii") as handle:
        for line in handle:
            name, value = line.split()
            values[name] = int(value)
    return values


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_search_history")
    insts, config, table, pulses, frames = gen.stimulus(seed)
    regs = io.read_regs(outdir)

    # Record traffic seen at the memory port
    monitor = read_monitor(outdir)
    verdict.check(monitor is not None, "history monitor report present")
    if monitor is None:
        verdict.finish()
    verdict.info(f"{monitor['record_writes']} record writes, {monitor['record_reads']} prefetches, "
                 f"{monitor['waited_reads']} issued right after the response they waited for")
    verdict.check(monitor["violations"] == 0,
                  f"{monitor['violations']} prefetches issued before the previous write-back's "
                  f"response")
    verdict.check(monitor["record_writes"] > 0 and monitor["record_reads"] > 0,
                  "records written back and prefetched")
    verdict.check(monitor["waited_reads"] > 0,
                  "a prefetch met an unanswered write-back of its record")

    # Candidates of Y across the blocks that ran back to back
    y = insts[gen.Y].cfg
    prefix = f"inst{gen.Y}_"
    start = regs.get(prefix + "START_FRAME")
    verdict.check(start is not None, f"START_FRAME read ({start})")
    if start is None:
        verdict.finish()
    blocks = ss.expected_blocks(frames, y, start)
    verdict.check(regs.get(prefix + "BLOCK_COUNT") == blocks,
                  f"Y's BLOCK_COUNT {regs.get(prefix + 'BLOCK_COUNT')}, expected {blocks}")
    for index in range(len(insts)):
        state = regs.get(f"inst{index}_STATE", 0)
        verdict.check(state & (ss.STATE_MASK | ss.FAULT_MASK) == ss.STATE_RUNNING,
                      f"instance {index} running with no fault (STATE {state:#x})")
    model, _ = ss.model_frames(seed, config, table, pulses, frames)
    _, _, result, _ = ss.model_search(model, start, y, table, integer=True, blocks=blocks)
    found, _ = ss.parse_candidates(regs, gen.Y, search.QUEUE_DEPTH)
    found = [item for item in found if any(item.words)]
    verdict.check(len(result.queued) >= len(pulses),
                  f"model finds {len(result.queued)} candidates for {len(pulses)} pulses")
    ss.match_sets(verdict, "Y", found, result.queued, y.snr_thresh / (1 << search.SNR_FRAC_BITS))
    verdict.finish()


if __name__ == "__main__":
    main()
