#!/usr/bin/env python3
"""Search rate test: full input rate at admitted load with the ring writer running."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import search_stim as ss  # noqa: E402
from search_stim import channelizer, io, search  # noqa: E402

BLOCKS = 6
NSEG = 16
CHECKPOINTS = (0.5, 0.75, 0.9)
# Clocks between a checkpoint beat and its last register read
READ_CLOCKS = 400


def mix(seed):
    """Seed 1 is the one-instance worst case of the fetch review, seed 2 four instances."""
    common = dict(nsk=256, norm_log2=5, snr_thresh=0xFFFF, dump_thresh=0xFFFF, warmup=2)
    if seed % 2:
        return [search.SearchConfig(ndm=14, dm0=0, dm_step=2048, nt=1, nf=1, **common)]
    return [
        search.SearchConfig(ndm=6, dm0=0, dm_step=2048, nt=1, nf=1, **common),
        search.SearchConfig(ndm=1, dm0=200 << 8, dm_step=0, nt=1, nf=16, **common),
        search.SearchConfig(ndm=30, dm0=0, dm_step=1280, nt=2, nf=4, **common),
        search.SearchConfig(ndm=24, dm0=0, dm_step=256, nt=1, nf=8, **common),
    ]


def stimulus(seed):
    insts = [ss.Instance(cfg, ss.window_of(index)) for index, cfg in enumerate(mix(seed))]
    config = ss.channel_config()
    table = ss.delay_table()
    frames = ss.stream_frames(BLOCKS, 1)
    return insts, config, table, [], frames


def frames_at(beat):
    """Frames computed once ``beat`` beats have been accepted."""
    return ss.frames_for_samples(channelizer.BEAT_SAMPLES * beat)


def ready_blocks(frames, cfg, sk_rule):
    """Blocks ready after ``frames`` frames, with or without the closing SK window."""
    samples = frames // cfg.nt
    if sk_rule:
        closed = samples // cfg.nsk * cfg.nsk
        samples = closed
    return max((samples - search.BLOCK - search.delay_max(cfg)) // search.BLOCK + 1, 0)


def checkpoint_beats(total):
    return [int(total * fraction) for fraction in CHECKPOINTS]


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    insts, config, table, pulses, frames = stimulus(seed)
    model, beats = ss.model_frames(seed, config, table, pulses, frames)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    total = sum(search.load(inst.cfg) for inst in insts)
    print(f"gen: {len(beats)} beats, {len(insts)} instances, load {total} of {search.LOAD_LIMIT} "
          f"({100.0 * total / search.LOAD_LIMIT:.1f}%)", flush=True)

    script = ss.channel_setup(config, table)
    script.add("mem_latency", 100, 100, 0)
    script.add("chan_ready", 100, 0)
    ss.ring_setup(script, NSEG)
    for index, inst in enumerate(insts):
        ss.write_instance(script, index, inst)
        ss.commit(script, index, ss.COMMIT_OK, ss.STATE_RUNNING)
    script.add("adc", "beats.txt")
    for point, beat in enumerate(checkpoint_beats(len(beats))):
        script.add("wait_beats", beat)
        for index in range(len(insts)):
            script.read(ss.inst_reg(index, ss.BLOCK_COUNT), f"point{point}_inst{index}")
    script.add("wait_adc")
    for index, inst in enumerate(insts):
        blocks = ss.expected_blocks(frames, inst.cfg, 0)
        print(f"gen: instance {index}, load {search.load(inst.cfg)}, {blocks} blocks", flush=True)
        script.poll(ss.inst_reg(index, ss.BLOCK_COUNT), blocks, 0xFFFFFFFF, 400000)
    script.add("wait_clocks", 2000)
    for index in range(len(insts)):
        ss.read_counters(script, index)
    for name in ("RING_STATUS", "RING_DROP_COUNT", "FRAME_DROP_COUNT", "FRAME_COUNT", "IRQ_STATUS"):
        script.read(getattr(io, name), name)
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
