#!/usr/bin/env python3
"""Tree isolation test: the tree instance's flood, fault or restart, and the others against the model."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import tree_iso_stim as ts  # noqa: E402
from tree_iso_stim import channelizer, checker, io, iso, search, ss, tree  # noqa: E402

TREE = gen.TREE


def split_passes(logged, boundary, passes):
    """Candidates of one instance by pass, the second pass from the boundary clock on."""
    return {name: [item for item in logged if (item.rise_clock >= boundary) == (k == 1)]
            for k, name in enumerate(passes)}


def latency_of(items, cfg, start_of, first_beat):
    """Clocks from the end of each candidate's block to its interrupt."""
    return [item.rise_clock - iso.block_end_clock(item, cfg, start_of(item), first_beat)
            for item in items]


def compare_passes(verdict, label, lists, latencies, passes, period):
    """Equal candidates in both passes and latency growth within one block period."""
    before, after = passes
    iso.same_words(verdict, f"{label} in the {before} and {after} passes",
                   [item.candidate for item in lists[after]],
                   [item.candidate for item in lists[before]])
    quiet = latencies[before]
    busy = latencies[after]
    verdict.check(len(quiet) >= 1, f"{label}: {len(quiet)} candidates to time")
    for k, (old, new) in enumerate(zip(quiet, busy)):
        verdict.check(new - old <= period,
                      f"{label} candidate {k}: latency {old} clocks in the {before} pass and "
                      f"{new} in the {after} pass, growth {new - old} of at most {period}")
    if quiet and busy:
        verdict.info(f"{label}: worst latency {max(quiet)} clocks in the {before} pass, "
                     f"{max(busy)} in the {after} pass, block period {period}")


def check_flood(verdict, outdir, seed, regs):
    config, table, pulses, frames = gen.stimulus(seed)
    model, _ = ss.model_frames(seed, config, table, pulses, frames)
    logged = iso.read_cand_log(outdir)
    boundary = regs.get(f"{gen.FLOOD_PASSES[1]}_clock")
    if boundary is None:
        verdict.check(False, "second pass never started")
        return
    for name in gen.FLOOD_PASSES:
        iso.check_globals(verdict, regs, frames, name + "_")

    # Flooded tree instance
    flood = gen.flood_tree(True)
    warm = int(max(ts.tree_exec.warmup_blocks(flood.cfg, flood.plan.root_sweeps())))
    quota = regs.get(f"flood{TREE}_QUOTA_DROP_COUNT", 0)
    queued = regs.get(f"flood{TREE}_CAND_LEVEL", 0)
    heads = iso.parse_tagged(regs, f"flood{TREE}_queue", ts.READS)
    verdict.check(len(heads) == min(queued, ts.READS),
                  f"tree instance: {len(heads)} candidates read of {queued} queued")
    blocks = regs.get(f"flood{TREE}_BLOCK_COUNT", 0)
    live = max(blocks - warm, 1)
    rate = (quota + queued) / live / gen.FLOOD_QUOTA
    verdict.info(f"tree instance: {blocks} blocks, {warm} of warm-up for its largest sweep, "
                 f"{queued} candidates queued, {quota} dropped by the quota")
    verdict.check(rate >= 100, f"tree instance driven at {rate:.0f} times its quota")
    verdict.check(queued <= gen.FLOOD_QUOTA * blocks,
                  f"tree instance queued {queued}, at most its quota per block")
    low, high = iso.block_range(frames, flood.cfg, 0)
    verdict.check(low <= blocks <= high, f"tree instance: BLOCK_COUNT {blocks}, expected {low} "
                  f"to {high}")
    for name in gen.FLOOD_PASSES:
        ts.tree_state_ok(verdict, f"tree instance {name}", regs, name, TREE)
    quiet = regs.get(f"quiet{TREE}_QUOTA_DROP_COUNT")
    verdict.check(quiet == 0, f"tree instance quiet in the first pass ({quiet} quota drops)")

    # Direct instances, per pass
    for index, inst in enumerate(ts.direct_instances()):
        cfg = inst.cfg
        lists = split_passes(logged.get(index, []), boundary, gen.FLOOD_PASSES)
        latencies = {}
        for name in gen.FLOOD_PASSES:
            label = f"instance {index} {name}"
            found = [item.candidate for item in lists[name]]
            ts.check_direct(verdict, label, regs, name, index, cfg, frames, model, table, found,
                            frames)
            start = regs.get(f"{name}{index}_START_FRAME", 0)
            latencies[name] = latency_of(lists[name], cfg, lambda item, value=start: value,
                                         regs.get(f"{name}_beats", 0))
            verdict.info(f"{label}: latency in clocks from block end {latencies[name]}")
        compare_passes(verdict, f"instance {index}", lists, latencies, gen.FLOOD_PASSES,
                       iso.block_clocks(cfg))


