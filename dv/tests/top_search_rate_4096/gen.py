#!/usr/bin/env python3
"""Full-rate test at M = 4,096: four instances near the load limit with the ring writer running."""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import search_stim as ss  # noqa: E402
from search_stim import channelizer, io, search  # noqa: E402

M = 4096
BLOCKS = 6
NSEG = 16
SEG_LOG2 = 20
WINDOW_STRIDE = 0x800_0000
CHECKPOINTS = (0.3, 0.55, 0.8, 1.0)
READ_CLOCKS = 400

# Run at the memory latency for which the memory port section promises that
# ring writes keep pace, with no jitter
MEMORY_LATENCY = 100
RING_START_CLOCKS = 3000


# Let instance 3 dump: its noise peaks reach a low threshold, one candidate a
# block is kept, and each becomes a trigger of a few 1 MB segments
DUMP_INDEX = 3
DUMP_THRESH = 0x380
PIN_QUOTA = 4
TOKEN_RATE = 0xFFFF
TOKEN_DEPTH = 8


def mix():
    """Four instances with a load of 89.9% of the engine, 99.9% of the admission limit."""
    common = dict(nsk=256, norm_log2=5, snr_thresh=0xFFFF, dump_thresh=0xFFFF, warmup=2)
    dumping = dict(common, snr_thresh=DUMP_THRESH, dump_thresh=DUMP_THRESH, block_quota=1)
    return [
        search.SearchConfig(ndm=6, dm0=0, dm_step=2048, nt=1, nf=1, **common),
        search.SearchConfig(ndm=16, dm0=0, dm_step=1024, nt=1, nf=4, **common),
        search.SearchConfig(ndm=16, dm0=0, dm_step=2048, nt=1, nf=8, **common),
        search.SearchConfig(ndm=30, dm0=0, dm_step=512, nt=1, nf=16, **dumping),
    ]


def window_size(cfg):
    """The smallest window for the ring and the records, in whole 4 KB pages."""
    size = search.window_bytes(cfg.channels(M), cfg.ndm)
    return -(-size // search.PAGE_BYTES) * search.PAGE_BYTES


def stimulus():
    insts = [ss.Instance(cfg, ss.WINDOW_BASE + WINDOW_STRIDE * index, window_size(cfg))
             for index, cfg in enumerate(mix())]
    dumping = insts[DUMP_INDEX]
    dumping.pin_quota = PIN_QUOTA
    dumping.token_rate = TOKEN_RATE
    dumping.token_depth = TOKEN_DEPTH
    config = ss.channel_config(M)
    table = ss.delay_table(M)
    frames = ss.stream_frames(BLOCKS, 1)
    return insts, config, table, frames


def total_beats(frames):
    samples = ss.samples_for_frames(frames, M)
    return -(-samples // channelizer.BEAT_SAMPLES)


def frames_at(beat):
    """Frames computed once ``beat`` beats have been accepted."""
    return ss.frames_for_samples(channelizer.BEAT_SAMPLES * beat, M)


def checkpoint_beats(total):
    return [int(total * fraction) - 1 for fraction in CHECKPOINTS]


def block_clocks(cfg):
    """Engine clocks charged for one block of an instance."""
    return sum(search.job_charge(cfg, size, M) for size in search.job_sizes(cfg.ndm))


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    insts, config, table, frames = stimulus()
    beats_total = total_beats(frames)
    rng = np.random.default_rng(ss.SEED_BASE + 4096 + seed)
    count = beats_total * channelizer.BEAT_SAMPLES
    x = io.random_samples(rng, count, ss.NOISE_RMS)
    y = io.random_samples(rng, count, ss.NOISE_RMS)
    beats = channelizer.make_beats(x, y)
    print(f"gen: {len(beats.x_valid)} beats, {frames} frames at M = {M}", flush=True)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    total = sum(search.load(inst.cfg) for inst in insts)
    print(f"gen: {len(insts)} instances, load {total} of {search.LOAD_LIMIT} "
          f"({100.0 * total / search.LOAD_LIMIT:.1f}% of the limit, "
          f"{100.0 * total / search.ENGINE_LOAD:.1f}% of the engine)", flush=True)

    script = ss.channel_setup(config, table)
    script.add("mem_latency", MEMORY_LATENCY, MEMORY_LATENCY, 0)
    script.add("chan_ready", 100, 0)
    script.log(f"voltage ring of {NSEG} segments")
    script.write(io.RING_BASE_LO, ss.RING_BASE & 0xFFFFFFFF)
    script.write(io.RING_BASE_HI, ss.RING_BASE >> 32)
    script.write(io.RING_SEG, SEG_LOG2 | (NSEG << 16))
    script.write(io.RING_CTRL, ss.RING_ENABLE)
    script.poll(io.RING_STATUS, 1, 0x7, RING_START_CLOCKS)
    for index, inst in enumerate(insts):
        ss.write_instance(script, index, inst)
        ss.commit(script, index, ss.COMMIT_OK, ss.STATE_RUNNING)
    script.add("adc", "beats.txt")
    for point, beat in enumerate(checkpoint_beats(len(beats.x_valid))):
        script.add("wait_beats", beat)
        script.add("clock", f"point{point}_clock")
        for index in range(len(insts)):
            script.read(ss.inst_reg(index, ss.BLOCK_COUNT), f"point{point}_inst{index}")
        script.read(io.RING_DROP_COUNT, f"point{point}_RING_DROP_COUNT")
    script.add("wait_adc")
    for index, inst in enumerate(insts):
        blocks = ss.expected_blocks(frames, inst.cfg, 0)
        print(f"gen: instance {index}, C {inst.cfg.channels(M)}, N_DM {inst.cfg.ndm}, load "
              f"{search.load(inst.cfg)}, {block_clocks(inst.cfg):.0f} engine clocks a block, "
              f"{blocks} blocks from frame 0", flush=True)
        script.poll(ss.inst_reg(index, ss.BLOCK_COUNT), blocks, 0xFFFFFFFF, 400000)
    script.add("wait_clocks", 4000)
    for index in range(len(insts)):
        ss.read_counters(script, index)
    for name in ("RING_STATUS", "RING_DROP_COUNT", "FRAME_DROP_COUNT", "FRAME_COUNT", "IRQ_STATUS"):
        script.read(getattr(io, name), name)
    script.add("clock", "end_clock")
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
