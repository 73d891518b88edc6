#!/usr/bin/env python3
"""Tree job charge at the top level: reference plans of several sizes beside direct instances."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import tree_stim as ts  # noqa: E402
from tree_stim import channelizer, io, search, ss, tree  # noqa: E402

M = 256
SNR = 20.0
TOKEN_RATE = 0xFFFF
DUMP_THRESH = 12 << 8

COMMON = dict(nsk=256, norm_log2=5, box_shift=0, warmup=2, time_tol=8, dm_tol=2, width_tol=1,
              block_quota=16, snr_thresh=8 << 8, dump_thresh=0xFFFF)


def scenario(seed):
    """Tree instances as (N_f, N_DM, N_t), and whether a direct instance dumps.

    Seeds 1 and 2 run two reference plans each beside a one-trial instance that dumps and a
    direct instance that fills the load, all four writing their filterbank rings. Seed 3 is
    the review's case at the admission limit: C = 64 and N_DM = 1,024 at N_t = 14, which
    leaves room only for three small direct instances.
    """
    if seed == 3:
        return dict(trees=((4, 1024, 14),), blocks=1, dump=False, directs=2)
    if seed == 2:
        return dict(trees=((16, 256, 6), (2, 256, 12)), blocks=2, dump=True, directs=0)
    return dict(trees=((8, 128, 4), (4, 256, 8)), blocks=3, dump=True, directs=0)


def instances(seed):
    plan_of = scenario(seed)
    table = ss.delay_table(M)
    insts = []
    for nf, ndm, nt in plan_of["trees"]:
        cfg = ts.tree_config(ndm, nt, nf, **COMMON)
        insts.append(ts.make_instance(len(insts), cfg, M, ts.reference_plan(table, nf, ts.grid_sweeps(ndm, 1)),
                                      base=ts.wide_window(len(insts))))
    dump_index = None
    if plan_of["dump"]:
        dump_index = len(insts)
        dumping = search.SearchConfig(ndm=1, dm0=32 << 8, dm_step=0, nt=1, nf=1,
                                      **dict(COMMON, dump_thresh=DUMP_THRESH, block_quota=8))
        insts.append(ts.make_instance(dump_index, dumping, M, base=ts.wide_window(dump_index)))
    for _ in range(plan_of["directs"]):
        small = search.SearchConfig(ndm=1, dm0=0, dm_step=0, nt=20, nf=16, **COMMON)
        insts.append(ts.make_instance(len(insts), small, M, base=ts.wide_window(len(insts))))
    others = sum(ts.load_of(inst, M) for inst in insts)
    nfs = (16, 8, 4, 2) if seed == 3 else (1, 2, 4, 8)
    nts = range(1, 65) if seed == 3 else range(1, 9)
    fill = ts.fill_direct(others, dict(COMMON), nfs=nfs, nts=nts)
    insts.append(ts.make_instance(len(insts), fill, M, base=ts.wide_window(len(insts))))
    return insts, table, plan_of, dump_index


def pulses(seed, dump_index, frames):
    """Pulses at the dumping instance's delay, one every 1,300 frames."""
    if dump_index is None:
        return []
    return [(dump_index, ss.Pulse(frame=frame, delay=32.0, width=8, snr=SNR))
            for frame in range(900 + 16 * seed, frames - 700, 1300)]


def stimulus(seed):
    insts, table, plan_of, dump_index = instances(seed)
    if dump_index is not None:
        dumping = insts[dump_index]
        dumping.dump_pre = 16
        dumping.dump_post = 16
        span = 8 + 32 + 1 + 32
        segments = -(-span * 4 * M // (1 << 16)) + 2
        dumping.pin_quota = segments
        dumping.token_rate = TOKEN_RATE
        dumping.token_depth = 2 * segments
    slowest = max(inst.cfg.nt for inst in insts if ts.is_tree(inst))
    frames = ss.stream_frames(plan_of["blocks"], slowest)
    run = ts.Run(insts, ss.channel_config(M), table, M, frames, 64, 16, (0.5, 0.75), dump_index)
    return run, pulses(seed, dump_index, frames)


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    run, chosen = stimulus(seed)
    plain = [pulse for _, pulse in chosen]
    gains = ss.matched_gains(seed, run.config, run.table, plain, run.frames) if plain else None
    x, y = ss.adc_stream(seed, run.config, run.table, plain, run.frames, gains=gains)
    beats = channelizer.make_beats(x, y)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    loads, total = ts.checked_loads(run.insts, M)
    print(f"gen: {len(beats.x_valid)} beats, {run.frames} frames, load {total} of {search.LOAD_LIMIT} "
          f"({100.0 * total / search.LOAD_LIMIT:.2f}% of the limit, "
          f"{100.0 * total / search.ENGINE_LOAD:.1f}% of the engine), {len(plain)} pulses", flush=True)
    ts.write_plans(outdir, run.insts)
    allowed, waits, jobs, _ = ts.allowed_clocks(run.insts, run.frames, M)
    for index, inst in enumerate(run.insts):
        cfg = inst.cfg
        blocks = ts.expected_blocks(run.frames, cfg, 0)
        kind = "direct"
        if ts.is_tree(inst):
            plan = inst.plan
            split = tree.split_jobs(plan.count, cfg.ndm)
            kind = (f"tree, R {plan.count}, {len(split)} jobs, {ts.tree_block_clocks(plan.count, cfg.ndm)} "
                    f"clocks a block, window {inst.window_size}")
        print(f"gen: instance {index}: {kind}, C {cfg.channels(M)}, N_DM {cfg.ndm}, N_t {cfg.nt}, N_f {cfg.nf}, "
              f"D_max {search.delay_max(cfg)}, load {loads[index]}, {blocks} blocks, model wait "
              f"{waits[index]:.0f}, allowed {allowed[index]}", flush=True)
    script = ts.run_script(run, loads, len(beats.x_valid), block_poll_clocks=200000,
                           dump_poll_clocks=200000 if run.dump_index is not None else 0,
                           candidates=[search.QUEUE_DEPTH if index == run.dump_index else 0
                                       for index in range(len(run.insts))])
    script.save(outdir)
    ts.save_expected(outdir, {"allowed": allowed, "waits": waits, "loads": loads})


if __name__ == "__main__":
    main()