def check_fault(verdict, outdir, seed, regs):
    config, table, pulses, frames = gen.stimulus(seed)
    model, _ = ss.model_frames(seed, config, table, pulses, frames)
    inst = gen.fault_tree()
    index, entries = gen.bad_entry(inst)
    entry, rule = tree.check_plan(entries, inst.plan.ndm, inst.channels)
    verdict.check(regs.get("block0_clock") is not None and regs.get("fault_clock") is not None,
                  "the first block was searched and the fault was seen")

    # Tree instance
    value = regs.get("fault_TREE_FAULT")
    want = entry | rule << ts.TREE_FAULT_RULE_SHIFT
    verdict.check(value == want, f"TREE_FAULT {value if value is None else hex(value)}, expected "
                  f"entry {entry} and rule {rule} ({want:#x})")
    verdict.check(regs.get("end3_TREE_FAULT") == want, f"TREE_FAULT at the end "
                  f"{regs.get('end3_TREE_FAULT')}")
    state = regs.get(f"end{TREE}_STATE", 0)
    verdict.check(state & (ss.STATE_MASK | ss.FAULT_MASK) ==
                  ss.STATE_FAULTED | ts.FAULT_PLAN << iso.FAULT_SHIFT,
                  f"tree instance faulted with FAULT_PLAN at the end (STATE {state:#x})")
    for tag in ("fault_BLOCK_COUNT", f"end{TREE}_BLOCK_COUNT"):
        verdict.check(regs.get(tag) == 1, f"tree instance: {tag} {regs.get(tag)}, the first "
                      f"block only")
    level = regs.get(f"end{TREE}_CAND_LEVEL")
    verdict.check(level == 0, f"tree instance: {level} candidates from its warm-up block")
    hits = regs.get("mem_rule0_hits")
    verdict.check(hits == 0, f"tree instance: {hits} bursts in its window while faulted")
    hits = regs.get("mem_rule1_hits")
    verdict.check(hits is not None and hits >= 1,
                  f"instance 0: {hits} filterbank writes in the same clocks")

    # Direct instances over the whole stream
    for other, direct in enumerate(ts.direct_instances()):
        found = iso.parse_tagged(regs, f"end{other}_queue", ts.READS)
        ts.check_direct(verdict, f"instance {other}", regs, "end", other, direct.cfg, frames,
                        model, table, found, frames)
        irq = regs.get(f"end{other}_IRQ_STATUS", 0)
        verdict.check(not irq & iso.IRQ_FAULT, f"instance {other}: no fault interrupt")
    iso.check_globals(verdict, regs, frames, "end_")


