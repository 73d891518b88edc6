#!/usr/bin/env python3
"""Warm-up test: pulses at S/N 10 in the first block searched after the shortest warm-up."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402

INDEX = 0
SNR = 10.0
NDM = 24
WIDTH = 4

# The normalizer writes 0 for the first 2^k_n samples, so block 0 is blank, and the warm-up is
# the shortest that covers it, ceil(2^k_n / 256) + 1 blocks. Block 1 alone must then scale the
# first searched block.
NORM_LOG2 = 8
WARMUP = 2

# Top-band last samples of the pulses in rows 1 and 3 of the first searched block
ENDS = (100, 230)


def instance():
    cfg = search.SearchConfig(ndm=NDM, dm0=0, dm_step=WIDTH << search.DELAY_FRAC_BITS, nt=1, nf=2, nsk=256,
                              norm_log2=NORM_LOG2, snr_thresh=6 << 8, dump_thresh=0xFFFF, box_shift=0,
                              warmup=WARMUP, dm_tol=3, time_tol=8, width_tol=2, block_quota=16)
    return ss.Instance(cfg, ss.window_of(INDEX))


def pulses(seed, cfg):
    """Two pulses of the first searched block at trial positions that move with the seed."""
    chosen = []
    for number, end in enumerate(ENDS):
        last = WARMUP * search.BLOCK + end + (seed * 7 + number * 3) % 16
        trial = 2.2 + (NDM - 4.0) * ((seed * 0.31 + number * 0.47) % 1.0)
        delay = trial * cfg.dm_step / (1 << search.DELAY_FRAC_BITS)
        chosen.append(ss.Pulse(frame=last - WIDTH + 1, delay=delay, width=WIDTH, snr=SNR))
    return chosen


def stimulus(seed):
    inst = instance()
    config = ss.channel_config()
    table = ss.delay_table()
    chosen = pulses(seed, inst.cfg)
    frames = ss.stream_frames(WARMUP + 1, inst.cfg.nt)
    gains = ss.matched_gains(seed, config, table, chosen, frames)
    return inst, config, table, chosen, frames, gains


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    inst, config, table, chosen, frames, gains = stimulus(seed)
    for number, pulse in enumerate(chosen):
        print(f"gen: pulse {number} of {pulse.width} frames ends at frame {pulse.frame + pulse.width - 1}, "
              f"trial {ss.pulse_trial(pulse, inst.cfg):.2f}, amplitude x {gains[number]:.3f}", flush=True)
    model, beats = ss.model_frames(seed, config, table, chosen, frames, gains)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    _, _, result, count = ss.model_search(model, 0, inst.cfg, table, integer=True)
    print(f"gen: {len(beats)} beats, {count} blocks, {len(result.queued)} model candidates", flush=True)

    script = ss.channel_setup(config, table)
    script.add("mem_latency", 100, 100, 8)
    ss.write_instance(script, INDEX, inst)
    ss.commit(script, INDEX, ss.COMMIT_OK, ss.STATE_RUNNING)
    script.add("adc", "beats.txt")
    script.add("wait_adc")
    script.log(f"waiting for {count} blocks")
    script.poll(ss.inst_reg(INDEX, ss.BLOCK_COUNT), count, 0xFFFFFFFF, 200000)
    script.add("wait_clocks", 2000)
    ss.read_counters(script, INDEX)
    # Read the whole block quota of the searched block and more, so that extra candidates show
    ss.read_candidates(script, INDEX, inst.cfg.block_quota + 8)
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
