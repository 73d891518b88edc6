#!/usr/bin/env python3
"""Leaf shift limit test: a plan with a leaf shift of 769 faults, one at 768 runs against the model."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_tree_iso"))

import tree_iso_stim as ts  # noqa: E402
from tree_iso_stim import io, iso, search, ss, tree  # noqa: E402

TREE = 0
SNR = 16.0
FRAMES = 2200
FAULT_CLOCKS = 60000
RING_SAMPLES = 8 * search.BLOCK

# Trials of sweeps 0 to 15 samples for the pulses, and one whose sweep makes the bottom leaf
# pair's shift exactly 768 at C = 16 on the test's delay table
SWEEPS = list(range(16)) + [5482]


def tree_instance():
    inst = ts.make_tree(TREE, ts.tree_config(len(SWEEPS), 1, 16), ss.delay_table(), SWEEPS)
    if limit_entries(inst) == []:
        raise ValueError("no leaf source B at the shift limit")
    return inst


def limit_entries(inst):
    """Entries whose leaf source B has the largest shift allowed."""
    return [index for index, entry in enumerate(inst.plan.entries)
            if not entry.b.is_row and entry.shift == tree.LEAF_SHIFT_MAX]


def over_limit(inst):
    """The plan with the first entry at the limit shifted one sample further, and its index."""
    index = limit_entries(inst)[0]
    entries = list(inst.plan.entries)
    entry = entries[index]
    entries[index] = tree.Entry(entry.a, entry.b, tree.LEAF_SHIFT_MAX + 1, entry.halve,
                                entry.root, entry.row, entry.ring, entry.sweep, entry.spare)
    return index, entries


def pulses(seed):
    shift = 2 * ((seed * 3) % 8)
    return [ss.Pulse(frame=frame + shift, delay=delay, width=8, snr=SNR)
            for frame, delay in ((900, 12.0), (1150, 14.0), (1400, 10.0), (1650, 13.0),
                                 (1900, 11.0))]


def stimulus(seed):
    return ss.channel_config(), ss.delay_table(), pulses(seed), FRAMES


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    config, table, chosen, frames = stimulus(seed)
    model, beats = ss.model_frames(seed, config, table, chosen, frames)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    inst = tree_instance()
    index, entries = over_limit(inst)
    print(f"gen: {len(beats)} beats, {len(model)} frames, tree instance {ts.describe(inst)}",
          flush=True)
    print(f"gen: leaf shift 768 at entries {limit_entries(inst)}, entry {index} set to 769, "
          f"first fault {tree.check_plan(entries, inst.plan.ndm, inst.channels)}", flush=True)
    ts.write_preload(outdir, "plan_769.txt", ts.plan_pieces(inst, seed, entries))
    ts.write_preload(outdir, "fix_768.txt", [ts.entry_beat(inst, inst.plan.entries, index)])

    script = io.Script()
    script.add("mem_latency", 100, 100, 8)
    script.add("mem_load", "plan_769.txt")
    ts.configure(script, [], {TREE: inst}, config, table, irq_enable=iso.IRQ_FAULT)
    script.add("adc", "beats.txt")

    # The plan beyond the limit faults with rule 2 in the first block
    script.poll(ss.inst_reg(TREE, ss.STATE), ss.STATE_FAULTED, ss.STATE_MASK, FAULT_CLOCKS)
    script.add("mark", "fault")
    script.expect(ss.inst_reg(TREE, ss.STATE),
                  ss.STATE_FAULTED | (ts.FAULT_PLAN << iso.FAULT_SHIFT), 0x73)
    ts.read_counters(script, TREE, "pre")

    # The plan at the limit, over the state area that the faulted stream left
    script.add("mem_load", "fix_768.txt")
    script.write(ss.inst_reg(TREE, ss.CMD), ss.CMD_CLEAR)
    script.expect(ss.inst_reg(TREE, ss.STATE), ss.STATE_IDLE, 0x73)
    script.write(ss.inst_reg(TREE, ss.INST_IRQ_STATUS), iso.IRQ_FAULT)
    script.add("mem_write_log", f"{inst.state_address():x}", f"{inst.state_last():x}",
               "state_writes.txt")
    ts.commit_tree(script, TREE, inst)
    script.add("mark", "restart")

    script.add("wait_adc")
    script.add("wait_clocks", ts.FINISH_CLOCKS)
    ts.read_counters(script, TREE, "end")
    iso.read_tagged(script, TREE, f"end{TREE}_queue", ts.READS)
    iso.read_globals(script, "end_")
    ts.dump_ring(script, inst, RING_SAMPLES, "tree_ring.txt")
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
