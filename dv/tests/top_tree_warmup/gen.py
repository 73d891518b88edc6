#!/usr/bin/env python3
"""Tree warm-up test: three streams of a tree instance, after a start, a restart and a mode change."""

import os
import sys
from dataclasses import dataclass, replace

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import tree_stim as ts  # noqa: E402
from tree_stim import channelizer, io, search, ss, tree  # noqa: E402
import iso_stim as iso  # noqa: E402

INDEX = 0
M = 256
NT = 2
NF = 8
NDM = 56
SWEEP_STEP = 5
WARMUP = 2
NORM_LOG2 = 6

# A threshold low enough that noise makes candidates in the searched blocks, so that a warm-up
# seeded from partial sums or blank samples would show as candidates in its blocks
THRESHOLD = int(3.9 * 256)
SNR = 30.0
WIDTH = 16

# Blocks of every stream: the largest trial's warm-up and its first searched block
BLOCKS = 5
TAIL = 16
READS = 48

# Frames after the old stream's block boundary at which the stream after a commit restart is
# expected to start, for placing its pulse only
RESTART_FRAMES = 4

# Shadow field that the commit restart changes, and the stream that holds the pulse, by seed
RESTARTS = {1: "state", 2: "plan", 3: "state"}
PULSE_STREAM = {1: 0, 2: 1, 3: 2}

NEW_EPOCH = 2

# The second part ends half a hop row into a row, so that the mode commit made in the pause
# lands at the end of that row once the input resumes
HALF_ROW = channelizer.hop_beats(M) // 2


@dataclass
class Stimulus:
    inst: object
    config: object
    table: object
    alternate: int
    splits: list
    starts: list
    pulse: object
    pulse_end: int
    beats: object


def instance():
    cfg = search.SearchConfig(ndm=NDM, dm0=0, dm_step=SWEEP_STEP << search.DELAY_FRAC_BITS, nt=NT, nf=NF,
                              nsk=256, norm_log2=NORM_LOG2, snr_thresh=THRESHOLD, dump_thresh=0xFFFF,
                              box_shift=0, warmup=WARMUP, dm_tol=3, time_tol=8, width_tol=2, block_quota=64)
    inst = ts.make_instance(INDEX, cfg, M, ts.reference_plan(search.unit_table(M), NF, ts.grid_sweeps(NDM, SWEEP_STEP)))

    # Room after the state area for a second state area or a copy of the plan
    plan = inst.plan
    alternate = tree.ceil_div(inst.state_offset + plan.state_bytes, tree.STATE_ALIGN) * tree.STATE_ALIGN
    inst.size = tree.ceil_div(alternate + max(plan.state_bytes, len(plan.image())),
                              tree.STATE_ALIGN) * tree.STATE_ALIGN
    return inst, alternate


def restarted(inst, alternate, seed):
    """The instance as the commit restart leaves it."""
    moved = replace(inst)
    if RESTARTS[seed] == "state":
        moved.state_offset = alternate
    else:
        moved.plan_offset = alternate
    return moved


def hop_round(beats):
    """Beats rounded up to a whole hop row of the mode, which starts at beat 0 of its own."""
    step = channelizer.hop_beats(M)
    return tree.ceil_div(beats, step) * step


def mode_beats(frame, first_number, first_hop=channelizer.MIN_FIRST_HOP):
    """Beats of a mode that frame number ``frame`` needs, its first frame being ``first_number``."""
    index = frame - first_number + first_hop - (channelizer.WINDOW_HOPS - 1)
    return tree.ceil_div(index * channelizer.hop(M) + channelizer.TAPS * M, channelizer.BEAT_SAMPLES)


def stream_frames():
    """Frames of one stream: its blocks and the tail."""
    return (search.BLOCK * BLOCKS + TAIL) * NT


