#!/usr/bin/env python3
"""Boxcar history test: record prefetches behind unanswered write-backs, with delayed responses."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402

# Instance X runs one long job while instance Y's blocks queue up, after which Y's short
# jobs run back to back, and each record is prefetched soon after its write-back
X = 0
Y = 1
BLOCKS = 7
SNR = 16.0
WRITE_LATENCY = 1000


def instances():
    x = search.SearchConfig(ndm=56, dm0=0, dm_step=64, nt=4, nf=1, nsk=256, norm_log2=5,
                            snr_thresh=0xFFFF, dump_thresh=0xFFFF, warmup=2)
    y = search.SearchConfig(ndm=2, dm0=20 << 8, dm_step=8 << 8, nt=1, nf=16, nsk=256,
                            norm_log2=5, snr_thresh=7 << 8, dump_thresh=0xFFFF, warmup=2,
                            dm_tol=1, time_tol=8, width_tol=2, block_quota=16)
    return [ss.Instance(x, ss.window_of(X)), ss.Instance(y, ss.window_of(Y))]


def pulses(seed):
    """Pulses in Y's blocks 4 and 6, which wait behind X's job, at Y's two trials."""
    shift = (seed * 11) % 40
    return [
        ss.Pulse(frame=4 * search.BLOCK + 70 + shift, delay=20.0, width=8, snr=SNR),
        ss.Pulse(frame=6 * search.BLOCK + 100 + shift, delay=28.0, width=8, snr=SNR),
    ]


def stimulus(seed):
    config = ss.channel_config()
    table = ss.delay_table()
    frames = ss.stream_frames(BLOCKS, 1)
    return instances(), config, table, pulses(seed), frames


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    insts, config, table, chosen, frames = stimulus(seed)
    model, beats = ss.model_frames(seed, config, table, chosen, frames)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    y = insts[Y].cfg
    blocks = ss.expected_blocks(frames, y, 0)
    _, _, result, _ = ss.model_search(model, 0, y, table, integer=True, blocks=blocks)
    print(f"gen: {len(beats)} beats, load {sum(search.load(inst.cfg) for inst in insts)}, "
          f"Y {blocks} blocks, model candidates {[ss.describe(item) for item in result.queued]}",
          flush=True)

    script = ss.channel_setup(config, table)
    script.add("mem_latency", 100, WRITE_LATENCY, 0)
    for index, inst in enumerate(insts):
        ss.write_instance(script, index, inst)
        ss.commit(script, index, ss.COMMIT_OK, ss.STATE_RUNNING)
    script.add("adc", "beats.txt")
    script.add("wait_adc")
    script.poll(ss.inst_reg(Y, ss.BLOCK_COUNT), blocks, 0xFFFFFFFF, 400000)
    script.add("wait_clocks", 4 * WRITE_LATENCY)
    for index in range(len(insts)):
        ss.read_counters(script, index)
    ss.read_candidates(script, Y, min(len(result.queued) + 8, search.QUEUE_DEPTH))
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
