#!/usr/bin/env python3
"""Search pulse test: dispersed pulses at S/N 10 through one instance."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402

INDEX = 0
WARMUP = 8
SNR = 10.0
NDM = 24

# Grid step (samples x 2^8) and pulse widths in frames of each seed, one
# pulse a block after the warm-up. A search resolves the DM of a pulse only
# when one trial moves the bottom of the band by more than the pulse lasts,
# so each grid steps by twice the narrowest width of its seed, up to the
# specification's largest step of 8 samples. Seeds 1 to 4 cover the widths 1
# to 16, and seeds 11 and 12 the widths 32 to 128, which last longer than
# that step.
PLANS = {
    1: (512, (1, 1, 1, 1, 1)),
    2: (1024, (2, 2, 2, 2, 2)),
    3: (2048, (4, 8, 4, 8, 4)),
    4: (2048, (16, 8, 16, 4, 16)),
    11: (2048, (32, 64, 128)),
    12: (2048, (128, 64, 32)),
}

# Take a normalizer time constant of 256 samples, twice the widest pulse, and
# a warm-up of eight time constants, so that the start of the normalizer has
# settled before the first pulse
NORM_LOG2 = 8


def instance(seed):
    cfg = search.SearchConfig(ndm=NDM, dm0=0, dm_step=PLANS[seed][0], nt=1, nf=2, nsk=256, norm_log2=NORM_LOG2,
                              snr_thresh=6 << 8, dump_thresh=0xFFFF, box_shift=0, warmup=WARMUP,
                              dm_tol=3, time_tol=8, width_tol=2, block_quota=16)
    return ss.Instance(cfg, ss.window_of(INDEX))


def pulses(seed, cfg):
    """One pulse in each block after the warm-up.

    Each pulse ends near the middle of its block, so that a pulse of 128
    frames still lies inside the block, and its trial position steps over
    the grid with a fraction that moves with the seed and the block.
    """
    chosen = []
    for number, width in enumerate(PLANS[seed][1]):
        block = WARMUP + number
        end = block * search.BLOCK + 150 + (seed * 37 + number * 11) % 40
        trial = 1.3 + (NDM - 3.0) * ((number * 0.23 + seed * 0.17) % 1.0)
        delay = trial * cfg.dm_step / (1 << search.DELAY_FRAC_BITS) * cfg.nt
        chosen.append(ss.Pulse(frame=end - width + 1, delay=delay, width=width, snr=SNR))
    return chosen


def blocks(seed):
    return WARMUP + len(PLANS[seed][1])


def stimulus(seed):
    inst = instance(seed)
    config = ss.channel_config()
    table = ss.delay_table()
    frames = ss.stream_frames(blocks(seed), inst.cfg.nt)
    return inst, config, table, pulses(seed, inst.cfg), frames


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    inst, config, table, chosen, frames = stimulus(seed)
    print(f"gen: seed {seed}, DMSTEP {inst.cfg.dm_step}, {len(chosen)} pulses of widths "
          f"{[pulse.width for pulse in chosen]}", flush=True)
    model, beats = ss.model_frames(seed, config, table, chosen, frames)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    _, _, result, count = ss.model_search(model, 0, inst.cfg, table, integer=True)
    print(f"gen: {len(beats)} beats, {len(model)} frames, {count} blocks, "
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
    script.log(f"waiting for {count} blocks")
    script.poll(ss.inst_reg(INDEX, ss.BLOCK_COUNT), count, 0xFFFFFFFF, 400000)
    script.add("wait_clocks", 2000)
    ss.read_counters(script, INDEX)
    ss.read_candidates(script, INDEX, min(len(result.queued) + 8, search.QUEUE_DEPTH))
    script.read(io.FRAME_COUNT, "FRAME_COUNT")
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
