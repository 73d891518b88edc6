#!/usr/bin/env python3
"""Mode change in flight: stimulus and script."""

import os
import sys
from dataclasses import dataclass

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import iso_stim as iso  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import channelizer, io, search  # noqa: E402

INDEX = 0
OLD_M = 4096
NEW_M = 256
NEW_EPOCH = 2
EPOCH_SHIFT = 8
ACTIVE_SWAPPED = 0x700
ACTIVE_MASK = 0x707
COMMIT_PHASE = 16
SNR = 20.0
WIDTH = 8

# Hop rows of the old mode, in which the commit is written, and idle clocks put into the
# stream before that row. Block 1 of the old stream is ready about hop row 580 and its one
# job computes for about 128 hop rows, so row 650 lands while it fetches, row 708 while it
# computes its last channel blocks, row 709 with 512 idle clocks while it drains and row
# 710 after it. The idle clocks move the change within a hop.
PLACEMENTS = {
    1: (650, 0),
    2: (708, 0),
    3: (709, 512),
    4: (710, 256),
}
IDLE_HOP = 600

# New-mode hops after the change, and clocks for the restart to settle
NEW_HOPS = 720
EPOCH_CLOCKS = 60000
RECORD_CLOCKS = 3000
SETTLE_CLOCKS = 9000
FETCH_GAP = 20000
FINISH_CLOCKS = 30000
OLD_READS = 24
NEW_READS = 24

# Pulses of the old stream in its block 1, as (design frame, delay at u = 1 in frames), and
# of the new stream, as (new mode frame index, delay)
OLD_PULSES = ((330, 24.0), (410, 48.0))
NEW_PULSES = ((380, 32.0),)


@dataclass
class Plan:
    """Everything the script and the check share."""

    old: channelizer.Channelizer
    new: channelizer.Channelizer
    old_table: np.ndarray
    new_table: np.ndarray
    spare_table: np.ndarray
    beats: channelizer.Beats
    commit: int
    landing: int
    hop: int
    idle: int


