#!/usr/bin/env python3
"""Refused row test: the window fault, the quiet port, the restarted tree stream and the others."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_tree_iso"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import tree_iso_stim as ts  # noqa: E402
from tree_iso_stim import io, iso, ss  # noqa: E402

TREE = gen.TREE


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_tree_refused")
    config, table, pulses, frames = gen.stimulus(seed)
    regs = io.read_regs(outdir)
    model, _ = ss.model_frames(seed, config, table, pulses, frames)
    inst = gen.tree_instance()

    # Window fault of the first stream
    verdict.check(regs.get("fault_clock") is not None and regs.get("restart_clock") is not None,
                  "the tree instance faulted and was restarted")
    state = regs.get(f"pre{TREE}_STATE", 0)
    verdict.check(state & (ss.STATE_MASK | ss.FAULT_MASK) ==
                  ss.STATE_FAULTED | ts.FAULT_WINDOW << iso.FAULT_SHIFT,
                  f"tree instance faulted with FAULT_WINDOW (STATE {state:#x})")
    value = regs.get(f"pre{TREE}_TREE_FAULT")
    verdict.check(value == 0, f"TREE_FAULT {value} after a window fault, unchanged")
    before = regs.get(f"pre{TREE}_BLOCK_COUNT")
    verdict.check(before == 0, f"tree instance: BLOCK_COUNT {before} at the fault in its "
                  f"first block")
    hits = regs.get("mem_rule0_hits")
    verdict.check(hits == 0, f"tree instance: {hits} bursts in its window while faulted")
    hits = regs.get("mem_rule1_hits")
    verdict.check(hits is not None and hits >= 1,
                  f"instance 0: {hits} filterbank writes in the same clocks")

    # Restarted tree stream against the model, row by row
    ts.tree_state_ok(verdict, "tree instance after the restart", regs, "end", TREE)
    start = regs.get(f"end{TREE}_START_FRAME")
    count = regs.get(f"end{TREE}_BLOCK_COUNT")
    if start is None or count is None or before is None:
        verdict.check(False, "tree instance: counters not read")
    else:
        blocks = iso.check_block_count(verdict, "tree instance after the restart", count - before,
                                       frames, inst.cfg, start)
        log = ts.read_write_log(outdir, "state_writes.txt")
        ts.check_tree_stream(verdict, "tree instance after the restart", regs, outdir, inst, TREE,
                             start, blocks, "end", "tree_ring.txt", log=log,
                             sat_before=regs.get(f"pre{TREE}_TREE_SAT_COUNT", 0))

    # Direct instances over the whole stream
    for index, direct in enumerate(ts.direct_instances()):
        found = iso.parse_tagged(regs, f"end{index}_queue", ts.READS)
        ts.check_direct(verdict, f"instance {index}", regs, "end", index, direct.cfg, frames,
                        model, table, found, frames)
        irq = regs.get(f"end{index}_IRQ_STATUS", 0)
        verdict.check(not irq & iso.IRQ_FAULT, f"instance {index}: no fault interrupt")
    iso.check_globals(verdict, regs, frames, "end_")
    verdict.finish()


if __name__ == "__main__":
    main()
