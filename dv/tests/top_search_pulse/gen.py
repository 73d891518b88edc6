#!/usr/bin/env python3
"""Search pulse test: dispersed pulses at S/N 10 through one instance."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402

INDEX = 0
BLOCKS = 5
PULSE_BLOCK = 4
SNR = 10.0


def instance():
    cfg = search.SearchConfig(ndm=24, dm0=0, dm_step=512, nt=1, nf=2, nsk=256, norm_log2=5,
                              snr_thresh=6 << 8, dump_thresh=0xFFFF, box_shift=0, warmup=PULSE_BLOCK,
                              dm_tol=3, time_tol=8, width_tol=2, block_quota=16)
    return ss.Instance(cfg, ss.window_of(INDEX))


def pulses(seed):
    """Two pulses in the first block after the warm-up, at fractional trials that move with the seed.

    Both lie in one block, so that neither is measured against running
    statistics that the other has raised.
    """
    first = PULSE_BLOCK * search.BLOCK + (seed * 37) % 20
    return [
        ss.Pulse(frame=first + 30, delay=(9.3 + 0.2 * (seed % 3)) * 2, width=8, snr=SNR),
        ss.Pulse(frame=first + 160, delay=(17.6 - 0.3 * (seed % 2)) * 2, width=4, snr=SNR),
    ]


def stimulus(seed):
    inst = instance()
    config = ss.channel_config()
    table = ss.delay_table()
    frames = ss.stream_frames(BLOCKS, inst.cfg.nt)
    return inst, config, table, pulses(seed), frames


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    inst, config, table, chosen, frames = stimulus(seed)
    model, beats = ss.model_frames(seed, config, table, chosen, frames)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    _, _, result, blocks = ss.model_search(model, 0, inst.cfg, table, integer=True)
    print(f"gen: {len(beats)} beats, {len(model)} frames, {blocks} blocks, "
          f"{len(result.queued)} model candidates", flush=True)
    for candidate in result.queued:
        print(f"gen: model candidate {ss.describe(candidate)}", flush=True)

    script = ss.channel_setup(config, table)
    script.add("mem_latency", 100, 100, 8)
    ss.write_instance(script, INDEX, inst)
    ss.commit(script, INDEX, ss.COMMIT_OK, ss.STATE_RUNNING)
    script.expect(ss.inst_reg(INDEX, ss.LOAD), search.load(inst.cfg))
    script.add("adc", "beats.txt")
    script.add("wait_adc")
    script.log(f"waiting for {blocks} blocks")
    script.poll(ss.inst_reg(INDEX, ss.BLOCK_COUNT), blocks, 0xFFFFFFFF, 400000)
    script.add("wait_clocks", 2000)
    ss.read_counters(script, INDEX)
    ss.read_candidates(script, INDEX, min(len(result.queued) + 8, search.QUEUE_DEPTH))
    script.read(io.FRAME_COUNT, "FRAME_COUNT")
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
