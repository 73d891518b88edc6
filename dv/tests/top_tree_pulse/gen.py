#!/usr/bin/env python3
"""Tree pulse test: dispersed pulses at S/N 10 searched by a tree instance on the grid rule."""

import os
import sys
from dataclasses import dataclass

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_search_pulse"))

import tree_stim as ts  # noqa: E402
from tree_stim import io, search, ss  # noqa: E402

SNR = 10.0
INDEX = 0


@dataclass(frozen=True)
class Setup:
    """Pulse width of a seed and the instance that searches it.

    N_t and the grid step follow the interface's rule for the width. M is the largest channel
    count whose block, 64 N_t M clocks, lets the run hold the warm-up and the searched blocks
    in about 600,000 clocks, and C and N_DM are the largest plan that admission takes there.
    """

    width: int
    M: int
    nt: int
    nf: int
    ndm: int
    pulses: int


SETUPS = {
    1: Setup(1, 1024, 1, 8, 192, 4),
    2: Setup(2, 1024, 1, 8, 128, 4),
    3: Setup(4, 1024, 1, 16, 96, 4),
    4: Setup(8, 1024, 1, 8, 48, 4),
    5: Setup(16, 512, 2, 4, 48, 4),
    6: Setup(32, 256, 4, 2, 48, 4),
    7: Setup(64, 256, 8, 1, 32, 2),
    8: Setup(128, 256, 16, 1, 32, 2),
}

NORM_LOG2 = 6

# Size code field of CHAN_ACTIVE, and the frame at which the stream is expected to start, after
# the first frame of the mode
ACTIVE_CODE = 0x7
START_FRAME = 2
WARMUP = 2

# Samples after the last searched block, so that the block count does not depend on whether
# the detector has passed on the stream's last sample
TAIL = 16

# Offsets in their root block of the pulses' rows at their own trial, a low trial late in the
# block and a high trial early, so that their top-of-band times lie far apart
LATE = 190
EARLY = 60
OFFSET_LOW = 24
OFFSET_HIGH = 232


@dataclass
class Stimulus:
    setup: Setup
    inst: object
    config: object
    table: object
    pulses: list
    trials: list
    blocks: int
    frames: int
    model_frames: int
    gains: list


def step_of(setup):
    return setup.width // setup.nt


def instance(setup):
    step = step_of(setup)
    cfg = search.SearchConfig(ndm=setup.ndm, dm0=0, dm_step=step << search.DELAY_FRAC_BITS, nt=setup.nt,
                              nf=setup.nf, nsk=256, norm_log2=NORM_LOG2, snr_thresh=6 << 8,
                              dump_thresh=0xFFFF, box_shift=0, warmup=WARMUP, dm_tol=3, time_tol=8,
                              width_tol=2, block_quota=16)
    return ts.make_instance(INDEX, cfg, setup.M, ts.reference_plan(search.unit_table(setup.M), setup.nf,
                                                          ts.grid_sweeps(setup.ndm, step)))


def trial_positions(seed, setup):
    """Fractional trial positions, low and high trials alternating, moving with the seed."""
    ndm = setup.ndm
    positions = []
    for number in range(setup.pulses):
        phase = (number * 0.37 + seed * 0.23) % 1.0
        if number % 2 == 0:
            positions.append(1.3 + (ndm / 2 - 2.6) * phase)
        else:
            positions.append(ndm / 2 + (ndm / 2 - 2.8) * phase)
    return positions


def bottom_sweep(inst, trial):
    """Delay of the plan's bottom channel, in samples, of a fractional trial."""
    sweeps = inst.plan.root_sweeps()
    low = int(trial)
    high = min(low + 1, len(sweeps) - 1)
    return sweeps[low] + (sweeps[high] - sweeps[low]) * (trial - low)