def instance():
    """One instance at C = 4,096, eight trials in one job of 131,072 compute clocks."""
    cfg = search.SearchConfig(ndm=8, dm0=0, dm_step=2048, nt=1, nf=1, nsk=256, norm_log2=4,
                              snr_thresh=8 << 8, dump_thresh=0xFFFF, box_shift=0, warmup=1,
                              dm_tol=0, time_tol=8, width_tol=1, block_quota=16)
    size = search.window_bytes(OLD_M, cfg.ndm)
    size = -(-size // search.PAGE_BYTES) * search.PAGE_BYTES
    return ss.Instance(cfg, ss.window_of(INDEX), window_size=size)


def tables():
    """Delay tables of both modes, and the rest of the new bank above NEW_M.

    The new bank holds the new mode's table in its first NEW_M entries and the old table
    reversed above them, so that an old-mode job that reads the new bank gets delays that
    differ from its own in every channel.
    """
    old_table = search.unit_table(OLD_M)
    new_table = search.unit_table(NEW_M, f_top=1.0, f_bottom=0.6)
    spare = old_table[::-1].copy()
    return old_table, new_table, spare


def plan(seed, beats=None):
    """The seed's stimulus and change, or the change of ``beats`` read back from its beat file."""
    hop, idle = PLACEMENTS[seed]
    old = io.channel_config(OLD_M)
    new = io.channel_config(NEW_M)
    old_table, new_table, spare = tables()
    rng = np.random.default_rng(ss.SEED_BASE + 80 + seed)

    # Noise of both modes, old pulses from the startup change, new ones from the landing
    old_per_hop = channelizer.hop_beats(OLD_M)
    count = channelizer.BEAT_SAMPLES * (hop * old_per_hop + NEW_HOPS * channelizer.hop_beats(NEW_M))
    commit = hop * old_per_hop + COMMIT_PHASE
    first_new = channelizer.BEAT_SAMPLES * (hop + 1) * old_per_hop
    if beats is not None:
        commit += idle
        landing = channelizer.change_beat(beats, commit, OLD_M)
        return Plan(old, new, old_table, new_table, spare, beats, commit, landing, hop, idle)
    streams = []
    for _ in range(2):
        value = rng.normal(0.0, ss.NOISE_RMS, count) + 1j * rng.normal(0.0, ss.NOISE_RMS, count)
        for frame, delay in OLD_PULSES:
            pulse = ss.Pulse(frame=frame, delay=delay, width=WIDTH, snr=SNR)
            phases = rng.uniform(0.0, 2.0 * np.pi, OLD_M)
            amplitude = ss.tone_amplitude(old, ss.pulse_rise(pulse, OLD_M))
            ss.add_tones(value, old, old_table, pulse, phases, amplitude)
        for frame, delay in NEW_PULSES:
            pulse = ss.Pulse(frame=frame, delay=delay, width=WIDTH, snr=SNR)
            iso.add_pulse(value, rng, new, new_table, pulse, first_new)
        streams.append(np.clip(np.rint(value.real), -128, 127) + 1j * np.clip(np.rint(value.imag), -128, 127))
    beats = channelizer.make_beats(streams[0], streams[1])

    # Idle clocks before the commit's hop row move the change against the engine's clock
    if idle:
        beats = channelizer.insert_idle(beats, IDLE_HOP * old_per_hop, idle)
        commit += idle
    landing = channelizer.change_beat(beats, commit, OLD_M)
    return Plan(old, new, old_table, new_table, spare, beats, commit, landing, hop, idle)


def old_ring_bytes(p):
    """Bytes of the old stream's filterbank ring that the old stream can have written."""
    return 16 * OLD_M * (p.hop // search.TILE + 2)


def record_range(inst):
    first = search.record_address(0, OLD_M, inst.window_base)
    return first, first + search.RECORD_BYTES * inst.cfg.ndm - 1


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    p = plan(seed)
    inst = instance()
    io.write_beats(os.path.join(outdir, "beats.txt"), p.beats)
    print(f"gen: {len(p.beats)} beats, commit in hop row {p.hop} at beat {p.commit} after {p.idle} "
          f"idle clocks, change at beat {p.landing}, load {search.load(inst.cfg)}", flush=True)

    # Old mode with its delay table, and the instance, before the first sample
    script = io.Script()
    script.add("mem_latency", 100, 100, 8)
    for line in ss.channel_setup(p.old, p.old_table).lines:
        script.add(line)
    ss.write_instance(script, INDEX, inst)
    ss.commit(script, INDEX, ss.COMMIT_OK, ss.STATE_RUNNING)
    base = inst.window_base
    script.add("group_watch", iso.ID_FETCH, f"{base:x}", f"{base + inst.window_size - 1:x}", FETCH_GAP)

    # New mode's coefficients now, its gains and the whole new delay bank once the old banks
    # are active
    io.load_mode(script, p.new, commit=False, load_gains=False)
    script.add("adc", "beats.txt")
    script.poll(io.CHAN_ACTIVE, channelizer.size_code(OLD_M) | ACTIVE_SWAPPED, ACTIVE_MASK, 64 * 1024)
    io.load_gains_only(script, p.new)
    script.write(io.CHAN_MODE, channelizer.size_code(OLD_M) | io.SWAP_COEF | io.SWAP_GAIN | ss.SWAP_DELAY)
    script.write(ss.DELAY_ADDR, 0)
    for value in p.spare_table:
        script.write(ss.DELAY_DATA, int(value))
    script.write(io.CHAN_MODE, channelizer.size_code(NEW_M) | io.SWAP_COEF | io.SWAP_GAIN | ss.SWAP_DELAY)
    script.write(ss.DELAY_ADDR, 0)
    for value in p.new_table:
        script.write(ss.DELAY_DATA, int(value))
    script.read(ss.inst_reg(INDEX, ss.START_FRAME), "OLD_START_FRAME")

    # Commit early in the chosen hop row
    script.add("wait_beats", p.commit)
    script.add("mark", "commit")
    script.write(io.CHAN_COMMIT, 1)
    script.poll(io.CHAN_STATUS, NEW_EPOCH << EPOCH_SHIFT, 0xFF << EPOCH_SHIFT, EPOCH_CLOCKS)
    script.add("mark", "epoch")
    script.read(ss.inst_reg(INDEX, ss.BLOCK_COUNT), "epoch_BLOCK_COUNT")

    # Old ring at the epoch, record write-backs from the epoch on, records once they settle
    script.add("dump", f"{base:x}", f"{old_ring_bytes(p):x}", "old_ring.txt")
    low, high = record_range(inst)
    script.add("mem_rule", iso.RULE_WRITE, iso.ID_RECORD_WRITE, f"{low:x}", f"{high:x}", 0, 0, 0)
    script.add("wait_clocks", RECORD_CLOCKS)
    script.add("mark", "records")
    script.add("dump", f"{low:x}", f"{high - low + 1:x}", "old_records.txt")
    script.add("wait_clocks", SETTLE_CLOCKS)
    script.add("mark", "settled")
    script.add("stats")
    script.add("mem_error_clear")

    # Old stream's candidates, before the new stream can close any
    script.read(ss.inst_reg(INDEX, ss.BLOCK_COUNT), "settled_BLOCK_COUNT")
    script.read(ss.inst_reg(INDEX, ss.CAND_LEVEL), "settled_CAND_LEVEL")
    script.read(ss.inst_reg(INDEX, ss.START_FRAME), "settled_START_FRAME")
    iso.read_tagged(script, INDEX, "old", OLD_READS)

    # Whole new stream, its candidates and the counters
    script.add("wait_adc")
    script.add("wait_clocks", FINISH_CLOCKS)
    ss.read_counters(script, INDEX)
    iso.read_tagged(script, INDEX, "new", NEW_READS)
    script.read(io.CHAN_STATUS, "CHAN_STATUS")
    script.read(io.FRAME_COUNT, "FRAME_COUNT")
    script.save(outdir)


if __name__ == "__main__":
    main()
