#!/usr/bin/env python3
"""Refused row test: a tree plan with rows past its window, then a restart with the window fixed."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_tree_iso"))

import tree_iso_stim as ts  # noqa: E402
from tree_iso_stim import io, iso, search, ss, tree  # noqa: E402

TREE = 3
SNR = 16.0
FRAMES = 2800
FAULT_CLOCKS = 100000
RING_SAMPLES = 6 * search.BLOCK


def tree_instance():
    return ts.make_tree(TREE, ts.tree_config(32, 2, 8), ss.delay_table(), range(32))


def short_window(inst):
    """A window that ends at a 4 KB boundary before the first slot of the plan's last row."""
    last = max(entry.row for entry in inst.plan.entries if not entry.root)
    cut = inst.state_offset + (tree.SLOT_BYTES * last) // tree.STATE_ALIGN * tree.STATE_ALIGN
    if not inst.state_offset < cut < inst.size:
        raise ValueError("the plan's last row does not start past the first 4 KB of its state area")
    return cut


def outside_rows(inst, size):
    """Non-root entries whose row slot of block 0 lies past a window of ``size`` bytes."""
    return [index for index, entry in enumerate(inst.plan.entries) if not entry.root
            and inst.state_offset + tree.SLOT_BYTES * (entry.row + 1) > size]


def pulses(seed):
    shift = 2 * ((seed * 5) % 8)
    return [ss.Pulse(frame=frame + shift, delay=delay, width=8, snr=SNR)
            for frame, delay in ((450, 12.0), (800, 18.0), (1200, 14.0), (1500, 20.0),
                                 (1850, 12.0), (2100, 16.0), (2400, 14.0), (2650, 18.0))]


def stimulus(seed):
    return ss.channel_config(), ss.delay_table(), pulses(seed), FRAMES


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    config, table, chosen, frames = stimulus(seed)
    model, beats = ss.model_frames(seed, config, table, chosen, frames)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    inst = tree_instance()
    size = short_window(inst)
    outside = outside_rows(inst, size)
    print(f"gen: {len(beats)} beats, {len(model)} frames, tree instance {ts.describe(inst)}",
          flush=True)
    print(f"gen: first window {size:#x} bytes, {len(outside)} entries write rows past it, the "
          f"first is entry {outside[0]}", flush=True)
    ts.write_preload(outdir, "plan.txt", ts.plan_pieces(inst, seed))
    directs = ts.direct_instances()

    script = io.Script()
    script.add("mem_latency", 100, 100, 8)
    script.add("mem_load", "plan.txt")
    ts.configure(script, directs, {}, config, table, irq_enable=iso.IRQ_FAULT)
    ts.write_tree(script, TREE, inst, size)
    script.write(ss.inst_reg(TREE, iso.INST_IRQ_ENABLE), iso.IRQ_FAULT)
    ts.commit_tree(script, TREE, inst)
    script.add("adc", "beats.txt")

    # The first row burst past the window faults the tree instance alone
    script.poll(ss.inst_reg(TREE, ss.STATE), ss.STATE_FAULTED, ss.STATE_MASK, FAULT_CLOCKS)
    script.add("mark", "fault")
    script.expect(ss.inst_reg(TREE, ss.STATE),
                  ss.STATE_FAULTED | (ts.FAULT_WINDOW << iso.FAULT_SHIFT), 0x73)
    script.expect(ss.inst_reg(TREE, ss.INST_IRQ_STATUS), iso.IRQ_FAULT, iso.IRQ_FAULT)
    for other in range(len(directs)):
        script.expect(ss.inst_reg(other, ss.STATE), ss.STATE_RUNNING, 0x73)
    script.add("expect_irq_inst", "f", f"{1 << TREE:x}")
    script.add("wait_clocks", ts.IN_FLIGHT_CLOCKS)
    ts.quiet_rules(script, inst)
    low, high = iso.ring_region(directs[0].window_base, directs[0].cfg)
    script.add("mem_rule", iso.RULE_WRITE, 1, f"{low:x}", f"{high:x}", 0, 0, 0)
    script.add("wait_clocks", ts.STOPPED_CLOCKS)
    script.add("mem_error_clear")
    ts.read_counters(script, TREE, "pre")

    # Restart with the window that holds the whole state area
    script.write(ss.inst_reg(TREE, ss.CMD), ss.CMD_CLEAR)
    script.expect(ss.inst_reg(TREE, ss.STATE), ss.STATE_IDLE, 0x73)
    script.write(ss.inst_reg(TREE, ss.INST_IRQ_STATUS), iso.IRQ_FAULT)
    script.write(ss.inst_reg(TREE, ss.WIN_SIZE_LO), inst.size & 0xFFFFFFFF)
    script.write(ss.inst_reg(TREE, ss.WIN_SIZE_HI), inst.size >> 32)
    script.add("mem_write_log", f"{inst.state_address():x}", f"{inst.state_last():x}",
               "state_writes.txt")
    ts.commit_tree(script, TREE, inst)
    script.add("mark", "restart")
    script.add("expect_irq_inst", "f", "0")

    script.add("wait_adc")
    script.add("wait_clocks", ts.FINISH_CLOCKS)
    for index in range(TREE + 1):
        ts.read_counters(script, index, "end")
        iso.read_tagged(script, index, f"end{index}_queue", ts.READS)
    iso.read_globals(script, "end_")
    ts.dump_ring(script, inst, RING_SAMPLES, "tree_ring.txt")
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
