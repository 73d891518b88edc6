#!/usr/bin/env python3
"""Configuration isolation test: the changed instance block by block, the others unchanged."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import iso_stim as iso  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402

# A frame takes M/4 clocks, and the last tile of a block reaches the ring well within
# RESTART_CLOCKS at the test's memory latency
FRAME_CLOCKS = ss.M // 4
RESTART_CLOCKS = 1024


def staged_search(model, start, cfgs, table):
    """Search one stream with a configuration per block.

    A new DM grid clears the boxcar history and starts a new warm-up, and the
    boxcar and sifter settings are those of the block.
    """
    chan, invalid = ss.channel_values(model, start)
    first = cfgs[0]
    power = search.stokes_i_int(chan)
    samples, excise = search.integrate(power, invalid, first.nf, first.nt)
    out, _ = search.normalize(samples, excise, first.norm_log2, integer=True)
    sifter = search.Sifter(first, integer=True)
    grid = None
    for block, cfg in enumerate(cfgs):
        if (cfg.ndm, cfg.dm0, cfg.dm_step) != grid:
            grid = (cfg.ndm, cfg.dm0, cfg.dm_step)
            delay = search.delays(cfg, table)
            state = search.boxcar_state(cfg.ndm, integer=True)
        series = search.dedisperse(out, delay, block)
        events, _, _ = search.boxcar_block(series, block, cfg, state, integer=True)
        sifter.cfg = cfg
        for event in events:
            sifter.event(event)
    return sifter.result


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_iso_config")
    config, table, pulses, frames = gen.stimulus(seed)
    regs = io.read_regs(outdir)
    model, _ = ss.model_frames(seed, config, table, pulses, frames)
    logged = iso.read_cand_log(outdir)
    boundary = regs.get(f"{gen.PASSES[1]}_clock")
    if boundary is None:
        verdict.check(False, "second pass never started")
        verdict.finish()
        return

    def in_pass(items, name):
        return [item for item in items if (item.rise_clock >= boundary) == (name == gen.PASSES[1])]

    for name in gen.PASSES:
        iso.check_globals(verdict, regs, frames, name + "_")

    # Unchanged instances: the model, and the reference pass word for word and clock for clock
    for index, inst in enumerate(gen.instances()[:gen.CHANGED]):
        cfg = inst.cfg
        threshold = cfg.snr_thresh / (1 << search.SNR_FRAC_BITS)
        lists = {}
        for name in gen.PASSES:
            prefix = f"{name}{index}_"
            start = regs.get(prefix + "START_FRAME", 0)
            blocks = iso.check_block_count(verdict, f"instance {index} {name}",
                                           regs.get(prefix + "BLOCK_COUNT"), frames, cfg, start)
            state = regs.get(prefix + "STATE", 0)
            verdict.check(state & (ss.STATE_MASK | ss.FAULT_MASK) == ss.STATE_RUNNING,
                          f"instance {index} {name}: running (STATE {state:#x})")
            verdict.check(regs.get(prefix + "QUEUE_DROP_COUNT") == 0,
                          f"instance {index} {name}: QUEUE_DROP_COUNT "
                          f"{regs.get(prefix + 'QUEUE_DROP_COUNT')}")
            items = in_pass(logged.get(index, []), name)
            lists[name] = (items, start)
            _, _, result, _ = ss.model_search(model, start, cfg, table, integer=True,
                                              blocks=blocks)
            ss.match_sets(verdict, f"instance {index} {name}", [item.candidate for item in items],
                          result.queued, threshold)
        (reference, start_a), (changed, start_b) = lists[gen.PASSES[0]], lists[gen.PASSES[1]]
        verdict.check(start_a == start_b, f"instance {index}: F0 {start_a} and {start_b}")
        iso.same_words(verdict, f"instance {index} against the reference pass",
                       [item.candidate for item in changed], [item.candidate for item in reference])
        period = iso.block_clocks(cfg)
        for k, (before, after) in enumerate(zip(reference, changed)):
            late_a = before.rise_clock - iso.block_end_clock(
                before, cfg, start_a, regs.get(f"{gen.PASSES[0]}_beats", 0))
            late_b = after.rise_clock - iso.block_end_clock(
                after, cfg, start_b, regs.get(f"{gen.PASSES[1]}_beats", 0))
            verdict.info(f"instance {index} candidate {k}: {late_a} clocks after its block end "
                         f"in the reference pass, {late_b} in the changed pass")
            verdict.check(abs(late_b - late_a) <= period,
                          f"instance {index} candidate {k}: arrival moved by {late_b - late_a} "
                          f"clocks, at most one block period {period}")

    # Only the last change restarts the stream, and a commit of unchanged values none
    for name in gen.PASSES:
        for number, change in enumerate(gen.CHANGES):
            value = regs.get(f"{name}_change{number}_START_FRAME")
            before = "the first commit" if number == 0 else f"change {number - 1}"
            verdict.check(value == 0, f"{name} pass: START_FRAME {value} before change {number}, "
                          f"the stream not restarted by {before}")
        value = regs.get(f"{name}_old_START_FRAME")
        if name == gen.PASSES[0]:
            verdict.check(value == 0, f"{name} pass: START_FRAME {value} after the commits of "
                          f"unchanged values")

    # Changed instance in the reference pass
    prefix = f"{gen.PASSES[0]}{gen.CHANGED}_"
    start = regs.get(prefix + "START_FRAME", 0)
    blocks = iso.check_block_count(verdict, f"instance {gen.CHANGED} reference",
                                   regs.get(prefix + "BLOCK_COUNT"), frames, gen.FIRST, start)
    _, _, result, _ = ss.model_search(model, start, gen.FIRST, table, integer=True, blocks=blocks)
    ss.match_sets(verdict, f"instance {gen.CHANGED} reference",
                  [item.candidate for item in in_pass(logged.get(gen.CHANGED, []),
                                                      gen.PASSES[0])],
                  result.queued, gen.FIRST.snr_thresh / (1 << search.SNR_FRAC_BITS))

    # Changed instance, first stream with a configuration per block
    name = gen.PASSES[1]
    restart_clock = regs.get(f"{name}_change{len(gen.CHANGES) - 1}_clock", 0)
    for number, change in enumerate(gen.CHANGES):
        count = regs.get(f"{name}_change{number}_BLOCK_COUNT")
        verdict.info(f"change {number} ({change.what}) after the engine started block "
                     f"{change.block}, BLOCK_COUNT {count} once committed")
    # The first stream's block after the one started before the restart commit needs the
    # samples up to the restart boundary, so it may or may not be started before the restart
    restarted = gen.CHANGES[-1]
    old_blocks = regs.get(f"{name}_old_BLOCK_COUNT")
    verdict.check(old_blocks in (restarted.block + 1, restarted.block + 2),
                  f"instance {gen.CHANGED}: first stream searched {old_blocks} blocks, expected "
                  f"{restarted.block + 1} or {restarted.block + 2}")
    if old_blocks is None:
        verdict.finish()
        return
    cfgs = [gen.grid_before(block) for block in range(old_blocks)]
    items = in_pass(logged.get(gen.CHANGED, []), name)
    split = restart_clock + iso.block_clocks(restarted.cfg)
    old = [item.candidate for item in items if item.rise_clock < split]
    new = [item.candidate for item in items if item.rise_clock >= split]
    result = staged_search(model, 0, cfgs, table)
    for item in result.queued:
        verdict.info(f"model, first stream: {ss.describe(item)} in block {item.block}")
    verdict.check(len(result.queued) >= 2, "first stream has model candidates before the changes")
    ss.match_sets(verdict, f"instance {gen.CHANGED} first stream", old, result.queued,
                  gen.FIRST.snr_thresh / (1 << search.SNR_FRAC_BITS))

    # Changed instance, restarted stream
    prefix = f"{name}{gen.CHANGED}_"
    start = regs.get(prefix + "START_FRAME", 0)
    cfg = restarted.cfg
    count = regs.get(prefix + "BLOCK_COUNT")
    blocks = iso.check_block_count(verdict, f"instance {gen.CHANGED} restarted stream",
                                   None if count is None else count - old_blocks, frames, cfg,
                                   start)
    verdict.info(f"instance {gen.CHANGED}: restarted at frame {start}, {blocks} blocks")
    verdict.check(start > search.BLOCK * restarted.block, f"instance {gen.CHANGED}: F0 {start} "
                  f"after the restart")
    # The restart follows the ring write of the old block's last tile, and F0 is the first
    # frame start after it, so F0 lies a few frames past a block boundary of the old stream
    boundary = search.BLOCK * gen.FIRST.nt
    late = start % boundary
    limit = RESTART_CLOCKS // FRAME_CLOCKS + 1
    verdict.check(late <= limit, f"instance {gen.CHANGED}: restarted at frame {start}, {late} "
                  f"frames after a block boundary of the first stream (a multiple of {boundary}), "
                  f"at most {limit} allowed")
    _, _, result, _ = ss.model_search(model, start, cfg, table, integer=True, blocks=blocks)
    verdict.check(len(result.queued) >= 1, "restarted stream has model candidates")
    ss.match_sets(verdict, f"instance {gen.CHANGED} restarted stream", new, result.queued,
                  cfg.snr_thresh / (1 << search.SNR_FRAC_BITS))
    verdict.finish()


if __name__ == "__main__":
    main()
