#!/usr/bin/env python3
"""Search test of four instances at once, each with its own integration, grid and threshold."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402

# Blocks searched by an instance with N_t = 2, and the tail after them in its samples. An
# instance with N_t = 1 searches 2 BLOCKS + 1 blocks and has twice the tail, so every D_max
# must exceed its own tail for the block count not to depend on the SK window rule.
BLOCKS = 3
TAIL = 8
SNR = 16.0


def instances():
    """Configurations whose loads sum to about 85% of the limit."""
    common = dict(nsk=256, norm_log2=5, dump_thresh=0xFFFF, box_shift=0, time_tol=8)
    configs = [
        search.SearchConfig(ndm=8, dm0=0, dm_step=768, nt=1, nf=2, snr_thresh=7 << 8, warmup=2,
                            dm_tol=3, width_tol=2, block_quota=16, **common),
        search.SearchConfig(ndm=8, dm0=256, dm_step=512, nt=2, nf=1, snr_thresh=(13 << 8) // 2,
                            warmup=2, dm_tol=2, width_tol=1, block_quota=8, **common),
        search.SearchConfig(ndm=12, dm0=1024, dm_step=512, nt=1, nf=4, snr_thresh=(15 << 8) // 2,
                            warmup=2, dm_tol=4, width_tol=2, block_quota=12, **common),
        search.SearchConfig(ndm=20, dm0=0, dm_step=256, nt=2, nf=8, snr_thresh=6 << 8, warmup=2,
                            dm_tol=3, width_tol=3, block_quota=16, **common),
    ]
    return [ss.Instance(cfg, ss.window_of(index)) for index, cfg in enumerate(configs)]


def pulses(seed):
    shift = 2 * ((seed * 13) % 16)
    return [
        ss.Pulse(frame=1060 + shift, delay=12.0, width=8, snr=SNR),
        ss.Pulse(frame=1300 + shift, delay=22.0, width=8, snr=SNR),
    ]


def stimulus(seed):
    config = ss.channel_config()
    table = ss.delay_table()
    frames = 2 * (search.BLOCK * (BLOCKS + 1) + TAIL)
    return instances(), config, table, pulses(seed), frames


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    insts, config, table, chosen, frames = stimulus(seed)
    model, beats = ss.model_frames(seed, config, table, chosen, frames)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    print(f"gen: {len(beats)} beats, {len(model)} frames, load sum "
          f"{sum(search.load(inst.cfg) for inst in insts)} of {search.LOAD_LIMIT}", flush=True)

    script = ss.channel_setup(config, table)
    script.add("mem_latency", 100, 100, 8)
    for index, inst in enumerate(insts):
        ss.write_instance(script, index, inst)
        ss.commit(script, index, ss.COMMIT_OK, ss.STATE_RUNNING)
        script.expect(ss.inst_reg(index, ss.LOAD), search.load(inst.cfg))
    script.add("adc", "beats.txt")
    script.add("wait_adc")
    counts = []
    for index, inst in enumerate(insts):
        blocks = ss.expected_blocks(frames, inst.cfg, 0)
        _, _, result, _ = ss.model_search(model, 0, inst.cfg, table, integer=True, blocks=blocks)
        counts.append(len(result.queued))
        print(f"gen: instance {index}, {blocks} blocks, {len(result.queued)} model candidates",
              flush=True)
        for candidate in result.queued:
            print(f"gen:   {ss.describe(candidate)}", flush=True)
        script.poll(ss.inst_reg(index, ss.BLOCK_COUNT), blocks, 0xFFFFFFFF, 400000)
    script.add("wait_clocks", 2000)
    for index in range(len(insts)):
        ss.read_counters(script, index)
        ss.read_candidates(script, index, min(counts[index] + 8, search.QUEUE_DEPTH))
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
