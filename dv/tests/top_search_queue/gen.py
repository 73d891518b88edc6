#!/usr/bin/env python3
"""Candidate queue test: a full queue, counted drops, then everything popped."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402

INDEX = 1
BLOCKS = 5
QUOTA = 100
EMPTY_POPS = 3


def instance():
    """Threshold 0, so every row of every trial makes a peak, and clusters that hold one trial.

    Every trial then closes at least one candidate per block, so the block quota, well below
    N_DM, lets exactly QUOTA candidates of every live block reach the queue.
    """
    cfg = search.SearchConfig(ndm=128, dm0=0, dm_step=64, nt=1, nf=16, nsk=256, norm_log2=5,
                              snr_thresh=0, dump_thresh=0xFFFF, box_shift=0, warmup=2,
                              dm_tol=0, time_tol=0, width_tol=0, block_quota=QUOTA)
    return ss.Instance(cfg, ss.window_of(INDEX))


def stimulus(seed):
    inst = instance()
    config = ss.channel_config()
    table = ss.delay_table()
    frames = ss.stream_frames(BLOCKS, inst.cfg.nt)
    return inst, config, table, [], frames


def live_blocks(inst, blocks):
    return max(blocks - inst.cfg.warmup, 0)


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    inst, config, table, pulses, frames = stimulus(seed)
    model, beats = ss.model_frames(seed, config, table, pulses, frames)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    blocks = ss.expected_blocks(frames, inst.cfg, 0)
    offered = QUOTA * live_blocks(inst, blocks)
    print(f"gen: {len(beats)} beats, {blocks} blocks, {offered} candidates offered to the queue",
          flush=True)

    script = ss.channel_setup(config, table)
    script.add("mem_latency", 100, 100, 8)
    ss.write_instance(script, INDEX, inst)
    ss.commit(script, INDEX, ss.COMMIT_OK, ss.STATE_RUNNING)
    script.log("pop of an empty queue")
    script.write(ss.inst_reg(INDEX, ss.CAND_POP), 1)
    script.read(ss.inst_reg(INDEX, ss.CAND_LEVEL), "LEVEL_EMPTY")
    script.add("adc", "beats.txt")
    script.add("wait_adc")
    script.poll(ss.inst_reg(INDEX, ss.BLOCK_COUNT), blocks, 0xFFFFFFFF, 400000)
    script.add("wait_clocks", 2000)
    ss.read_counters(script, INDEX)
    script.read(ss.inst_reg(INDEX, ss.INST_IRQ_STATUS), "IRQ_FULL")
    ss.read_candidates(script, INDEX, search.QUEUE_DEPTH + EMPTY_POPS)
    script.read(ss.inst_reg(INDEX, ss.CAND_LEVEL), "LEVEL_AFTER")
    script.read(ss.inst_reg(INDEX, ss.QUEUE_DROP_COUNT), "QUEUE_DROP_AFTER")
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
