#!/usr/bin/env python3
"""Leaf shift limit test: rule 2 at the right entry, then every row and candidate at the limit."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_tree_iso"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import tree_iso_stim as ts  # noqa: E402
from tree_iso_stim import io, iso, search, ss, tree  # noqa: E402

TREE = gen.TREE


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_tree_leaf_shift")
    _, _, _, frames = gen.stimulus(seed)
    regs = io.read_regs(outdir)
    inst = gen.tree_instance()
    index, entries = gen.over_limit(inst)
    entry, rule = tree.check_plan(entries, inst.plan.ndm, inst.channels)
    verdict.check(rule == tree.RULE_LEAF_SHIFT and entry == index,
                  f"the model faults the plan at entry {entry} with rule {rule}")
    verdict.check(tree.check_plan(inst.plan.entries, inst.plan.ndm, inst.channels) is None,
                  "the model accepts the plan at the limit")

    # Plan with a leaf shift of 769
    verdict.check(regs.get("fault_clock") is not None and regs.get("restart_clock") is not None,
                  "the tree instance faulted and was restarted")
    state = regs.get(f"pre{TREE}_STATE", 0)
    verdict.check(state & (ss.STATE_MASK | ss.FAULT_MASK) ==
                  ss.STATE_FAULTED | ts.FAULT_PLAN << iso.FAULT_SHIFT,
                  f"plan at 769: faulted with FAULT_PLAN (STATE {state:#x})")
    want = entry | rule << ts.TREE_FAULT_RULE_SHIFT
    value = regs.get(f"pre{TREE}_TREE_FAULT")
    verdict.check(value == want, f"plan at 769: TREE_FAULT {value if value is None else hex(value)}, "
                  f"expected entry {entry} and rule {rule} ({want:#x})")
    before = regs.get(f"pre{TREE}_BLOCK_COUNT")
    verdict.check(before == 0, f"plan at 769: BLOCK_COUNT {before}, no block searched")

    # Plan at 768 from its own F0, over the rows the faulted stream left
    ts.tree_state_ok(verdict, "plan at 768", regs, "end", TREE, fault=want)
    start = regs.get(f"end{TREE}_START_FRAME")
    count = regs.get(f"end{TREE}_BLOCK_COUNT")
    if start is None or count is None or before is None:
        verdict.check(False, "plan at 768: counters not read")
        verdict.finish()
        return
    blocks = iso.check_block_count(verdict, "plan at 768", count - before, frames, inst.cfg, start)
    early = tree.ceil_div(tree.LEAF_SHIFT_MAX, search.BLOCK)
    verdict.check(blocks > early, f"plan at 768: {blocks} blocks, of which the first {early} read "
                  f"leaf samples before the stream's start")
    log = ts.read_write_log(outdir, "state_writes.txt")
    ts.check_tree_stream(verdict, "plan at 768", regs, outdir, inst, TREE, start, blocks, "end",
                         "tree_ring.txt", log=log,
                         sat_before=regs.get(f"pre{TREE}_TREE_SAT_COUNT", 0))
    for counter in ("RING_DROP_COUNT", "FRAME_DROP_COUNT"):
        verdict.check(regs.get(f"end_{counter}") == 0, f"{counter} {regs.get(f'end_{counter}')}")
    verdict.finish()


if __name__ == "__main__":
    main()
