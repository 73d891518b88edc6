#!/usr/bin/env python3
"""Flood isolation test: candidate latency and loss of the other instances, with and without."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import iso_stim as iso  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_iso_flood")
    config, table, pulses, frames = gen.stimulus(seed)
    regs = io.read_regs(outdir)
    model, _ = ss.model_frames(seed, config, table, pulses, frames)
    logged = iso.read_cand_log(outdir)
    boundary = regs.get(f"{gen.PASSES[1]}_clock")
    if boundary is None:
        verdict.check(False, "second pass never started")
        verdict.finish()
        return

    for name in gen.PASSES:
        iso.check_globals(verdict, regs, frames, name + "_")

    # Flood instance
    flood = gen.instances(True)[gen.FLOOD].cfg
    quota = regs.get(f"flood{gen.FLOOD}_QUOTA_DROP_COUNT", 0)
    queued = regs.get(f"flood{gen.FLOOD}_CAND_LEVEL", 0)
    heads = iso.parse_tagged(regs, f"flood{gen.FLOOD}_queue", gen.READS)
    verdict.check(len(heads) == min(queued, gen.READS),
                  f"flood instance: {len(heads)} candidates read of {queued} queued")
    blocks = regs.get(f"flood{gen.FLOOD}_BLOCK_COUNT", 0)
    live = max(blocks - flood.warmup, 1)
    rate = (quota + queued) / live / gen.FLOOD_QUOTA
    verdict.info(f"flood instance: {blocks} blocks, {queued} candidates queued, {quota} dropped "
                 f"by the quota, {rate:.0f} times its quota")
    verdict.check(rate >= 100, f"flood instance driven at {rate:.0f} times its quota")
    verdict.check(queued <= gen.FLOOD_QUOTA * blocks,
                  f"flood instance queued {queued}, at most its quota per block")
    quiet = regs.get(f"quiet{gen.FLOOD}_QUOTA_DROP_COUNT")
    verdict.check(quiet == 0, f"flood instance quiet in the first pass ({quiet} quota drops)")

    # Other instances, per pass
    latency = {}
    for index, inst in enumerate(gen.instances(True)[:gen.FLOOD]):
        cfg = inst.cfg
        period = iso.block_clocks(cfg)
        threshold = cfg.snr_thresh / (1 << search.SNR_FRAC_BITS)
        lists = {}
        for name in gen.PASSES:
            prefix = f"{name}{index}_"
            start = regs.get(prefix + "START_FRAME")
            if start is None:
                verdict.check(False, f"instance {index} {name}: START_FRAME not read")
                continue
            expected = iso.check_block_count(verdict, f"instance {index} {name}",
                                             regs.get(prefix + "BLOCK_COUNT"), frames, cfg, start)
            for counter in ("QUEUE_DROP_COUNT", "QUOTA_DROP_COUNT"):
                verdict.check(regs.get(prefix + counter) == 0,
                              f"instance {index} {name}: {counter} {regs.get(prefix + counter)}")
            state = regs.get(prefix + "STATE", 0)
            verdict.check(state & (ss.STATE_MASK | ss.FAULT_MASK) == ss.STATE_RUNNING,
                          f"instance {index} {name}: running (STATE {state:#x})")
            items = [item for item in logged.get(index, [])
                     if (item.rise_clock >= boundary) == (name == gen.PASSES[1])]
            lists[name] = items
            _, _, result, _ = ss.model_search(model, start, cfg, table, integer=True,
                                              blocks=expected)
            ss.match_sets(verdict, f"instance {index} {name}", [item.candidate for item in items],
                          result.queued, threshold)
            first_beat = regs.get(f"{name}_beats", 0)
            values = [item.rise_clock - iso.block_end_clock(item, cfg, start, first_beat)
                      for item in items]
            latency[(index, name)] = values
            verdict.info(f"instance {index} {name}: latency in clocks from block end "
                         f"{values}")
        if len(lists) != 2:
            continue
        iso.same_words(verdict, f"instance {index} with and without the flood",
                       [item.candidate for item in lists["flood"]],
                       [item.candidate for item in lists["quiet"]])
        quiet_values = latency.get((index, "quiet"), [])
        flood_values = latency.get((index, "flood"), [])
        verdict.check(len(quiet_values) >= 1, f"instance {index}: {len(quiet_values)} "
                      f"candidates to time")
        for k, (before, after) in enumerate(zip(quiet_values, flood_values)):
            verdict.check(after - before <= period,
                          f"instance {index} candidate {k}: latency {before} clocks without and "
                          f"{after} with the flood, growth {after - before} of at most {period}")
        if quiet_values and flood_values:
            verdict.info(f"instance {index}: worst latency {max(quiet_values)} clocks without "
                         f"the flood, {max(flood_values)} with it, block period {period}")
    verdict.finish()


if __name__ == "__main__":
    main()
