#!/usr/bin/env python3
"""Mode search test: every old-mode sample reaches the filterbank ring at a mode change."""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import search_stim as ss  # noqa: E402
from search_stim import channelizer, io, search  # noqa: E402

INDEX = 0
OLD_M = 1024
NEW_M = 256
NEW_EPOCH = 2
EPOCH_SHIFT = 8
ACTIVE_SWAPPED = 0x700
ACTIVE_MASK = 0x707

# Old-mode samples of the stream, about, and new-mode hops after the change. The commit goes
# in early in a hop row, so that it is decided long before the row ends.
OLD_SAMPLES = 320
NEW_HOPS = 420
COMMIT_PHASE = 16
FINISH_CLOCKS = 20000
CHANGE_CLOCKS = 40000


def instance():
    """One instance with no candidates, four channels summed, so C is 256 and then 64."""
    cfg = search.SearchConfig(ndm=4, dm0=0, dm_step=256, nt=1, nf=4, nsk=256, norm_log2=4,
                              snr_thresh=0xFFFF, dump_thresh=0xFFFF, warmup=1)
    return ss.Instance(cfg, ss.window_of(INDEX))


def old_samples(beats, old, new, landing):
    """Samples of the old stream from frame 0 to the last old-mode frame."""
    changes = [channelizer.ModeChange(0, old, ss.FIRST_HOP), channelizer.ModeChange(landing, new)]
    result = channelizer.run_stream(beats, old, changes, compute=False)
    return sum(1 for frame in result.frames if frame.epoch == result.frames[0].epoch)


def plan(seed):
    """Beats, tables and the commit beat that ends the old stream on a whole row tile.

    The commit beat is chosen so that the old stream holds a multiple of 16
    samples, so that its last sample completes a row tile and the tile is
    written to the ring only if that sample reaches the normalizer.
    """
    old = io.channel_config(OLD_M)
    new = io.channel_config(NEW_M)
    tables = {OLD_M: search.unit_table(OLD_M), NEW_M: search.unit_table(NEW_M)}
    per_hop = channelizer.hop_beats(OLD_M)
    old_hops = OLD_SAMPLES + 20
    count = channelizer.BEAT_SAMPLES * (old_hops * per_hop + NEW_HOPS * channelizer.hop_beats(NEW_M))
    rng = np.random.default_rng(ss.SEED_BASE + 70 + seed)
    streams = []
    for _ in range(2):
        value = rng.normal(0.0, ss.NOISE_RMS, count) + 1j * rng.normal(0.0, ss.NOISE_RMS, count)
        streams.append(np.clip(np.rint(value.real), -128, 127) + 1j * np.clip(np.rint(value.imag), -128, 127))
    beats = channelizer.make_beats(streams[0], streams[1])

    # Choose the hop row of the commit
    for hop in range(OLD_SAMPLES, OLD_SAMPLES + 16):
        commit = hop * per_hop + COMMIT_PHASE
        landing = channelizer.change_beat(beats, commit, OLD_M)
        samples = old_samples(beats, old, new, landing)
        if samples % search.TILE == 0:
            return old, new, tables, beats, commit, landing, samples
    raise SystemExit("gen: no commit hop ends the old stream on a row tile")


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    old, new, tables, beats, commit, landing, samples = plan(seed)
    inst = instance()
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    print(f"gen: {len(beats)} beats, commit at beat {commit}, change at beat {landing}, {samples} old-mode "
          f"samples", flush=True)

    script = io.Script()
    script.add("mem_latency", 100, 100, 8)
    for line in ss.channel_setup(old, tables[OLD_M]).lines:
        script.add(line)
    ss.write_instance(script, INDEX, inst)
    ss.commit(script, INDEX, ss.COMMIT_OK, ss.STATE_RUNNING)

    # New mode's coefficients now, its gains and delays once the old banks are active
    io.load_mode(script, new, commit=False, load_gains=False)
    script.add("adc", "beats.txt")
    script.poll(io.CHAN_ACTIVE, channelizer.size_code(OLD_M) | ACTIVE_SWAPPED, ACTIVE_MASK, 64 * 1024)
    script.read(ss.inst_reg(INDEX, ss.START_FRAME), "OLD_START_FRAME")
    io.load_gains_only(script, new)
    script.write(ss.DELAY_ADDR, 0)
    for value in tables[NEW_M]:
        script.write(ss.DELAY_DATA, int(value))
    script.write(io.CHAN_MODE, channelizer.size_code(NEW_M) | io.SWAP_COEF | io.SWAP_GAIN | ss.SWAP_DELAY)

    # Commit early in the chosen hop row
    script.add("wait_beats", commit)
    script.add("mark", "commit")
    script.write(io.CHAN_COMMIT, 1)
    script.poll(io.CHAN_STATUS, NEW_EPOCH << EPOCH_SHIFT, 0xFF << EPOCH_SHIFT, CHANGE_CLOCKS)
    script.add("mark", "epoch")

    # Whole stream, then the ring of both streams and the counters
    script.add("wait_adc")
    script.add("wait_clocks", FINISH_CLOCKS)
    channels = OLD_M // inst.cfg.nf
    script.add("dump", f"{inst.window_base:x}", f"{channels * (samples + search.TILE):x}", "ring.txt")
    ss.read_counters(script, INDEX)
    script.read(io.CHAN_STATUS, "CHAN_STATUS")
    script.read(io.FRAME_COUNT, "FRAME_COUNT")
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
