#!/usr/bin/env python3
"""Tree reference size test: two dispersed pulses on the reference plan of C = 1,024 and N_DM = 2,048."""

import os
import sys
from dataclasses import dataclass

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_search_pulse"))

import tree_stim as ts  # noqa: E402
from tree_stim import io, search, ss  # noqa: E402

INDEX = 0
M = 1024
NF = 1
NDM = 2048
STEP = 1
SNR = 20.0
NORM_LOG2 = 6
WARMUP = 2
READS = 40

# Size code field of CHAN_ACTIVE, and the frame at which the stream is expected to start, which
# the check reads back
ACTIVE_CODE = 0x7
START_FRAME = 0

# Samples after the last searched block
TAIL = 16

# Pulses of whole samples at the top of the band, at trial positions whose sweeps lie below
# 256 samples, so that their trials leave warm-up after W + 1 blocks, and offsets of their rows
# in that block. Seed 1 gives them two samples, and seed 2 one sample, the width for which a
# trial moves the bottom of the band by the pulse's width
WIDTH_SAMPLES = {1: 2, 2: 1}
TRIALS = {1: (40.3, 200.6), 2: (40.3, 200.6)}
OFFSETS = (190, 60)
SEARCHED = 1


@dataclass
class Stimulus:
    inst: object
    config: object
    table: object
    pulses: list
    trials: list
    blocks: int
    frames: int
    gains: list
    nt: int


def smallest_nt(plan):
    """Smallest N_t whose load the admission rule takes, from the model's load."""
    for nt in range(1, search.MAX_NT + 1):
        if plan.load(nt, M) <= search.LOAD_LIMIT:
            return nt
    raise SystemExit("gen: no N_t admits the plan")


def instance():
    table = search.unit_table(M)
    plan = ts.reference_plan(table, NF, ts.grid_sweeps(NDM, STEP))
    nt = smallest_nt(plan)
    cfg = search.SearchConfig(ndm=NDM, dm0=0, dm_step=STEP << search.DELAY_FRAC_BITS, nt=nt, nf=NF, nsk=256,
                              norm_log2=NORM_LOG2, snr_thresh=6 << 8, dump_thresh=0xFFFF, box_shift=0,
                              warmup=WARMUP, dm_tol=3, time_tol=8, width_tol=2, block_quota=16)
    inst = ts.make_instance(INDEX, cfg, M, plan)
    if ts.load_of(inst, M) != ts.model_load(inst, M):
        raise SystemExit(f"gen: load {ts.load_of(inst, M)} differs from the model's {ts.model_load(inst, M)}")
    return inst


def bottom_sweep(inst, trial):
    """Delay of the plan's bottom channel, in samples, of a fractional trial."""
    sweeps = inst.plan.root_sweeps()
    low = int(trial)
    return sweeps[low] + (sweeps[low + 1] - sweeps[low]) * (trial - low)


def place_pulses(seed, inst):
    """Pulses whose rows at their own trials lie in the first block that those trials search."""
    nt = inst.cfg.nt
    warmups = ts.warmup_of(inst)
    trials = list(TRIALS[seed])
    block = int(max(warmups[int(trial) + 1] for trial in trials))
    pulses = []
    ends = []
    for number, trial in enumerate(trials):
        sweep = int(round(bottom_sweep(inst, trial)))
        end = search.BLOCK * block + OFFSETS[number] - sweep
        if end < search.BLOCK * WARMUP:
            raise SystemExit(f"gen: pulse {number} ends at {end}, inside the warm-up")
        width = WIDTH_SAMPLES[seed] * nt
        frame_end = START_FRAME + end * nt + nt - 1
        pulses.append(ss.Pulse(frame=frame_end - width + 1, delay=trial * STEP * nt, width=width, snr=SNR))
        ends.append(end)
    if abs(ends[0] - ends[1]) < 128:
        raise SystemExit(f"gen: pulses end at {ends}, too close")
    return pulses, trials, block + SEARCHED


def stimulus(seed):
    inst = instance()
    nt = inst.cfg.nt
    config = ss.channel_config(M)
    table = search.unit_table(M)
    pulses, trials, blocks = place_pulses(seed, inst)
    frames = START_FRAME + (search.BLOCK * blocks + TAIL) * nt
    gains = ss.matched_gains(seed, config, table, pulses, frames)
    return Stimulus(inst, config, table, pulses, trials, blocks, frames, gains, nt)


def model_stream(stim, seed):
    """Channelizer frames of the model's stream and the beats that the design receives."""
    x, y = ss.adc_stream(seed, stim.config, stim.table, stim.pulses, stim.frames, gains=stim.gains)
    beats = ss.channelizer.make_beats(x, y)
    return ts.model_stream(beats, stim.config), beats


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    stim = stimulus(seed)
    inst = stim.inst
    plan = inst.plan
    print(f"gen: seed {seed}: {ts.describe(inst, M)}", flush=True)
    print(f"gen: block of {64 * stim.nt * M} clocks, charge {ts.tree_block_clocks(plan.count, plan.ndm)} "
          f"clocks, state area at {inst.state_address():#x}", flush=True)
    print(f"gen: {stim.blocks} blocks, {stim.frames} frames, trials {[round(t, 2) for t in stim.trials]} searched "
          f"from block {stim.blocks - SEARCHED}", flush=True)
    for number, pulse in enumerate(stim.pulses):
        print(f"gen: pulse {number} of width {pulse.width} frames ends at frame {pulse.frame + pulse.width - 1}, "
              f"trial {stim.trials[number]:.2f}, amplitude x {stim.gains[number]:.3f} for S/N {pulse.snr:.0f}",
              flush=True)
    _, beats = model_stream(stim, seed)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)

    # Plan, and whatever the state area held before, which no defined read returns
    count = ts.write_preload(os.path.join(outdir, "preload.txt"), ts.plan_pieces(inst, seed))
    print(f"gen: {len(beats)} beats, {count} preload beats", flush=True)

    # Commit once CHAN_ACTIVE shows M, and log every record write
    script = ss.channel_setup(stim.config, stim.table)
    script.add("mem_latency", 100, 100, 8)
    script.add("mem_load", "preload.txt")
    low, high = ts.record_range(inst)
    script.add("mem_write_log", f"{low:x}", f"{high:x}", "records.txt")
    ts.write_instance(script, INDEX, inst)
    script.add("adc", "beats.txt")
    script.poll(io.CHAN_ACTIVE, ss.channelizer.size_code(M), ACTIVE_CODE, 64 * M)
    ts.commit(script, INDEX, inst, M)
    script.add("wait_adc")
    script.log(f"waiting for {stim.blocks} blocks")

    # The last block's jobs start once its samples are in, and take up to its charge
    script.poll(ss.inst_reg(INDEX, ss.BLOCK_COUNT), stim.blocks, 0xFFFFFFFF,
                2 * ts.tree_block_clocks(plan.count, plan.ndm))
    script.add("wait_clocks", ts.SETTLE_CLOCKS)
    ts.read_counters(script, INDEX, "inst0_")
    ts.dump_ring(script, inst, search.BLOCK * stim.blocks + search.TILE, "ring.txt")
    ts.read_candidates(script, INDEX, "cand0", READS)
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
