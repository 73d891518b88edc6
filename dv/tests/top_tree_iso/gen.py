#!/usr/bin/env python3
"""Tree isolation test: a flooded, a faulting and a restarted tree instance beside direct ones."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import tree_iso_stim as ts  # noqa: E402
from tree_iso_stim import channelizer, io, iso, search, ss, tree  # noqa: E402

TREE = 3
SNR = 16.0
WATCH_TAIL = 30000

# Seed 1: flood passes
FLOOD_FRAMES = 2600
FLOOD_QUOTA = 1
FLOOD_PASSES = ("quiet", "flood")

# Seed 2: a plan broken in memory after the first block
FAULT_FRAMES = 2000
FIRST_BLOCK_CLOCKS = 120000
FAULT_CLOCKS = 80000

# Seed 3: a tree field commit, then a mode change to the same channel count
MODE_FRAMES = 2400
RESTART_FRAME = 560
MODE_FRAME = 1100
MODE_PASSES = ("steady", "restart")
NEW_EPOCH = 2
EPOCH_SHIFT = 8
EPOCH_CLOCKS = 20000
SETTLE_CLOCKS = 3000


def flood_tree(flood):
    """Tree instance 3 of seed 1, whose threshold passes every noise peak in the flood pass."""
    cfg = ts.tree_config(64, 2, 16, snr_thresh=1 if flood else 0xFFFF, block_quota=FLOOD_QUOTA,
                         dm_tol=0, time_tol=0, width_tol=0)
    return ts.make_tree(TREE, cfg, ss.delay_table(), range(64))


def fault_tree():
    return ts.make_tree(TREE, ts.tree_config(32, 2, 8), ss.delay_table(), range(32))


def mode_tree(moved=False):
    """Tree instance 3 of seed 3, with its state area moved past the first one when moved.

    Both placements have the window that holds both state areas, so that the restart commit
    changes a tree field only.
    """
    inst = ts.make_tree(TREE, ts.tree_config(16, 1, 16), ss.delay_table(), range(16))
    step = tree.ceil_div(inst.plan.state_bytes, tree.STATE_ALIGN) * tree.STATE_ALIGN
    inst.size += step
    if moved:
        inst.state_offset += step
    return inst


def bad_entry(inst):
    """A state-row entry whose shift is made one past its source ring (rule 3), and the plan."""
    entries = list(inst.plan.entries)
    chosen = [index for index, entry in enumerate(entries)
              if not entry.root and entry.b.is_row and entry.b.ring <= 4]
    index = chosen[len(chosen) // 2]
    entry = entries[index]
    entries[index] = tree.Entry(entry.a, entry.b, search.BLOCK * (entry.b.slots - 1) + 1,
                                entry.halve, entry.root, entry.row, entry.ring, entry.sweep,
                                entry.spare)
    return index, entries


def pulses(seed):
    shift = 2 * ((seed * 7) % 8)
    if seed == 1:
        frames = (560, 700, 830, 960, 1100, 1230, 1360, 1600, 1850, 2100)
        return [ss.Pulse(frame=frame + shift, delay=12.0 + 2 * (k % 5), width=8, snr=SNR)
                for k, frame in enumerate(frames)]
    if seed == 2:
        return [ss.Pulse(frame=frame + shift, delay=delay, width=8, snr=SNR)
                for frame, delay in ((420, 12.0), (760, 20.0), (1100, 16.0), (1450, 12.0),
                                     (1750, 18.0))]
    return [ss.Pulse(frame=frame + shift, delay=delay, width=8, snr=SNR)
            for frame, delay in ((380, 12.0), (470, 14.0), (1700, 12.0), (1900, 14.0),
                                 (2150, 10.0))]


def frames_of(seed):
    return {1: FLOOD_FRAMES, 2: FAULT_FRAMES, 3: MODE_FRAMES}[seed]


def stimulus(seed):
    return ss.channel_config(), ss.delay_table(), pulses(seed), frames_of(seed)


def mid_hop(frame):
    """An ADC beat in the middle of the hop row after frame ``frame`` ends."""
    per_hop = channelizer.hop_beats(ss.M)
    return iso.beat_of_frame_end(frame) // per_hop * per_hop + per_hop // 2


def flood_script(outdir, seed, config, table, beats):
    flood = flood_tree(True)
    print(f"gen: tree instance {ts.describe(flood)}", flush=True)
    loads = [search.load(inst.cfg) for inst in ts.direct_instances()] + [flood.load()]
    print(f"gen: loads {loads}, sum {sum(loads)} of {search.LOAD_LIMIT}", flush=True)
    ts.write_preload(outdir, "plan.txt", ts.plan_pieces(flood, seed))
    script = io.Script()
    for name in FLOOD_PASSES:
        inst = flood_tree(name == "flood")
        script.log(f"{name} pass")
        if name != FLOOD_PASSES[0]:
            script.add("reset", 64)
        script.add("mark", name)
        script.add("mem_latency", 100, 100, 8)
        script.add("mem_load", "plan.txt")
        ts.configure(script, ts.direct_instances(), {TREE: inst}, config, table,
                     irq_enable=iso.IRQ_CAND)
        script.write(ss.inst_reg(TREE, iso.INST_IRQ_ENABLE), 0)
        script.add("adc", "beats.txt")
        script.add("cand_watch", "7", len(beats) + WATCH_TAIL)
        for index in range(TREE + 1):
            ts.read_counters(script, index, name)
        iso.read_tagged(script, TREE, f"{name}{TREE}_queue", ts.READS)
        iso.read_globals(script, name + "_")
    return script


def fault_script(outdir, seed, config, table, beats):
    inst = fault_tree()
    index, entries = bad_entry(inst)
    expected = tree.check_plan(entries, inst.plan.ndm, inst.channels)
    print(f"gen: tree instance {ts.describe(inst)}, entry {index} broken after the first block, "
          f"first fault {expected}", flush=True)
    ts.write_preload(outdir, "plan.txt", ts.plan_pieces(inst, seed))
    ts.write_preload(outdir, "patch.txt", [ts.entry_beat(inst, entries, index)])
    directs = ts.direct_instances()
    script = io.Script()
    script.add("mem_latency", 100, 100, 8)
    script.add("mem_load", "plan.txt")
    ts.configure(script, directs, {TREE: inst}, config, table, irq_enable=iso.IRQ_FAULT)
    script.add("adc", "beats.txt")

    # Break the plan once the first block has been searched
    script.poll(ss.inst_reg(TREE, ss.BLOCK_COUNT), 1, 0xFFFFFFFF, FIRST_BLOCK_CLOCKS)
    script.add("mark", "block0")
    script.add("mem_load", "patch.txt")
    script.poll(ss.inst_reg(TREE, ss.STATE), ss.STATE_FAULTED, ss.STATE_MASK, FAULT_CLOCKS)
    script.add("mark", "fault")
    script.expect(ss.inst_reg(TREE, ss.STATE),
                  ss.STATE_FAULTED | (ts.FAULT_PLAN << iso.FAULT_SHIFT), 0x73)
    script.expect(ss.inst_reg(TREE, ss.INST_IRQ_STATUS), iso.IRQ_FAULT, iso.IRQ_FAULT)
    script.read(ss.inst_reg(TREE, ts.TREE_FAULT), "fault_TREE_FAULT")
    script.read(ss.inst_reg(TREE, ss.BLOCK_COUNT), "fault_BLOCK_COUNT")
    for other in range(len(directs)):
        script.expect(ss.inst_reg(other, ss.STATE), ss.STATE_RUNNING, 0x73)
        script.expect(ss.inst_reg(other, ss.INST_IRQ_STATUS), 0, iso.IRQ_FAULT)
    script.add("expect_irq_inst", "f", f"{1 << TREE:x}")

    # Once its issued bursts have completed, the faulted instance makes none at all
    script.add("wait_clocks", ts.IN_FLIGHT_CLOCKS)
    ts.quiet_rules(script, inst)
    low, high = iso.ring_region(directs[0].window_base, directs[0].cfg)
    script.add("mem_rule", iso.RULE_WRITE, 1, f"{low:x}", f"{high:x}", 0, 0, 0)
    script.add("wait_clocks", ts.STOPPED_CLOCKS)
    script.add("mem_error_clear")

    script.add("wait_adc")
    script.add("wait_clocks", ts.FINISH_CLOCKS)
    for other in range(TREE + 1):
        ts.read_counters(script, other, "end")
        iso.read_tagged(script, other, f"end{other}_queue", ts.READS)
    iso.read_globals(script, "end_")
    return script


def mode_script(outdir, seed, config, table, beats):
    inst = mode_tree()
    moved = mode_tree(True)
    print(f"gen: tree instance {ts.describe(inst)}, state area moved to "
          f"{moved.state_offset:#x} by the restart commit", flush=True)
    loads = [search.load(item.cfg) for item in ts.direct_instances()] + [inst.load()]
    print(f"gen: loads {loads}, sum {sum(loads)} of {search.LOAD_LIMIT}", flush=True)
    ts.write_preload(outdir, "plan.txt", ts.plan_pieces(moved, seed) + ts.plan_pieces(inst, seed + 1))
    restart_beat = mid_hop(RESTART_FRAME)
    mode_beat = mid_hop(MODE_FRAME)
    script = io.Script()
    for name in MODE_PASSES:
        script.log(f"{name} pass")
        if name != MODE_PASSES[0]:
            script.add("reset", 64)
        script.add("mark", name)
        script.add("chan_record", f"chan_{name}.txt")
        script.add("mem_latency", 100, 100, 8)
        script.add("mem_load", "plan.txt")
        ts.configure(script, ts.direct_instances(), {TREE: inst}, config, table,
                     irq_enable=iso.IRQ_CAND)
        script.add("adc", "beats.txt")

        # Tree commit: the moved state area restarts the stream, the same values do not
        script.add("wait_phase", len(beats), restart_beat)
        script.add("mark", f"{name}_commit")
        ts.write_tree(script, TREE, moved if name == "restart" else inst)
        ss.commit(script, TREE, ss.COMMIT_OK, ss.STATE_RUNNING)
        script.add("cand_watch", "f", 24 * 1024)
        script.read(ss.inst_reg(TREE, ss.START_FRAME), f"{name}_mid_START_FRAME")

        # Mode change to the same mode, which keeps the plan's channel count
        script.add("wait_phase", len(beats), mode_beat)
        script.add("mark", f"{name}_mode")
        script.write(io.CHAN_MODE, channelizer.size_code(ss.M))
        script.write(io.CHAN_COMMIT, 1)
        script.poll(io.CHAN_STATUS, NEW_EPOCH << EPOCH_SHIFT, 0xFF << EPOCH_SHIFT, EPOCH_CLOCKS)
        script.expect(io.CHAN_STATUS, 0, io.STATUS_REFUSED)
        script.add("mark", f"{name}_epoch")
        script.add("cand_watch", "f", SETTLE_CLOCKS)
        for index in range(TREE + 1):
            for tag, offset in (("BLOCK_COUNT", ss.BLOCK_COUNT), ("START_FRAME", ss.START_FRAME),
                                ("TREE_SAT_COUNT", ts.TREE_SAT_COUNT)):
                script.read(ss.inst_reg(index, offset), f"{name}_epoch{index}_{tag}")
        script.add("cand_watch", "f", len(beats) - mode_beat + WATCH_TAIL)
        for index in range(TREE + 1):
            ts.read_counters(script, index, name)
        iso.read_globals(script, name + "_")
    script.add("chan_record", "chan_tail.txt")
    ts.dump_ring(script, moved, search.BLOCK * 8, "tree_ring.txt")
    return script


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    config, table, chosen, frames = stimulus(seed)
    model, beats = ss.model_frames(seed, config, table, chosen, frames)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    print(f"gen: seed {seed}, {len(beats)} beats, {len(model)} frames", flush=True)
    build = {1: flood_script, 2: fault_script, 3: mode_script}[seed]
    script = build(outdir, seed, config, table, beats)
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