def layout(total_beats=None):
    """Beat splits of the three parts and the expected first frame of each stream.

    The first stream starts at frame 0. The commit restart lands at the first stream's next
    block boundary after its pause, and the second stream starts a few frames later. The mode
    commit lands at the end of the hop row in progress at the second part's end, and the third
    stream starts at the first frame of the new mode.
    """
    config = ss.channel_config(M)
    first = hop_round(mode_beats(stream_frames() - 1, 0))
    boundary = search.BLOCK * (BLOCKS + 1) * NT
    second_start = boundary + RESTART_FRAMES
    second = hop_round(mode_beats(second_start + stream_frames() - 1, 0)) + HALF_ROW
    landing = second + HALF_ROW
    count = landing + hop_round(mode_beats(stream_frames() + 64, 0)) if total_beats is None else total_beats
    changes = [channelizer.ModeChange(landing, config)]
    quiet = channelizer.make_beats(np.zeros(3 * count, dtype=complex), np.zeros(3 * count, dtype=complex))
    result = channelizer.run_stream(quiet, io.reset_config(), io.startup_changes(config, changes),
                                    compute=False)
    third_start = next(frame.number for frame in result.frames if frame.epoch == NEW_EPOCH)
    third = landing + hop_round(mode_beats(third_start + stream_frames() - 1, third_start))
    return [first, second, third], [0, second_start, third_start]


def add_pulse(value, rng, config, table, stream, start, second_beat, third_start):
    """Pulse whose row at the largest trial lies in that trial's first searched block.

    Returns the pulse (mode frame numbering) and its end at the top of the band in stream samples.
    """
    inst, _ = instance()
    sweeps = inst.plan.root_sweeps()
    first = int(max(ts.warmup_of(inst)))
    trial = NDM - 1.4
    bottom = sweeps[NDM - 2] + (sweeps[NDM - 1] - sweeps[NDM - 2]) * 0.6
    end = search.BLOCK * first + 150 - int(round(bottom))
    frame_end = start + end * NT + 1
    if stream < 2:
        mode_frame = frame_end - channelizer.INVALID_FRAMES
        first_sample = 0
    else:
        mode_frame = frame_end - third_start - channelizer.INVALID_FRAMES
        first_sample = channelizer.BEAT_SAMPLES * (second_beat + HALF_ROW)
    pulse = ss.Pulse(frame=mode_frame - WIDTH + 1, delay=trial * SWEEP_STEP * NT, width=WIDTH, snr=SNR)
    iso.add_pulse(value, rng, config, table, pulse, first_sample)
    return pulse, end


def stimulus(seed):
    inst, alternate = instance()
    config = ss.channel_config(M)
    table = search.unit_table(M)
    splits, starts = layout()
    count = channelizer.BEAT_SAMPLES * splits[-1]
    rng = np.random.default_rng(ss.SEED_BASE + 300 + seed)
    streams = []
    pulse = None
    end = None
    stream = PULSE_STREAM[seed]
    for _ in range(2):
        value = rng.normal(0.0, ss.NOISE_RMS, count) + 1j * rng.normal(0.0, ss.NOISE_RMS, count)
        pulse, end = add_pulse(value, rng, config, table, stream, starts[stream], splits[1], starts[2])
        streams.append(np.clip(np.rint(value.real), -128, 127) + 1j * np.clip(np.rint(value.imag), -128, 127))
    beats = channelizer.make_beats(streams[0], streams[1])
    return Stimulus(inst, config, table, alternate, splits, starts, pulse, end, beats)


def model_frames(stim, landing):
    """Channelizer frames with the mode commit landing at beat ``landing``, first hops 3."""
    changes = [channelizer.ModeChange(landing, stim.config)]
    return ts.model_stream(stim.beats, stim.config, changes)


