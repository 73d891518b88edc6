#!/usr/bin/env python3
"""Mode change isolation test: 4,096 to 768 channels with four instances searching."""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import iso_stim as iso  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import channelizer, io, search  # noqa: E402

OLD_M = 4096
NEW_M = 768
SNR = 16.0

# Beats of the old mode, estimated from the first block of instance 0, which is ready once
# 257 of its samples have arrived, and of the new mode
OLD_BEATS = 270 * 1024
NEW_BEATS = 820 * 192
QUIET_CLOCKS = 40000
QUIET_MARGIN = 500
FINISH_CLOCKS = 20000
READS = 16
NEW_EPOCH = 2
EPOCH_SHIFT = 8
ACTIVE_SWAPPED = 0x700
ACTIVE_MASK = 0x707


def instances():
    """Four instances. Instance 0 has no delay, so its first block is ready within the old
    mode, and 64 trials, so its job is still running when the change lands."""
    common = dict(nt=1, nf=16, nsk=256, norm_log2=5, dump_thresh=0xFFFF, box_shift=0,
                  time_tol=8, warmup=1, width_tol=2, block_quota=16)
    configs = [
        search.SearchConfig(ndm=64, dm0=0, dm_step=0, snr_thresh=6 << 8, dm_tol=64, **common),
        search.SearchConfig(ndm=2, dm0=0, dm_step=0, snr_thresh=6 << 8, dm_tol=2, **common),
        search.SearchConfig(ndm=16, dm0=0, dm_step=256, snr_thresh=7 << 8, dm_tol=3, **common),
        search.SearchConfig(ndm=8, dm0=512, dm_step=256, snr_thresh=7 << 8, dm_tol=3, **common),
    ]
    return [ss.Instance(cfg, ss.window_of(index)) for index, cfg in enumerate(configs)]


def pulses(seed):
    """Pulses at mode frame indices of the new mode."""
    shift = 3 * ((seed * 7) % 10)
    return [ss.Pulse(frame=frame + shift, delay=delay, width=8, snr=SNR)
            for frame, delay in ((300, 6.0), (380, 8.0), (460, 5.0))]


def stimulus(seed):
    """Configurations, tables and beats, with the pulses placed from the estimated change."""
    wide = io.channel_config(OLD_M)
    narrow = io.channel_config(NEW_M)
    tables = {OLD_M: search.unit_table(OLD_M), NEW_M: search.unit_table(NEW_M)}
    rng = np.random.default_rng(ss.SEED_BASE + 50 + seed)
    count = channelizer.BEAT_SAMPLES * (OLD_BEATS + NEW_BEATS)
    first = channelizer.BEAT_SAMPLES * OLD_BEATS
    streams = []
    for _ in range(2):
        value = rng.normal(0.0, ss.NOISE_RMS, count) + 1j * rng.normal(0.0, ss.NOISE_RMS, count)
        for pulse in pulses(seed):
            iso.add_pulse(value, rng, narrow, tables[NEW_M], pulse, first)
        streams.append(np.clip(np.rint(value.real), -128, 127)
                       + 1j * np.clip(np.rint(value.imag), -128, 127))
    beats = channelizer.make_beats(streams[0], streams[1])
    return wide, narrow, tables, beats


def window_range():
    return ss.WINDOW_BASE, ss.WINDOW_BASE + 4 * ss.WINDOW_STRIDE - 1


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    wide, narrow, tables, beats = stimulus(seed)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    insts = instances()
    print(f"gen: {len(beats)} beats, loads {[search.load(inst.cfg) for inst in insts]}",
          flush=True)

    # Old mode, its tables and the instances, before the first sample
    script = io.Script()
    script.add("axil_timing", 0, 100)
    script.add("mem_latency", 100, 100, 8)
    for line in ss.channel_setup(wide, tables[OLD_M]).lines:
        script.add(line)
    for index, inst in enumerate(insts):
        ss.write_instance(script, index, inst)
        ss.commit(script, index, ss.COMMIT_OK, ss.STATE_RUNNING)

    # New mode's tables into the shadow banks, gains and delays once the old banks are active
    io.load_mode(script, narrow, commit=False, load_gains=False)
    script.add("adc", "beats.txt")
    script.poll(io.CHAN_ACTIVE, channelizer.size_code(OLD_M) | ACTIVE_SWAPPED, ACTIVE_MASK,
                64 * 1024)
    io.load_gains_only(script, narrow)
    script.write(ss.DELAY_ADDR, 0)
    for value in tables[NEW_M]:
        script.write(ss.DELAY_DATA, int(value))
    code = channelizer.size_code(NEW_M)
    script.write(io.CHAN_MODE, code | io.SWAP_COEF | io.SWAP_GAIN | ss.SWAP_DELAY)

    # Commit in the middle of a hop row once instance 0's first job fetches
    base = ss.window_of(0)
    script.add("group_watch", iso.ID_FETCH, f"{base:x}", f"{base + ss.WINDOW_SIZE - 1:x}", 4000)
    script.add("wait_groups", 1, 400000)
    script.add("mark", "fetch")
    script.add("wait_phase", channelizer.hop_beats(OLD_M), channelizer.hop_beats(OLD_M) // 2)
    script.add("mark", "commit")
    script.write(io.CHAN_COMMIT, 1)
    low, high = window_range()
    script.add("mem_rule", iso.RULE_WRITE, iso.ID_RECORD_WRITE, f"{low:x}", f"{high:x}", 0, 0, 0)
    script.poll(io.CHAN_STATUS, NEW_EPOCH << EPOCH_SHIFT, 0xFF << EPOCH_SHIFT, 40000)
    script.add("mark", "restart")
    for index in range(len(insts)):
        for name, offset in (("BLOCK_COUNT", ss.BLOCK_COUNT), ("CAND_LEVEL", ss.CAND_LEVEL),
                             ("STATE", ss.STATE)):
            script.read(ss.inst_reg(index, offset), f"restart{index}_{name}")

    # No traffic of the old streams' jobs once their issued reads have completed
    script.add("wait_clocks", QUIET_MARGIN)
    script.add("mem_rule", iso.RULE_READ, iso.ID_FETCH, f"{low:x}", f"{high:x}", 0, 0, 0)
    script.add("mem_rule", iso.RULE_READ, iso.ID_RECORD_READ, f"{low:x}", f"{high:x}", 0, 0, 0)
    script.add("wait_clocks", QUIET_CLOCKS)
    script.add("mem_error_clear")

    script.add("wait_adc")
    script.add("wait_clocks", FINISH_CLOCKS)
    for index in range(len(insts)):
        ss.read_counters(script, index)
        ss.read_candidates(script, index, READS)
    script.read(io.CHAN_STATUS, "CHAN_STATUS")
    script.read(io.CHAN_ACTIVE, "CHAN_ACTIVE")
    script.read(io.FRAME_COUNT, "FRAME_COUNT")
    script.read(io.FRAME_DROP_COUNT, "FRAME_DROP_COUNT")
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
