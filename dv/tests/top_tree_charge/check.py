#!/usr/bin/env python3
"""Tree job charge: engine clocks per block within the nominal charges, seen at the memory port."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import tree_stim as ts  # noqa: E402
from tree_stim import io, tree  # noqa: E402


def per_entry(timings, rows_only):
    """Clocks per entry of whole jobs of rows only, or of roots only, leaving out K_block."""
    clocks = 0
    entries = 0
    for timing in timings:
        job = timing.job
        if timing.clocks is None or (job.roots == 0) != rows_only or (not rows_only and job.rows):
            continue
        clocks += timing.clocks - (tree.K_BLOCK if job.first_of_block else 0)
        entries += job.count
    return (clocks / entries if entries else None), entries


def check_charges(verdict, index, inst, timings, problems, blocks):
    """Every whole block of the instance within the sum of its jobs' nominal charges."""
    verdict.extend([f"instance {index}: {text}" for text in problems])
    plan = inst.plan
    jobs = tree.split_jobs(plan.count, inst.cfg.ndm)
    for timing in timings:
        job = timing.job
        spent = "not seen to end" if timing.clocks is None else f"{timing.clocks} clocks"
        entries = "" if timing.clocks is None else \
            f", {(timing.clocks - (tree.K_BLOCK if job.first_of_block else 0)) / job.count:.1f} a entry"
        verdict.info(f"instance {index} block {timing.block} job at entry {job.first}: {job.rows} rows, "
                     f"{job.roots} roots, charge {job.nominal}, {spent}{entries}")
    whole = 0
    worst = 0.0
    for block in range(blocks):
        mine = [timing for timing in timings if timing.block == block]
        if len(mine) != len(jobs) or any(timing.clocks is None for timing in mine):
            verdict.info(f"instance {index} block {block}: {len(mine)} of {len(jobs)} jobs seen whole")
            continue
        whole += 1
        spent = sum(timing.clocks for timing in mine)
        charged = sum(timing.job.nominal for timing in mine)
        worst = max(worst, spent / charged)
        verdict.check(spent <= charged, f"instance {index} block {block}: {spent} engine clocks against "
                      f"{charged} charged ({spent / charged:.3f})")
    verdict.check(whole >= 1, f"instance {index}: {whole} whole blocks measured")
    rows, row_entries = per_entry(timings, True)
    roots, root_entries = per_entry(timings, False)
    if rows is not None:
        verdict.info(f"instance {index}: {rows:.1f} clocks a row entry over {row_entries} entries of jobs of "
                     f"rows only, K_row {tree.K_ROW}")
    if roots is not None:
        verdict.info(f"instance {index}: {roots:.1f} clocks a root entry over {root_entries} entries of jobs of "
                     f"roots only, K_root {tree.K_ROOT}")
    verdict.info(f"instance {index}: worst block at {worst:.3f} of its charge")


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_tree_charge")
    run, _ = gen.stimulus(seed)
    saved = ts.load_expected(verdict, outdir)
    regs = io.read_regs(outdir)
    if regs.get("final_clock") is None:
        verdict.check(False, "the script did not reach its end")
        verdict.finish()
    verdict.info(f"run of {regs.get('final_clock')} clocks")
    loads, total = ts.checked_loads(run.insts, gen.M)
    for index in range(len(run.insts)):
        verdict.check(regs.get(f"inst{index}_LOAD") == loads[index],
                      f"instance {index}: LOAD {regs.get(f'inst{index}_LOAD')}, expected {loads[index]}")
    verdict.info(f"load sum {total}, {100.0 * total / ts.search.LOAD_LIMIT:.2f}% of LOAD_LIMIT")
    ts.check_globals(verdict, regs, run)
    points = [f"point{point}" for point in range(len(run.checkpoints))] + ["end"]
    ts.check_block_rate(verdict, regs, run.insts, run.frames, gen.M, points, saved["allowed"], saved["waits"])
    for index, inst in enumerate(run.insts):
        ts.check_running(verdict, regs, index, inst)

    bursts = ts.read_traffic(verdict, outdir)
    for index, area in ts.tree_areas(run.insts).items():
        inst = run.insts[index]
        timings, problems = ts.tree_job_timing(bursts, inst, area)
        check_charges(verdict, index, inst, timings, problems, ts.expected_blocks(run.frames, inst.cfg, 0))

    if run.dump_index is not None:
        found, _ = ts.ss.parse_candidates(regs, run.dump_index, ts.search.QUEUE_DEPTH)
        found = [item for item in found if any(item.words)]
        ts.check_dump_counts(verdict, regs, outdir, run, found)
    verdict.finish()


if __name__ == "__main__":
    main()
