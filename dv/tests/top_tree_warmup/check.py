#!/usr/bin/env python3
"""Tree warm-up test: no peak in any trial's warm-up, candidates of every stream against the model."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import tree_stim as ts  # noqa: E402
from tree_stim import channelizer, io, search, ss  # noqa: E402
from cor_model import checker  # noqa: E402

NAMES = ("start", "commit restart", "mode change")

# Frames after the old stream's block boundary within which the stream after a commit restart
# may start, and after the new mode's first frame for the stream after a mode change
RESTART_FRAMES = 16
MODE_FRAMES = 2

# Channel values may differ from the model by 2 LSB where the FFT's rounding meets the clamp
CHANNEL_LSB = 2


def check_stream(verdict, number, regs, frames, inst, stim, seed):
    """One stream's counters, ring, candidates and warm-up, and its pulse if it holds one."""
    cfg = inst.cfg
    label = f"stream {number} ({NAMES[number]})"
    prefix = f"s{number}_"
    start = regs.get(f"{prefix}START_FRAME")
    verdict.check(start is not None, f"{label}: START_FRAME read ({start})")
    if start is None:
        return
    count = regs.get(f"{prefix}BLOCK_COUNT")
    verdict.check(count == gen.BLOCKS * (number + 1), f"{label}: BLOCK_COUNT {count}, {gen.BLOCKS} blocks a "
                  f"stream and none of the first stream's block cut by the commit restart")
    verdict.check(regs.get(f"{prefix}LOAD") == inst.load(gen.M), f"{label}: LOAD {regs.get(f'{prefix}LOAD')}")

    # Ring against the model, and the model run on the ring
    model_int, _ = ts.stream_samples(frames, start, cfg, integer=True)
    memory = io.read_memory(os.path.join(stim.outdir, f"ring{number}.txt"), search.BEAT_BYTES)
    ring, present = ts.ring_samples(memory, inst.base, inst.channels, search.BLOCK * gen.BLOCKS)
    verdict.check(present.all(), f"{label}: every ring tile of its blocks present "
                  f"({int(present.sum())} of {present.size})")
    ts.compare_ring(verdict, f"{label} ring", ring, present, model_int)
    exact = ts.tree_search(ring, inst.plan, cfg, gen.BLOCKS, integer=True)
    saturated = regs.get(f"{prefix}TREE_SAT_COUNT")
    verdict.check(saturated == 0 and exact.saturated == 0, f"{label}: TREE_SAT_COUNT {saturated}, model "
                  f"{exact.saturated} in this stream")
    state = regs.get(f"{prefix}STATE")
    verdict.check(state is not None and state & (ss.STATE_MASK | ss.FAULT_MASK) == ss.STATE_RUNNING,
                  f"{label}: running with no fault (STATE {state})")
    verdict.check(regs.get(f"{prefix}TREE_FAULT") == 0, f"{label}: TREE_FAULT {regs.get(f'{prefix}TREE_FAULT')}")
    verdict.check(regs.get(f"{prefix}QUOTA_DROP_COUNT") == 0 and regs.get(f"{prefix}QUEUE_DROP_COUNT") == 0,
                  f"{label}: no candidate dropped")

    # Candidates against the model, none in any trial's warm-up
    found = ts.parse_candidates(regs, f"c{number}", gen.READS)
    if found is None:
        verdict.check(False, f"{label}: candidate reads missing from the log")
        return
    expected = exact.result.queued
    for item in found:
        verdict.info(f"{label}: design candidate {ss.describe(item)} peaks {item.peaks} extent {item.dm_extent}")
    verdict.check(0 < len(expected) < gen.READS, f"{label}: {len(expected)} model candidates, some and fewer "
                  f"than the {gen.READS} read")
    ts.match_exact(verdict, label, found, expected, cfg, exact.events)
    ts.check_times(verdict, label, found, search.BLOCK * gen.BLOCKS)
    sweeps = inst.plan.root_sweeps()
    warmup = ts.warmup_of(inst)
    early = [f"{ss.describe(item)} in block {(item.sample + sweeps[item.dm]) // search.BLOCK} of "
             f"{int(warmup[item.dm])} warm-up blocks" for item in found
             if item.dm < len(sweeps) and (item.sample + sweeps[item.dm]) // search.BLOCK < warmup[item.dm]]
    verdict.check(not early, f"{label}: no candidate whose best peak lies in its trial's warm-up"
                  + (f": {early}" if early else ""))
    noise = [item for item in expected if gen.PULSE_STREAM[seed] != number
             or abs(item.sample - stim.pulse_end) > 16]
    verdict.info(f"{label}: F0 {start}, {len(found)} design and {len(expected)} model candidates, {len(noise)} "
                 f"of them noise, lowest model S/N "
                 f"{min((item.snr for item in expected), default=0) / (1 << search.SNR_FRAC_BITS):.2f}")
    first_searched = [int(min(warmup)), int(max(warmup))]
    noise_blocks = sorted({(item.sample + sweeps[item.dm]) // search.BLOCK for item in noise})
    verdict.info(f"{label}: trials search from blocks {first_searched[0]} to {first_searched[1]}, noise "
                 f"candidates in blocks {noise_blocks}")

    # The pulse in the largest trial's first searched block
    if gen.PULSE_STREAM[seed] != number:
        return
    end = stim.pulse_end
    near = [item for item in found if abs(item.sample - end) <= 8]
    model_near = [item for item in expected if abs(item.sample - end) <= 8]
    if not near or not model_near:
        verdict.check(False, f"{label}: pulse ending at {end}: design {[ss.describe(i) for i in near]}, "
                      f"model {[ss.describe(i) for i in model_near]}")
        return
    best = max(near, key=lambda item: item.snr)
    want = max(model_near, key=lambda item: item.snr)
    block = (best.sample + sweeps[best.dm]) // search.BLOCK
    verdict.check((best.sample, best.dm, best.width_log2) == (want.sample, want.dm, want.width_log2)
                  and best.sample >= 0,
                  f"{label}: pulse ending at {end} found at {ss.describe(best)}, model "
                  f"t {want.sample} DM {want.dm} w {1 << want.width_log2}")
    verdict.check(best.dm >= gen.NDM - 4 and block == int(max(warmup)) and block >= warmup[best.dm],
                  f"{label}: pulse found at trial {best.dm} in block {block}, the first searched block of "
                  f"the largest trial ({int(max(warmup))})")


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_tree_warmup")
    stim = gen.stimulus(seed)
    stim.outdir = outdir
    regs = io.read_regs(outdir)
    verdict.info(f"seed {seed}: {ts.describe(stim.inst, gen.M)}, restart moves the {gen.RESTARTS[seed]}")

    # Channel stream across the mode commit, which lands at its pause on a hop row boundary
    mark = regs.get("mode_beats")
    if mark is None:
        verdict.check(False, "the mode commit was never made")
        verdict.finish()
    landing = channelizer.change_beat(stim.beats, mark, gen.M)
    verdict.check(landing == stim.splits[1] + gen.HALF_ROW,
                  f"mode commit at beat {mark} lands at beat {landing}, the end of the hop row in progress "
                  f"when the second part ends at beat {stim.splits[1]}")
    received, _ = io.received_frames(outdir)
    changes = [channelizer.ModeChange(0, stim.config, ss.FIRST_HOP), channelizer.ModeChange(landing, stim.config)]
    hops, result, report = checker.check_mode_changes(received, stim.beats, stim.config, changes,
                                                      tolerance=CHANNEL_LSB, allow_drops=False, max_tail=0)
    verdict.extend(report.errors)
    verdict.check(not report.errors, f"channel stream: first hops {hops}, {len(report.matched)} frames match")
    frames = result.frames
    first_new = next(frame.number for frame in frames if frame.epoch == gen.NEW_EPOCH)
    verdict.check(regs.get("FRAME_COUNT") == result.frame_count,
                  f"FRAME_COUNT {regs.get('FRAME_COUNT')}, model {result.frame_count}")

    # First frame of every stream
    boundary = search.BLOCK * (gen.BLOCKS + 1) * gen.NT
    starts = [regs.get(f"s{number}_START_FRAME") for number in range(3)]
    verdict.check(starts[0] == 0, f"stream 0 starts at frame {starts[0]}")
    verdict.check(starts[1] is not None and boundary <= starts[1] <= boundary + RESTART_FRAMES,
                  f"stream 1 starts at frame {starts[1]}, the old block boundary is frame {boundary}")
    verdict.check(starts[2] is not None and first_new <= starts[2] <= first_new + MODE_FRAMES,
                  f"stream 2 starts at frame {starts[2]}, the new mode's first frame is {first_new}")
    excised = ss.model_excised(frames[:gen.stream_frames()], 0, stim.inst.cfg)
    verdict.check(regs.get("s0_EXCISED_COUNT") == excised,
                  f"EXCISED_COUNT {regs.get('s0_EXCISED_COUNT')} after the first stream, model {excised}")

    moved = gen.restarted(stim.inst, stim.alternate, seed)
    for number in range(3):
        check_stream(verdict, number, regs, frames, stim.inst if number == 0 else moved, stim, seed)
    verdict.finish()


if __name__ == "__main__":
    main()