def read_stream(script, number, inst, samples):
    """Counters, candidates and the ring of one stream once its blocks are searched."""
    script.log(f"waiting for {BLOCKS} blocks of stream {number}")
    script.poll(ss.inst_reg(INDEX, ss.BLOCK_COUNT), BLOCKS * (number + 1), 0xFFFFFFFF, 200000)
    script.add("wait_clocks", ts.SETTLE_CLOCKS)
    ts.read_counters(script, INDEX, f"s{number}_")
    ts.read_candidates(script, INDEX, f"c{number}", READS)
    ts.dump_ring(script, inst, samples, f"ring{number}.txt")


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    stim = stimulus(seed)
    inst = stim.inst
    moved = restarted(inst, stim.alternate, seed)
    plan = inst.plan
    print(f"gen: seed {seed}: {ts.describe(inst, M)}", flush=True)
    print(f"gen: warm-up blocks per trial {sorted(set(ts.warmup_of(inst).tolist()))}, restart moves the "
          f"{RESTARTS[seed]} to offset {stim.alternate:#x}", flush=True)
    print(f"gen: parts end at beats {stim.splits}, streams expected from frames {stim.starts}, pulse in "
          f"stream {PULSE_STREAM[seed]} ending at sample {stim.pulse_end}", flush=True)
    bounds = [0] + stim.splits
    for part in range(3):
        io.write_beats(os.path.join(outdir, f"beats{part}.txt"), io.cut_beats(stim.beats, bounds[part + 1])
                       if part == 0 else slice_beats(stim.beats, bounds[part], bounds[part + 1]))

    # Plan, a copy at the alternate offset, and whatever the state areas held before
    pieces = [(inst.plan_address(), plan.image())]
    if RESTARTS[seed] == "plan":
        pieces.append((moved.plan_address(), plan.image()))
        pieces.append((inst.state_address(), ts.garbage(seed, plan.state_bytes)))
    else:
        pieces.append((inst.state_address(), ts.garbage(seed, plan.state_bytes)))
        pieces.append((moved.state_address(), ts.garbage(seed + 100, plan.state_bytes)))
    count = ts.write_preload(os.path.join(outdir, "preload.txt"), pieces)
    print(f"gen: {len(stim.beats)} beats, {count} preload beats", flush=True)

    samples = search.BLOCK * BLOCKS + search.TILE
    script = ss.channel_setup(stim.config, stim.table)
    script.add("mem_latency", 100, 100, 8)
    script.add("mem_load", "preload.txt")
    ts.write_instance(script, INDEX, inst)
    ts.commit(script, INDEX, inst, M)

    # Stream after the start
    script.add("adc", "beats0.txt")
    script.add("wait_adc")
    read_stream(script, 0, inst, samples)

    # Stream after a commit that moves the state area or the plan
    script.log(f"commit restart with the {RESTARTS[seed]} moved")
    for offset, value in moved.registers():
        script.write(ss.inst_reg(INDEX, offset), value)
    ts.commit(script, INDEX, moved, M)
    script.add("mark", "restart")
    script.add("adc", "beats1.txt")
    script.add("wait_adc")
    read_stream(script, 1, inst, samples)

    # Stream after a mode commit with the same M and every bank swapped to the same tables
    script.log("mode commit with the same channel count")
    io.load_mode(script, stim.config, commit=False)
    script.write(ss.DELAY_ADDR, 0)
    for value in stim.table:
        script.write(ss.DELAY_DATA, int(value))
    script.write(io.CHAN_MODE, channelizer.size_code(M) | io.SWAP_COEF | io.SWAP_GAIN | ss.SWAP_DELAY)
    script.add("mark", "mode")
    script.write(io.CHAN_COMMIT, 1)
    script.add("wait_clocks", ss.MODE_DECIDE_CLOCKS)
    script.expect(io.CHAN_STATUS, 0, io.STATUS_REFUSED)
    script.add("adc", "beats2.txt")
    script.add("wait_adc")
    read_stream(script, 2, inst, samples)
    script.read(io.CHAN_STATUS, "CHAN_STATUS")
    script.read(io.FRAME_COUNT, "FRAME_COUNT")
    script.add("stats")
    script.save(outdir)


def slice_beats(beats, first, last):
    """Beats first to last - 1 of a sequence."""
    return channelizer.Beats(*(array[first:last] for array in (beats.x_valid, beats.y_valid, beats.x_count,
                                                               beats.y_count, beats.x_data, beats.y_data)))


if __name__ == "__main__":
    main()