def place_pulses(seed, setup, inst):
    """Pulses and their trial positions.

    A pulse's row at its own trial lies in a block that every trial searches, two pulses a
    block. Its offset in the block starts late for a low trial and early for a high one, and
    moves on until its top-of-band time lies clear of the pulses placed before it.
    """
    first = int(max(ts.warmup_of(inst)))
    step = step_of(setup)
    clear = 64 + 2 * (setup.width // setup.nt)
    pulses = []
    trials = trial_positions(seed, setup)
    ends = []
    for number, trial in enumerate(trials):
        block = first + number // 2
        start = (LATE if number % 2 == 0 else EARLY) + (seed * 7 + number * 13) % 24
        sweep = int(round(bottom_sweep(inst, trial)))
        for move in range(0, search.BLOCK, 16):
            offset = OFFSET_LOW + (start - OFFSET_LOW + move) % (OFFSET_HIGH - OFFSET_LOW)
            end = search.BLOCK * block + offset - sweep
            if all(abs(end - other) >= clear for other in ends):
                break
        else:
            raise ValueError(f"seed {seed}: no clear place for pulse {number}")
        phase = (seed * 13 + number * 5) % setup.nt
        frame_end = START_FRAME + end * setup.nt + phase
        delay = trial * step * setup.nt
        pulses.append(ss.Pulse(frame=frame_end - setup.width + 1, delay=delay, width=setup.width, snr=SNR))
        ends.append(end)
    if min(ends) < search.BLOCK * WARMUP:
        raise ValueError(f"seed {seed}: a pulse ends at {min(ends)}, inside the direct search's warm-up")
    blocks = first + (len(trials) + 1) // 2
    return pulses, trials, blocks


def stimulus(seed):
    setup = SETUPS[seed]
    inst = instance(setup)
    config = ss.channel_config(setup.M)
    table = search.unit_table(setup.M)
    pulses, trials, blocks = place_pulses(seed, setup, inst)
    frames = START_FRAME + (search.BLOCK * blocks + TAIL) * setup.nt

    # The model's stream runs on past the design's, so that the direct search can reach the
    # pulses' delays at the bottom of the band
    extra = search.BLOCK + search.delay_max(inst.cfg)
    model_frames = frames + extra * setup.nt
    gains = ss.matched_gains(seed, config, table, pulses, model_frames)
    return Stimulus(setup, inst, config, table, pulses, trials, blocks, frames, model_frames, gains)


def model_stream(stim, seed):
    """Channelizer frames of the model's stream and the beats of it that the design receives."""
    x, y = ss.adc_stream(seed, stim.config, stim.table, stim.pulses, stim.model_frames, gains=stim.gains)
    beats = ss.channelizer.make_beats(x, y)
    frames = ts.model_stream(beats, stim.config)
    count = ss.stream_length(stim.frames, stim.setup.M) // ss.channelizer.BEAT_SAMPLES
    return frames, io.cut_beats(beats, count)


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    stim = stimulus(seed)
    setup = stim.setup
    inst = stim.inst
    print(f"gen: seed {seed}, width {setup.width} frames at M {setup.M}: {ts.describe(inst, setup.M)}",
          flush=True)
    print(f"gen: {stim.blocks} blocks, first searched block of the largest trial "
          f"{int(max(ts.warmup_of(inst)))}, {stim.frames} frames", flush=True)
    for number, pulse in enumerate(stim.pulses):
        print(f"gen: pulse {number} of width {pulse.width} frames ends at frame {pulse.frame + pulse.width - 1}, "
              f"trial {stim.trials[number]:.2f}, amplitude x {stim.gains[number]:.3f} for S/N {pulse.snr:.0f}",
              flush=True)
    _, beats = model_stream(stim, seed)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    count = ts.write_preload(os.path.join(outdir, "preload.txt"),
                             [(inst.plan_address(), inst.plan.image())])
    print(f"gen: {len(beats)} beats, {count} plan beats", flush=True)

    # Commit once CHAN_ACTIVE shows M, because until then the commit checks the plan's channel
    # count against M = 256 as well and refuses it with COMMIT_PLAN
    script = ss.channel_setup(stim.config, stim.table)
    script.add("mem_latency", 100, 100, 8)
    script.add("mem_load", "preload.txt")
    ts.write_instance(script, INDEX, inst)
    script.add("adc", "beats.txt")
    script.poll(io.CHAN_ACTIVE, ss.channelizer.size_code(setup.M), ACTIVE_CODE, 64 * setup.M)
    ts.commit(script, INDEX, inst, setup.M)
    script.add("wait_adc")
    script.log(f"waiting for {stim.blocks} blocks")
    script.poll(ss.inst_reg(INDEX, ss.BLOCK_COUNT), stim.blocks, 0xFFFFFFFF, 400000)
    script.add("wait_clocks", ts.SETTLE_CLOCKS)
    ts.read_counters(script, INDEX, "inst0_")
    ts.dump_ring(script, inst, search.BLOCK * stim.blocks + search.TILE, "ring.txt")
    ts.read_candidates(script, INDEX, "cand0", 40)
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
