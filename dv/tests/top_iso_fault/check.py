#!/usr/bin/env python3
"""Fault isolation test: faulted and other instances, ring and channel stream against the model."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import iso_stim as iso  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402


def check_prefix(verdict, label, found, queued, blocks, threshold):
    """Candidates taken at the fault: every model candidate of the finished blocks, and at
    most those of the block in progress."""
    partial = [item for item in queued if item.block == blocks]
    rest = list(found)
    for want in partial:
        hits = [got for got in rest if not ss.match(got, want)]
        if hits:
            rest.remove(hits[0])
            verdict.info(f"{label}: {ss.describe(hits[0])} from block {blocks}, in progress at "
                         f"the fault")
    expected = [item for item in queued if item.block < blocks]
    ss.match_sets(verdict, label, rest, expected, threshold)


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_iso_fault")
    insts, config, table, pulses, frames = gen.stimulus(seed)
    regs = io.read_regs(outdir)
    model, _ = ss.model_frames(seed, config, table, pulses, frames)
    faults = {fault.index: fault for fault in gen.PLAN[seed]}

    # Injection took place
    for rule, fault in enumerate(gen.PLAN[seed]):
        hits = regs.get(f"mem_rule{rule}_hits")
        verdict.check(hits is not None and hits >= 1,
                      f"instance {fault.index}: {hits} error responses on its {fault.traffic}")
    rule = len(gen.PLAN[seed])
    for fault in gen.PLAN[seed]:
        for direction, ident, _, _ in gen.quiet_rules(fault.index, insts[fault.index]):
            hits = regs.get(f"mem_rule{rule}_hits")
            verdict.check(hits == 0, f"instance {fault.index}: {hits} bursts of ID {ident} while "
                          f"faulted")
            rule += 1
    hits = regs.get(f"mem_rule{rule}_hits")
    verdict.check(hits is not None and hits >= 1, f"instance {gen.control(seed)}: {hits} "
                  f"filterbank writes while running, in the same clocks")
    offset = regs.get("mem_clock", 0) - regs.get("mem_now", 0)
    for rule, fault in enumerate(gen.PLAN[seed]):
        first = regs.get(f"mem_rule{rule}_first", 0) + offset
        stopped = regs.get(f"fault{fault.index}_clock", 0)
        verdict.info(f"instance {fault.index}: error response at clock {first}, fault seen by "
                     f"polling at clock {stopped}")

    for index, inst in enumerate(insts):
        cfg = inst.cfg
        threshold = cfg.snr_thresh / (1 << search.SNR_FRAC_BITS)
        prefix = f"inst{index}_"
        start = regs.get(prefix + "START_FRAME")
        state = regs.get(prefix + "STATE", 0)
        if start is None:
            verdict.check(False, f"instance {index}: START_FRAME not read")
            continue
        verdict.check(state & (ss.STATE_MASK | ss.FAULT_MASK) == ss.STATE_RUNNING,
                      f"instance {index}: running with no fault at the end (STATE {state:#x})")
        verdict.check(regs.get(prefix + "QUEUE_DROP_COUNT") == 0,
                      f"instance {index}: QUEUE_DROP_COUNT {regs.get(prefix + 'QUEUE_DROP_COUNT')}")
        count = regs.get(prefix + "BLOCK_COUNT")
        found = iso.parse_tagged(regs, f"cand{index}", 24)
        if index not in faults:
            blocks = iso.check_block_count(verdict, f"instance {index}", count, frames, cfg, start)
            _, _, result, _ = ss.model_search(model, start, cfg, table, integer=True,
                                              blocks=blocks)
            verdict.info(f"instance {index}: not faulted, F0 {start}, {len(found)} design and "
                         f"{len(result.queued)} model candidates")
            ss.match_sets(verdict, f"instance {index}", found, result.queued, threshold)
            excised = ss.model_excised(model, start, cfg)
            verdict.check(regs.get(prefix + "EXCISED_COUNT") == excised,
                          f"instance {index}: EXCISED_COUNT {regs.get(prefix + 'EXCISED_COUNT')}, "
                          f"model {excised}")
            continue

        # Faulted instance, before the fault and after its restart
        before = regs.get(f"fault{index}_BLOCK_COUNT", 0)
        first_blocks = iso.block_range(frames, cfg, 0)[1]
        _, _, original, _ = ss.model_search(model, 0, cfg, table, integer=True,
                                            blocks=first_blocks)
        taken = iso.parse_tagged(regs, f"pre{index}", gen.PRE_READS)
        verdict.info(f"instance {index}: {faults[index].traffic} "
                     f"fault after {before} blocks, {len(taken)} candidates queued before it")
        verdict.check(before >= 1, f"instance {index}: searched {before} blocks before the fault")
        check_prefix(verdict, f"instance {index} before the fault", taken, original.queued,
                     before, threshold)
        restart = regs.get(f"restart{index}_clock", 0)
        verdict.check(start > gen.FAULT_FRAME, f"instance {index}: restarted stream starts at "
                      f"frame {start}")
        blocks = iso.check_block_count(verdict, f"instance {index} restarted stream",
                                       None if count is None else count - before, frames, cfg,
                                       start)
        _, _, result, _ = ss.model_search(model, start, cfg, table, integer=True, blocks=blocks)
        verdict.info(f"instance {index}: restarted at clock {restart}, F0 {start}, {blocks} "
                     f"blocks, {len(found)} design and {len(result.queued)} model candidates")
        verdict.check(len(result.queued) >= 1,
                      f"instance {index}: the restarted stream has model candidates to compare")
        ss.match_sets(verdict, f"instance {index} after the restart", found, result.queued,
                      threshold)

    iso.check_globals(verdict, regs, frames)
    iso.check_channel_stream(verdict, outdir, model)
    iso.check_ring(verdict, outdir, model)
    verdict.finish()


if __name__ == "__main__":
    main()
