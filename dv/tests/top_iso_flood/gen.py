#!/usr/bin/env python3
"""Flood isolation test: one instance at 100 times its candidate quota, three searching pulses."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import iso_stim as iso  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402

FRAMES = 1600
SNR = 16.0
FLOOD = 3
FLOOD_QUOTA = 1
WATCH_TAIL = 30000
READS = 16
PASSES = ("quiet", "flood")


def instances(flood):
    """Three pulse searches and the flood instance, whose threshold passes every noise peak."""
    common = dict(nsk=256, norm_log2=5, dump_thresh=0xFFFF, box_shift=0, time_tol=8, warmup=1)
    configs = [
        search.SearchConfig(ndm=8, dm0=0, dm_step=768, nt=1, nf=2, snr_thresh=7 << 8,
                            dm_tol=3, width_tol=2, block_quota=16, **common),
        search.SearchConfig(ndm=8, dm0=256, dm_step=512, nt=2, nf=1, snr_thresh=(13 << 8) // 2,
                            dm_tol=2, width_tol=1, block_quota=8, **common),
        search.SearchConfig(ndm=12, dm0=1024, dm_step=512, nt=1, nf=4, snr_thresh=(15 << 8) // 2,
                            dm_tol=4, width_tol=2, block_quota=12, **common),
        search.SearchConfig(ndm=48, dm0=0, dm_step=256, nt=1, nf=16,
                            snr_thresh=1 if flood else 0xFFFF, nsk=256, norm_log2=5,
                            dump_thresh=0xFFFF, box_shift=0, warmup=1, dm_tol=0, time_tol=0,
                            width_tol=0, block_quota=FLOOD_QUOTA),
    ]
    return [ss.Instance(cfg, ss.window_of(index)) for index, cfg in enumerate(configs)]


def pulses(seed):
    shift = 2 * ((seed * 7) % 16)
    return [ss.Pulse(frame=frame + shift, delay=12.0 + 2 * (k % 5), width=8, snr=SNR)
            for k, frame in enumerate((560, 700, 830, 960, 1100, 1230, 1360))]


def stimulus(seed):
    return ss.channel_config(), ss.delay_table(), pulses(seed), FRAMES


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    config, table, chosen, frames = stimulus(seed)
    model, beats = ss.model_frames(seed, config, table, chosen, frames)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    flood = instances(True)[FLOOD].cfg
    loads = [search.load(inst.cfg) for inst in instances(True)]
    print(f"gen: {len(beats)} beats, {len(model)} frames, load sum {sum(loads)} of "
          f"{search.LOAD_LIMIT}", flush=True)
    blocks = ss.expected_blocks(frames, flood, 0)
    _, _, result, _ = ss.model_search(model, 0, flood, table, integer=True, blocks=blocks)
    live = max(blocks - flood.warmup, 1)
    print(f"gen: flood instance, {len(result.candidates)} model candidates in {live} live blocks, "
          f"{len(result.candidates) / live / FLOOD_QUOTA:.0f} times its quota of {FLOOD_QUOTA}",
          flush=True)

    script = io.Script()
    for name in PASSES:
        insts = instances(name == "flood")
        script.log(f"{name} pass")
        if name != PASSES[0]:
            script.add("reset", 64)
        script.add("mark", name)
        script.add("mem_latency", 100, 100, 8)
        iso.configure(script, insts, config, table, irq_enable=iso.IRQ_CAND)
        script.write(ss.inst_reg(FLOOD, iso.INST_IRQ_ENABLE), 0)
        script.add("adc", "beats.txt")
        script.add("cand_watch", "7", len(beats) + WATCH_TAIL)
        for index in range(len(insts)):
            iso.read_counters(script, index, name)
        iso.read_tagged(script, FLOOD, f"{name}{FLOOD}_queue", READS)
        iso.read_globals(script, name + "_")
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
