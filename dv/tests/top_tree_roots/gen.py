#!/usr/bin/env python3
"""Tree roots test: a tree instance with several root jobs a block and its records logged."""

import os
import sys
from dataclasses import dataclass

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import tree_stim as ts  # noqa: E402
from tree_stim import io, search, ss, tree  # noqa: E402

INDEX = 0
M = 256
NT = 4
SNR = 20.0
WIDTH = NT
TAIL = 16
SEARCHED = 3
READS = 64


@dataclass(frozen=True)
class Setup:
    """Channels and trials of a seed, the largest that admission takes at N_t = 4 and M = 256."""

    nf: int
    ndm: int


SETUPS = {
    1: Setup(4, 256),
    2: Setup(8, 320),
}


@dataclass
class Stimulus:
    setup: Setup
    inst: object
    config: object
    table: object
    pulses: list
    trials: list
    blocks: int
    frames: int


def instance(setup):
    cfg = search.SearchConfig(ndm=setup.ndm, dm0=0, dm_step=1 << search.DELAY_FRAC_BITS, nt=NT, nf=setup.nf,
                              nsk=256, norm_log2=6, snr_thresh=int(5.5 * 256), dump_thresh=0xFFFF,
                              box_shift=0, warmup=2, dm_tol=3, time_tol=8, width_tol=2, block_quota=32)
    return ts.make_instance(INDEX, cfg, M, ts.reference_plan(search.unit_table(M), setup.nf,
                                                     ts.grid_sweeps(setup.ndm, 1)))


def root_trials(inst):
    """Trials of each job's roots, in job order."""
    plan = inst.plan
    return [job.trials(plan.count, plan.ndm) for job in tree.split_jobs(plan.count, plan.ndm) if job.roots]


def place_pulses(seed, inst):
    """One pulse in the middle of every root job's trials, each in its own row of the searched blocks."""
    first = int(max(ts.warmup_of(inst)))
    pulses = []
    trials = []
    sweeps = inst.plan.root_sweeps()
    for number, group in enumerate(root_trials(inst)):
        trial = group[len(group) // 2] + 0.1 + 0.15 * ((seed + number) % 4)
        block = first + number % SEARCHED
        row = (number // SEARCHED) * 2 + 1
        end = search.BLOCK * block + search.ROW * row + 20 - sweeps[int(trial)]
        frame_end = end * NT + (seed + number) % NT
        pulses.append(ss.Pulse(frame=frame_end - WIDTH + 1, delay=trial * NT, width=WIDTH, snr=SNR))
        trials.append(trial)
    return pulses, trials, first + SEARCHED


def stimulus(seed):
    setup = SETUPS[seed]
    inst = instance(setup)
    config = ss.channel_config(M)
    table = search.unit_table(M)
    pulses, trials, blocks = place_pulses(seed, inst)
    frames = (search.BLOCK * blocks + TAIL) * NT
    return Stimulus(setup, inst, config, table, pulses, trials, blocks, frames)


def model_stream(stim, seed):
    x, y = ss.adc_stream(seed, stim.config, stim.table, stim.pulses, stim.frames)
    beats = ss.channelizer.make_beats(x, y)
    return ts.model_stream(beats, stim.config), beats


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    stim = stimulus(seed)
    inst = stim.inst
    plan = inst.plan
    jobs = tree.split_jobs(plan.count, plan.ndm)
    print(f"gen: seed {seed}: {ts.describe(inst, M)}", flush=True)
    print(f"gen: jobs (first entry, entries, roots): {[(job.first, job.count, job.roots) for job in jobs]}",
          flush=True)
    print(f"gen: {stim.blocks} blocks, pulses at trials {[round(trial, 2) for trial in stim.trials]}",
          flush=True)
    _, beats = model_stream(stim, seed)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)

    # Plan, and whatever the state area held before, which no defined read returns
    count = ts.write_preload(os.path.join(outdir, "preload.txt"), ts.plan_pieces(inst, seed))
    print(f"gen: {len(beats)} beats, {count} preload beats", flush=True)

    script = ss.channel_setup(stim.config, stim.table)
    script.add("mem_latency", 100, 100, 8)
    script.add("mem_load", "preload.txt")
    low, high = ts.record_range(inst)
    script.add("mem_write_log", f"{low:x}", f"{high:x}", "records.txt")
    ts.write_instance(script, INDEX, inst)
    ts.commit(script, INDEX, inst, M)
    script.add("adc", "beats.txt")
    script.add("wait_adc")
    script.log(f"waiting for {stim.blocks} blocks")
    script.poll(ss.inst_reg(INDEX, ss.BLOCK_COUNT), stim.blocks, 0xFFFFFFFF, 400000)
    script.add("wait_clocks", ts.SETTLE_CLOCKS)
    ts.read_counters(script, INDEX, "inst0_")
    ts.dump_ring(script, inst, search.BLOCK * stim.blocks + search.TILE, "ring.txt")
    ts.read_candidates(script, INDEX, "cand0", READS)
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
