#!/usr/bin/env python3
"""Slow tree plan: V loses nothing, T keeps up or faults alone with the plan cause and rule 6."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import tree_stim as ts  # noqa: E402
from tree_stim import io, ss, tree  # noqa: E402


def check_slow(verdict, regs, run, saved, outdir):
    """T's outcome: running with every block searched, or faulted with the plan cause and rule 6
    at the first entry of one of its jobs. Prints the jobs that the memory port shows."""
    index = gen.TREE_INDEX
    inst = run.insts[index]
    prefix = f"inst{index}_"
    state = regs.get(prefix + "STATE")
    fault = regs.get(prefix + "TREE_FAULT")
    if state is None or fault is None:
        verdict.check(False, "T's STATE or TREE_FAULT was not read")
        return
    jobs = tree.split_jobs(inst.plan.count, inst.cfg.ndm)
    firsts = {job.first: job for job in jobs}
    mode = state & ss.STATE_MASK
    cause = (state >> ts.FAULT_SHIFT) & 0x7
    entry = fault & ts.TREE_FAULT_ENTRY_MASK
    rule = (fault >> ts.TREE_FAULT_RULE_SHIFT) & ts.TREE_FAULT_RULE_MASK
    timings, problems = ts.tree_job_timing(ts.read_traffic(verdict, outdir), inst, 0)
    for timing in timings[:12]:
        verdict.info(f"T block {timing.block} job at entry {timing.job.first}: charge {timing.job.nominal}, "
                     f"limit {timing.job.limit}, {timing.clocks} clocks seen at the memory port, "
                     f"{len(timing.row_writes)} row writes")
    if mode == ss.STATE_FAULTED:
        verdict.info(f"T faulted: cause {cause}, TREE_FAULT entry {entry} rule {rule}")
        verdict.check(cause == ts.FAULT_PLAN, f"T's fault cause {cause} is the plan cause {ts.FAULT_PLAN}")
        verdict.check(rule == tree.RULE_TIME, f"TREE_FAULT rule {rule} is rule {tree.RULE_TIME}")
        verdict.check(entry in firsts, f"TREE_FAULT entry {entry} is the first entry of a job")
        stopped = [timing for timing in timings if timing.job.first == entry]
        verdict.check(bool(stopped), f"T's stopped job at entry {entry} was seen at the memory port")
        if stopped:
            last = stopped[-1]
            verdict.info(f"T's stopped job started at clock {last.start} by its first entry read, "
                         f"limit {last.job.limit} clocks from its grant")
    else:
        verdict.check(mode == ss.STATE_RUNNING and cause == 0 and fault == 0,
                      f"T running with no fault (STATE {state:#x}, TREE_FAULT {fault:#x})")
        blocks = ts.expected_blocks(run.frames, inst.cfg, 0)
        count = regs.get(prefix + "BLOCK_COUNT")
        verdict.check(count == blocks, f"T kept up: BLOCK_COUNT {count}, expected {blocks}")
        ended = [timing for timing in timings if timing.clocks is not None]
        verdict.check(len(ended) >= blocks * len(jobs), f"T: {len(ended)} jobs seen to end at the memory port, "
                      f"{blocks * len(jobs)} expected")
        late = [timing for timing in ended if timing.clocks > timing.job.nominal]
        verdict.info(f"T: {len(late)} of {len(timings)} jobs ran past their charge at the memory port")
        ts.check_expected_candidates(verdict, regs, index, inst, saved["candidates"][index])
    verdict.extend(problems)


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_tree_slow")
    run, _, _ = gen.stimulus(seed)
    saved = ts.load_expected(verdict, outdir)
    regs = io.read_regs(outdir)
    if regs.get("final_clock") is None:
        verdict.check(False, "the script did not reach its end")
        verdict.finish()
    verdict.info(f"run of {regs.get('final_clock')} clocks")

    loads, _ = ts.checked_loads(run.insts, gen.M, fill=False)
    for index in range(len(run.insts)):
        verdict.check(regs.get(f"inst{index}_LOAD") == loads[index],
                      f"instance {index}: LOAD {regs.get(f'inst{index}_LOAD')}, expected {loads[index]}")
    ts.check_globals(verdict, regs, run)

    # V loses nothing: every block at the block rate, no fault, every candidate of the model
    small = gen.DIRECT_INDEX
    points = [f"point{point}" for point in range(len(run.checkpoints))] + ["end"]
    ts.check_block_rate(verdict, regs, run.insts, run.frames, gen.M, points, saved["allowed"], saved["waits"],
                        skip=(gen.TREE_INDEX,))
    ts.check_running(verdict, regs, small, run.insts[small])
    ts.check_expected_candidates(verdict, regs, small, run.insts[small], saved["candidates"][small],
                                 saved["pulses"][small])
    check_slow(verdict, regs, run, saved, outdir)
    verdict.finish()


if __name__ == "__main__":
    main()
