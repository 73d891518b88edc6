#!/usr/bin/env python3
"""Slow tree plan beside a small direct instance: the direct instance must lose nothing."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import tree_stim as ts  # noqa: E402
from tree_stim import io, search, ss, tree  # noqa: E402

M = 256
TREE_INDEX = 0
DIRECT_INDEX = 1
NSEG = 32
SEG_LOG2 = 16
SNR = 16.0

COMMON = dict(nsk=256, norm_log2=5, box_shift=0, warmup=2, time_tol=8, dm_tol=2, width_tol=1,
              block_quota=16, snr_thresh=8 << 8, dump_thresh=0xFFFF)


def scenario(seed):
    """Seed 1 is the review's case: every entry reads the row the entry before it wrote, 4,500
    rows and 1,024 roots at N_t = 15, 84% of the engine. Seed 2 chains every eighth entry of
    1,000 rows and 64 roots at N_t = 16, 15% of the engine, so that its jobs run late but, at
    up to four times their charge, fit the engine."""
    if seed == 2:
        return dict(rows=1000, ndm=64, nt=16, chain=8, frames=2 * 256 * 16 + 900)
    return dict(rows=4500, ndm=1024, nt=15, chain=1, frames=256 * 15 + 2200)


def slow_plan(channels, rows, ndm, chain):
    """A legal plan whose entry k reads the row of entry k - 1 when k is a multiple of chain.

    Every sum is halved, so no row saturates. The other entries add two leaves. Each root adds
    the last row and a leaf, with sweep 0.
    """
    entries = []
    for k in range(rows):
        leaf_b = tree.leaf((k + 1) % channels)
        if k > 0 and k % chain == 0:
            source_a = tree.row(k - 1, 0)
        else:
            source_a = tree.leaf(k % channels)
        entries.append(tree.Entry(source_a, leaf_b, k % 128, halve=True, row=k, ring=0))
    for d in range(ndm):
        entries.append(tree.Entry(tree.row(rows - 1 - d % chain, 0), tree.leaf(d % channels), d % 512,
                                  halve=True, root=True, sweep=0))
    return tree.Plan(entries, channels, [0] * ndm, rows, 1)


def instances(seed):
    """T searches the slow plan at C = 256, V is a one-trial direct instance at C = 16."""
    plan_of = scenario(seed)
    cfg = ts.tree_config(plan_of["ndm"], plan_of["nt"], 1, **COMMON)
    plan = slow_plan(M, plan_of["rows"], plan_of["ndm"], plan_of["chain"])
    name = "every entry chained" if plan_of["chain"] == 1 else f"every {plan_of['chain']}th entry chained"
    slow = ts.make_instance(TREE_INDEX, cfg, M, plan, name, base=ts.wide_window(TREE_INDEX))
    small = search.SearchConfig(ndm=1, dm0=8 << 8, dm_step=0, nt=1, nf=16, **COMMON)
    return [slow, ts.make_instance(DIRECT_INDEX, small, M, base=ts.wide_window(DIRECT_INDEX))], plan_of


def pulses(seed):
    """Pulses at V's single trial, one every few blocks of V."""
    frames = range(1500 + 16 * seed, scenario(seed)["frames"] - 800, 1100)
    return [(DIRECT_INDEX, ss.Pulse(frame=frame, delay=8.0, width=4, snr=SNR)) for frame in frames]


def limit_clocks(inst):
    """Function of (block, job) giving a tree job's clocks at its four-times limit."""
    def clocks(block, job):
        return job.limit + 1
    return clocks


def late_clocks(inst):
    """Function of (block, job) giving a tree job's clocks from its start just below its limit,
    less the model's 150 clocks from a grant on an idle engine to the job's start."""
    def clocks(block, job):
        return job.limit - 400
    return clocks


def stimulus(seed):
    insts, plan_of = instances(seed)
    config = ss.channel_config(M)
    table = ss.delay_table(M)
    run = ts.Run(insts, config, table, M, plan_of["frames"], NSEG, SEG_LOG2, (0.3, 0.45, 0.6, 0.75, 0.9))
    return run, pulses(seed), plan_of