def check_mode(verdict, outdir, seed, regs):
    config, table, pulses, frames = gen.stimulus(seed)
    _, beats = ss.model_frames(seed, config, table, pulses, frames)
    logged = iso.read_cand_log(outdir)
    boundary = regs.get(f"{gen.MODE_PASSES[1]}_clock")
    if boundary is None:
        verdict.check(False, "second pass never started")
        return

    # Channel stream of each pass, with the design's first hop of the change
    streams = {}
    for name in gen.MODE_PASSES:
        first = regs.get(f"{name}_beats", 0)
        commit = regs.get(f"{name}_mode_beats")
        if commit is None:
            verdict.check(False, f"{name} pass: the mode change was never committed")
            return
        landing = channelizer.change_beat(beats, commit - first, ss.M)
        received = ts.frames_of_chan(outdir, f"chan_{name}.txt")
        changes = [channelizer.ModeChange(0, config, ss.FIRST_HOP),
                   channelizer.ModeChange(landing, config)]
        hops, result, report = checker.check_mode_changes(received, beats, config, changes,
                                                          tolerance=iso.CHANNEL_LSB,
                                                          allow_drops=False, max_tail=0)
        verdict.extend(report.errors)
        verdict.check(not report.errors, f"{name} pass: change lands at beat {landing}, first "
                      f"hops {hops}, {len(report.matched)} frames match the model")
        streams[name] = result
        verdict.check(regs.get(f"{name}_FRAME_COUNT") == result.frame_count,
                      f"{name} pass: FRAME_COUNT {regs.get(f'{name}_FRAME_COUNT')}, model "
                      f"{result.frame_count}")
    total = streams[gen.MODE_PASSES[1]].frame_count
    for name in gen.MODE_PASSES:
        for counter in ("RING_DROP_COUNT", "FRAME_DROP_COUNT"):
            value = regs.get(f"{name}_{counter}")
            verdict.check(value == 0, f"{name} pass: {counter} {value}")

    # Direct instances: both streams of each pass against the model, then the passes compared
    for index, inst in enumerate(ts.direct_instances()):
        cfg = inst.cfg
        lists = split_passes(logged.get(index, []), boundary, gen.MODE_PASSES)
        latencies = {}
        for name in gen.MODE_PASSES:
            label = f"instance {index} {name}"
            result = streams[name]
            mode_clock = regs.get(f"{name}_epoch_clock", 0)
            old_items = [item for item in lists[name] if item.rise_clock < mode_clock]
            new_items = [item for item in lists[name] if item.rise_clock >= mode_clock]
            old_blocks = regs.get(f"{name}_epoch{index}_BLOCK_COUNT")
            new_start = regs.get(f"{name}_epoch{index}_START_FRAME")
            end_blocks = regs.get(f"{name}{index}_BLOCK_COUNT")
            if None in (old_blocks, new_start, end_blocks):
                verdict.check(False, f"{label}: counters at the mode change not read")
                continue
            verdict.check(regs.get(f"{name}{index}_START_FRAME") == new_start,
                          f"{label}: F0 {new_start} from the mode change on")
            ts.check_direct(verdict, f"{label} before the mode change", regs, name, index, cfg,
                            frames, result.frames, table, [item.candidate for item in old_items],
                            total, start=0, blocks=old_blocks)
            blocks = iso.check_block_count(verdict, f"{label} after the mode change",
                                           end_blocks - old_blocks, total, cfg, new_start)
            ts.check_direct(verdict, f"{label} after the mode change", regs, name, index, cfg,
                            frames, result.frames, table, [item.candidate for item in new_items],
                            total, start=new_start, blocks=blocks)
            first_beat = regs.get(f"{name}_beats", 0)
            latencies[name] = latency_of(
                lists[name], cfg,
                lambda item, clock=mode_clock, value=new_start: value if item.rise_clock >= clock
                else 0, first_beat)
            verdict.info(f"{label}: latency in clocks from block end, counted after the mode "
                         f"change as if the stream had not changed, {latencies[name]}")
        if len(latencies) == 2:
            compare_passes(verdict, f"instance {index}", lists, latencies, gen.MODE_PASSES,
                           iso.block_clocks(cfg))

    # Tree instance: no restart on a commit of the same values, a restart on the moved state area
    steady, restart = gen.MODE_PASSES
    verdict.check(regs.get(f"{steady}_mid_START_FRAME") == 0,
                  f"tree instance: F0 {regs.get(f'{steady}_mid_START_FRAME')} after a commit of "
                  f"its active values, no restart")
    moved = gen.mode_tree(True)
    commit_beat = regs.get(f"{restart}_commit_beats", 0) - regs.get(f"{restart}_beats", 0)
    done = ss.frames_for_samples(commit_beat * channelizer.BEAT_SAMPLES)
    period = search.BLOCK * moved.cfg.nt
    edge = tree.ceil_div(done, period) * period
    middle = regs.get(f"{restart}_mid_START_FRAME")
    verdict.check(middle is not None and edge <= middle < edge + 16,
                  f"tree instance: restarted at frame {middle} by the tree field commit, within "
                  f"16 frames of its block boundary at frame {edge}")
    for name in gen.MODE_PASSES:
        ts.tree_state_ok(verdict, f"tree instance {name}", regs, name, TREE)
    start = regs.get(f"{restart}_epoch{TREE}_START_FRAME")
    end_blocks = regs.get(f"{restart}{TREE}_BLOCK_COUNT")
    old_blocks = regs.get(f"{restart}_epoch{TREE}_BLOCK_COUNT")
    verdict.check(regs.get(f"{restart}{TREE}_START_FRAME") == start and start is not None,
                  f"tree instance: F0 {start} from the mode change on")
    if None in (start, end_blocks, old_blocks):
        verdict.check(False, "tree instance: counters at the mode change not read")
        return
    blocks = iso.check_block_count(verdict, "tree instance after the mode change",
                                   end_blocks - old_blocks, total, moved.cfg, start)
    mode_clock = regs.get(f"{restart}_epoch_clock", 0)
    found = [item.candidate for item in logged.get(TREE, []) if item.rise_clock >= mode_clock]
    leaves, problem = ts.ring_leaves(outdir, "tree_ring.txt", moved, search.BLOCK * blocks)
    if leaves is None:
        verdict.check(False, f"tree instance: ring leaves unreadable, {problem}")
        return
    result = ts.tree_model(leaves, moved, blocks)
    threshold = moved.cfg.snr_thresh / (1 << search.SNR_FRAC_BITS)
    verdict.info(f"tree instance: F0 {start}, {blocks} blocks, {len(found)} design and "
                 f"{len(result.result.queued)} model candidates")
    verdict.check(len(result.result.queued) >= 1, "tree instance: model candidates to compare")
    ss.match_sets(verdict, "tree instance after the mode change", found, result.result.queued,
                  threshold)
    grown = regs.get(f"{restart}{TREE}_TREE_SAT_COUNT", 0) - \
        regs.get(f"{restart}_epoch{TREE}_TREE_SAT_COUNT", 0)
    verdict.check(grown == result.saturated, f"tree instance: TREE_SAT_COUNT grew by {grown}, "
                  f"model {result.saturated}")


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_tree_iso")
    regs = io.read_regs(outdir)
    {1: check_flood, 2: check_fault, 3: check_mode}[seed](verdict, outdir, seed, regs)
    verdict.finish()


if __name__ == "__main__":
    main()
