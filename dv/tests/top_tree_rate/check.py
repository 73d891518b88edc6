#!/usr/bin/env python3
"""Full-rate tree test: drops, faults, block rate, candidates and dumps against the model."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import tree_stim as ts  # noqa: E402
from tree_stim import io  # noqa: E402


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_tree_rate")
    run, _ = gen.stimulus(seed)
    saved = ts.load_expected(verdict, outdir)
    regs = io.read_regs(outdir)
    if regs.get("final_clock") is None:
        verdict.check(False, "the script did not reach its end")
        verdict.finish()
    verdict.info(f"run of {regs.get('final_clock')} clocks at M = {run.m}")

    # Loads from the test's formulas, cross-checked against the model in gen
    loads, total = ts.checked_loads(run.insts, run.m)
    verdict.check(loads == saved["loads"], f"loads {loads} as generated")
    for index in range(len(run.insts)):
        verdict.check(regs.get(f"inst{index}_LOAD") == loads[index],
                      f"instance {index}: LOAD {regs.get(f'inst{index}_LOAD')}, expected {loads[index]}")
        if index not in saved["late"]:
            verdict.check(regs.get(f"inst{index}_START_FRAME") == 0,
                          f"instance {index}: START_FRAME {regs.get(f'inst{index}_START_FRAME')}, expected 0")
    verdict.info(f"load sum {total}, {100.0 * total / ts.search.LOAD_LIMIT:.2f}% of LOAD_LIMIT")

    ts.check_globals(verdict, regs, run)
    points = [f"point{point}" for point in range(len(run.checkpoints))] + ["end"]
    ts.check_block_rate(verdict, regs, run.insts, run.frames, run.m, points, saved["allowed"], saved["waits"])
    found = {}
    for index, inst in enumerate(run.insts):
        ts.check_running(verdict, regs, index, inst)
        records, samples = saved["candidates"][index], saved["pulses"][index]
        if index in saved["late"]:
            start = regs.get(f"inst{index}_START_FRAME", 0)
            verdict.info(f"instance {index}: started at frame {start} once the mode was in force")
            blocks = ts.expected_blocks(run.frames, inst.cfg, start)
            records = [ts.candidate_record(item)
                       for item in ts.model_search_saved(outdir, start, inst.cfg, inst.plan, blocks)]
            samples = [(frame + width - 1 - start) // inst.cfg.nt
                       for owner, (frame, width) in zip(saved["pulse_owners"], saved["pulse_frames"])
                       if owner == index]
        found[index] = ts.check_expected_candidates(verdict, regs, index, inst, records, samples)
        if ts.is_tree(inst):
            verdict.info(f"instance {index}: TREE_SAT_COUNT {regs.get(f'inst{index}_TREE_SAT_COUNT')}")
    ts.check_dump_counts(verdict, regs, outdir, run, found[run.dump_index])
    verdict.finish()


if __name__ == "__main__":
    main()