def model_run(seed):
    run, chosen, plan_of = stimulus(seed)
    plain = [pulse for _, pulse in chosen]
    gains = ss.matched_gains(seed, run.config, run.table, plain, run.frames)
    model, beats = ss.model_frames(seed, run.config, run.table, plain, run.frames, gains=gains)
    return run, chosen, plan_of, model, beats


def allowed(run, seed):
    """V's allowed wait with T's jobs at the clocks they may take: to the limit in seed 1, where
    T faults, and just below it in seed 2, where every job pays late."""
    clocks = limit_clocks if seed == 1 else late_clocks
    slow = run.insts[TREE_INDEX]
    allowed_list, waits, jobs, result = ts.allowed_clocks(run.insts, run.frames, M, {TREE_INDEX: clocks(slow)})

    # One job of T at its limit in place of its charge
    longest = max(job.limit for job in tree.split_jobs(slow.plan.count, slow.cfg.ndm))
    allowed_list[DIRECT_INDEX] += int(longest - jobs[TREE_INDEX])
    return allowed_list, waits, result


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    run, chosen, plan_of, model, beats = model_run(seed)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    loads, total = ts.checked_loads(run.insts, M, fill=False)
    slow = run.insts[TREE_INDEX]
    plan = slow.plan
    fault = tree.check_plan(plan.entries, plan.ndm, plan.channels)
    if fault:
        raise SystemExit(f"gen: the slow plan breaks rule {fault[1]} at entry {fault[0]}")
    print(f"gen: {len(beats)} beats, {run.frames} frames, load {total} ({100.0 * total / search.ENGINE_LOAD:.1f}% "
          f"of the engine), T load {loads[TREE_INDEX]}, V load {loads[DIRECT_INDEX]}", flush=True)
    print(f"gen: T plan {slow.name}: {plan.count} entries, "
          f"{len(tree.split_jobs(plan.count, plan.ndm))} jobs a block, window {slow.window_size}", flush=True)
    ts.write_plans(outdir, run.insts)
    allowed_list, waits, result = allowed(run, seed)
    print(f"gen: model with T's jobs at their limit: {len(result.faults)} faults, V's longest wait "
          f"{waits[DIRECT_INDEX]:.0f} clocks, allowed {allowed_list[DIRECT_INDEX]}", flush=True)

    saved = {"allowed": allowed_list, "waits": waits, "loads": loads, "candidates": [], "pulses": []}
    counts = []
    for index, inst in enumerate(run.insts):
        blocks = ts.expected_blocks(run.frames, inst.cfg, 0)
        expected = ts.model_candidates(model, inst, 0, blocks, run.table)
        counts.append(len(expected) + 8)
        saved["candidates"].append([ts.candidate_record(item) for item in expected])
        saved["pulses"].append([ss.pulse_sample(pulse, inst.cfg, 0) for owner, pulse in chosen if owner == index])
        print(f"gen: instance {index}: {blocks} blocks, {len(expected)} model candidates", flush=True)
        for sample in saved["pulses"][index]:
            hits = [item for item in expected if abs(item.sample - sample) <= max(1 << item.width_log2, 2)]
            if not hits:
                raise SystemExit(f"gen: the model misses the pulse of instance {index} at sample {sample}")

    # T may fault, so its block count is not polled. The run waits instead until T's last
    # block could have ended with every job at its four-times limit, but at most 150,000 clocks,
    # which a block that keeps its charge needs in neither seed.
    ready = ts.ready_beats(slow.cfg, 0, ts.expected_blocks(run.frames, slow.cfg, 0), M)[-1]
    worst = sum(job.limit for job in tree.split_jobs(plan.count, plan.ndm))
    settle = min(max(0, ready + worst - len(beats)), 150000)
    print(f"gen: T's last block ready at beat {ready}, its jobs take at most {worst} clocks, "
          f"{settle} clocks of wait after the input", flush=True)
    script = ts.run_script(run, loads, len(beats), block_poll_clocks=80000, candidates=counts,
                           stop_reads=(TREE_INDEX,), settle_clocks=settle)
    script.save(outdir)
    ts.save_expected(outdir, saved)


if __name__ == "__main__":
    main()
