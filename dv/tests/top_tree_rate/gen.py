#!/usr/bin/env python3
"""Full-rate tree test: two tree instances beside two direct instances at the load limit."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import tree_stim as ts  # noqa: E402
from tree_stim import io, search, ss  # noqa: E402

SNR = 20.0
DUMP_INDEX = 2
TOKEN_RATE = 0xFFFF

COMMON = dict(nsk=256, norm_log2=5, box_shift=0, warmup=2, time_tol=8, dm_tol=2, width_tol=1,
              block_quota=16, snr_thresh=8 << 8, dump_thresh=0xFFFF)


def scenario(seed):
    """Sizes of each seed: seed 1 at M = 256, seed 2 at M = 4,096.

    Returns (M, blocks of the slowest tree instance, tree instances as (N_f, N_DM, N_t),
    N_f of the dumping instance, its delay in samples, ring NSEG and SEG_LOG2, checkpoints).
    """
    if seed == 2:
        return dict(m=4096, blocks=4, trees=((16, 256, 1), (16, 512, 1)), dump_nf=16, dump_delay=24,
                    nseg=32, seg_log2=20, points=(0.62, 0.75, 0.87), fill_nfs=(4, 2, 8))
    return dict(m=256, blocks=8, trees=((16, 64, 2), (8, 128, 4)), dump_nf=1, dump_delay=32,
                nseg=64, seg_log2=16, points=(0.45, 0.52, 0.59, 0.66, 0.73, 0.80, 0.87, 0.94), fill_nfs=(1, 2, 4))


def instances(seed):
    """Instances 0 and 1 search with reference tree plans, 2 is a one-trial direct instance that
    dumps, and 3 is a direct instance whose delay fills the load to just below the limit."""
    plan_of = scenario(seed)
    m = plan_of["m"]
    table = ss.delay_table(m)
    insts = []
    for index, (nf, ndm, nt) in enumerate(plan_of["trees"]):
        cfg = ts.tree_config(ndm, nt, nf, **COMMON)
        insts.append(ts.make_instance(index, cfg, m, ts.reference_plan(table, nf, ts.grid_sweeps(ndm, 1)),
                                      base=ts.wide_window(index)))
    dump_thresh = (12 << 8)
    dumping = search.SearchConfig(ndm=1, dm0=plan_of["dump_delay"] << 8, dm_step=0, nt=1, nf=plan_of["dump_nf"],
                                  **dict(COMMON, dump_thresh=dump_thresh, block_quota=8))
    insts.append(ts.make_instance(DUMP_INDEX, dumping, m, base=ts.wide_window(DUMP_INDEX)))
    others = sum(ts.load_of(inst, m) for inst in insts)
    fill = ts.fill_direct(others, dict(COMMON), nfs=plan_of["fill_nfs"], nts=range(1, 9),
                          ndms=range(1, 65))
    insts.append(ts.make_instance(3, fill, m, base=ts.wide_window(3)))
    return insts, table, plan_of


def late_instances(run):
    """Tree instances whose plan's channel count does not suit M = 256, the M after reset."""
    return tuple(index for index, inst in enumerate(run.insts)
                 if ts.is_tree(inst) and inst.plan.channels != 256 // inst.cfg.nf)


def trial_frames(inst, position):
    """Pulse delay in frames at u = 1 for a fractional trial position of an instance."""
    cfg = inst.cfg
    if ts.is_tree(inst):
        return position * cfg.nt
    return (cfg.dm0 + position * cfg.dm_step) / (1 << search.DELAY_FRAC_BITS) * cfg.nt


def pulses(seed, insts, plan_of):
    """(instance, pulse) pairs: tree pulses in searched blocks, one-trial pulses that dump.

    A tree pulse is placed by its instance sample and trial position. Trial d of a reference
    plan sweeps d samples from the top of the band to u = 1, so its delay is d N_t frames.
    """
    chosen = []
    if seed == 2:
        tree_pulses = ((0, 820, 40.3), (1, 900, 150.6), (1, 980, 20.4))
        dump_frames = (560, 840)
    else:
        tree_pulses = ((0, 2100, 20.3), (0, 3400, 45.6), (1, 1300, 30.4), (1, 1900, 100.7))
        dump_frames = (1040, 2440, 3840, 5240, 6640)
    for index, sample, position in tree_pulses:
        inst = insts[index]
        width = 2 * inst.cfg.nt
        frame = sample * inst.cfg.nt + 16 * seed
        chosen.append((index, ss.Pulse(frame=frame, delay=trial_frames(inst, position), width=width, snr=SNR)))
    for frame in dump_frames:
        chosen.append((DUMP_INDEX, ss.Pulse(frame=frame + 16 * seed, delay=trial_frames(insts[DUMP_INDEX], 0),
                                            width=8, snr=SNR)))
    return chosen


def dump_settings(plan_of, inst):
    """Pre and post frames, pin quota and token depth of the dumping instance."""
    pre, post = 16, 16
    span = 8 + trial_frames(inst, 0) + 1 + pre + post
    segments = -(-int(span) * 4 * plan_of["m"] // (1 << plan_of["seg_log2"])) + 2
    return pre, post, segments, 2 * segments


def stimulus(seed):
    insts, table, plan_of = instances(seed)
    dumping = insts[DUMP_INDEX]
    pre, post, quota, depth = dump_settings(plan_of, dumping)
    dumping.dump_pre = pre
    dumping.dump_post = post
    dumping.pin_quota = quota
    dumping.token_rate = TOKEN_RATE
    dumping.token_depth = depth
    config = ss.channel_config(plan_of["m"])
    slowest = max(inst.cfg.nt for inst in insts if ts.is_tree(inst))
    frames = ss.stream_frames(plan_of["blocks"], slowest)
    run = ts.Run(insts, config, table, plan_of["m"], frames, plan_of["nseg"], plan_of["seg_log2"],
                 plan_of["points"], DUMP_INDEX)
    return run, pulses(seed, insts, plan_of)


def model_run(seed):
    """The run, its pulses, model frames and ADC beats, every pulse at its matched-filter S/N."""
    run, chosen = stimulus(seed)
    plain = [pulse for _, pulse in chosen]
    gains = ss.matched_gains(seed, run.config, run.table, plain, run.frames)
    model, beats = ss.model_frames(seed, run.config, run.table, plain, run.frames, gains=gains)
    return run, chosen, model, beats


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    run, chosen, model, beats = model_run(seed)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    loads, total = ts.checked_loads(run.insts, run.m)
    print(f"gen: M {run.m}, {len(beats)} beats, {run.frames} frames, load {total} of {search.LOAD_LIMIT} "
          f"({100.0 * total / search.LOAD_LIMIT:.2f}% of the limit, "
          f"{100.0 * total / search.ENGINE_LOAD:.1f}% of the engine)", flush=True)
    lines = ts.write_plans(outdir, run.insts)
    print(f"gen: {lines} plan beats preloaded", flush=True)
    allowed, waits, jobs, _ = ts.allowed_clocks(run.insts, run.frames, run.m)

    counts = []
    saved = {"allowed": allowed, "waits": waits, "loads": loads, "candidates": [], "pulses": []}
    for index, inst in enumerate(run.insts):
        cfg = inst.cfg
        blocks = ts.expected_blocks(run.frames, cfg, 0)
        expected = ts.model_candidates(model, inst, 0, blocks, run.table)
        counts.append(len(expected) + 8)
        saved["candidates"].append([ts.candidate_record(item) for item in expected])
        saved["pulses"].append([ss.pulse_sample(pulse, cfg, 0) for owner, pulse in chosen if owner == index])
        kind = "direct"
        if ts.is_tree(inst):
            plan = inst.plan
            kind = (f"tree, R {plan.count}, {len(ts.tree.split_jobs(plan.count, cfg.ndm))} jobs, "
                    f"{ts.tree_block_clocks(plan.count, cfg.ndm)} clocks a block, window {inst.window_size}")
        print(f"gen: instance {index}: {kind}, C {cfg.channels(run.m)}, N_DM {cfg.ndm}, N_t {cfg.nt}, "
              f"D_max {search.delay_max(cfg)}, load {loads[index]}, {blocks} blocks, model wait "
              f"{waits[index]:.0f}, longest job {jobs[index]:.0f}, allowed {allowed[index]} clocks, "
              f"{len(expected)} model candidates", flush=True)
        for number, pulse in [(number, pulse) for number, (owner, pulse) in enumerate(chosen) if owner == index]:
            sample = ss.pulse_sample(pulse, cfg, 0)
            hits = [item for item in expected if abs(item.sample - sample) <= max(1 << item.width_log2, 2)]
            hits.sort(key=lambda item: -item.snr)
            if not hits:
                raise SystemExit(f"gen: the model misses pulse {number} of instance {index} at sample {sample}")
            print(f"gen: instance {index} pulse {number} at sample {sample}: model "
                  f"{ss.describe(hits[0])}", flush=True)

    # At M = 4,096 the tree instances start once CHAN_ACTIVE shows the mode, so the check
    # takes their model from their START_FRAME, and their block counts are not polled
    late = late_instances(run)
    saved["late"] = list(late)
    saved["pulse_frames"] = [[pulse.frame, pulse.width] for owner, pulse in chosen]
    saved["pulse_owners"] = [owner for owner, pulse in chosen]
    settle = max([allowed[index] for index in late], default=0)
    if late:
        ts.save_power(outdir, model)
    beat_count = len(beats)
    script = ts.run_script(run, loads, beat_count, block_poll_clocks=60000, dump_poll_clocks=200000,
                           candidates=counts, stop_reads=late, settle_clocks=settle, late=late)
    script.save(outdir)
    ts.save_expected(outdir, saved)


if __name__ == "__main__":
    main()
