#!/usr/bin/env python3
"""Search pulse test: dispersed pulses at S/N 10, each searched by the instance of its width."""

import os
import sys
from dataclasses import dataclass

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402

SNR = 10.0
NDM = 24

# Pulse widths in frames of each seed. Seeds 1 to 5 hold four pulses of one width, one a
# block after the warm-up, and seeds 11 and 12 one pulse of each of the widths 32, 64 and
# 128, all inside the first searched block of the widest instance.
PLANS = {
    1: (1, 1, 1, 1),
    2: (2, 2, 2, 2),
    3: (4, 4, 4, 4),
    4: (8, 8, 8, 8),
    5: (16, 16, 16, 16),
    11: (32, 64, 128),
    12: (128, 64, 32),
}

# Largest step of the DM grid in samples
MAX_STEP_SAMPLES = search.MAX_STEP >> search.DELAY_FRAC_BITS

# Instances of one sample per frame take a normalizer time constant of 256 samples and a
# warm-up of eight time constants. Wider instances have pulses of 8 samples, a time constant
# of 64 samples and the shortest warm-up the specification allows, to keep the run short.
NARROW_NORM_LOG2 = 8
NARROW_WARMUP = 8
WIDE_NORM_LOG2 = 6
WIDE_WARMUP = 2

# Top-band end of each pulse of seeds 11 and 12, frames after the start of the first
# searched block of the widest instance, one row of that instance apart
WIDE_ENDS = (700, 2000, 3300)


@dataclass
class Stimulus:
    """Instances, the width each one searches, pulses and the stream of one seed."""

    insts: list
    widths: list
    config: object
    table: object
    pulses: list
    owners: list
    frames: int
    gains: list


def grid(width):
    """N_t and DMSTEP of the instance that searches pulses of ``width`` frames.

    One trial moves the bottom of the band by the pulse's width in instance
    samples, with N_t raised until that step is within the specification's
    largest step.
    """
    nt = max(1, width // MAX_STEP_SAMPLES)
    return nt, (width // nt) << search.DELAY_FRAC_BITS


def instance(index, width):
    nt, step = grid(width)
    norm_log2, warmup = (NARROW_NORM_LOG2, NARROW_WARMUP) if nt == 1 else (WIDE_NORM_LOG2, WIDE_WARMUP)
    cfg = search.SearchConfig(ndm=NDM, dm0=0, dm_step=step, nt=nt, nf=2, nsk=256, norm_log2=norm_log2,
                              snr_thresh=6 << 8, dump_thresh=0xFFFF, box_shift=0, warmup=warmup,
                              dm_tol=3, time_tol=8, width_tol=2, block_quota=16)
    return ss.Instance(cfg, ss.window_of(index))


def trial_position(seed, number):
    """Fractional trial of a pulse, stepping over the grid with the seed and the pulse."""
    return 1.3 + (NDM - 3.0) * ((number * 0.23 + seed * 0.17) % 1.0)


def pulse_at(cfg, end, width, trial):
    delay = trial * cfg.dm_step / (1 << search.DELAY_FRAC_BITS) * cfg.nt
    return ss.Pulse(frame=end - width + 1, delay=delay, width=width, snr=SNR)


def place_pulses(seed, insts, widths):
    """Pulses and the instance that judges each.

    A pulse of a seed with one instance ends near the middle of its block,
    and its last frame falls at a phase within the instance sample that
    moves with the seed and the pulse. The pulses of the wide seeds end one
    row of the widest instance apart.
    """
    chosen = []
    owners = []
    for number, width in enumerate(PLANS[seed]):
        owner = widths.index(width)
        cfg = insts[owner].cfg
        phase = (seed * 13 + number * 5) % cfg.nt
        if len(insts) == 1:
            block = cfg.warmup + number
            sample = block * search.BLOCK + 150 + (seed * 37 + number * 11) % 40
            end = sample * cfg.nt + phase
        else:
            widest = insts[-1].cfg
            end = widest.warmup * search.BLOCK * widest.nt + WIDE_ENDS[number] + phase
        chosen.append(pulse_at(cfg, end, width, trial_position(seed, number)))
        owners.append(owner)
    return chosen, owners


def stimulus(seed):
    widths = sorted(set(PLANS[seed]))
    insts = [instance(index, width) for index, width in enumerate(widths)]
    config = ss.channel_config()
    table = ss.delay_table()
    chosen, owners = place_pulses(seed, insts, widths)
    if len(insts) == 1:
        cfg = insts[0].cfg
        frames = ss.stream_frames(cfg.warmup + len(chosen), cfg.nt)
    else:
        widest = insts[-1].cfg
        frames = ss.stream_frames(widest.warmup + 1, widest.nt)
    gains = ss.matched_gains(seed, config, table, chosen, frames)
    return Stimulus(insts, widths, config, table, chosen, owners, frames, gains)


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    stim = stimulus(seed)
    for index, inst in enumerate(stim.insts):
        cfg = inst.cfg
        print(f"gen: seed {seed}, instance {index} for width {stim.widths[index]}: N_t {cfg.nt}, "
              f"DMSTEP {cfg.dm_step}, k_n {cfg.norm_log2}, warm-up {cfg.warmup}, load {search.load(cfg)}",
              flush=True)
    for number, pulse in enumerate(stim.pulses):
        print(f"gen: pulse {number} of width {pulse.width} frames ends at frame {pulse.frame + pulse.width - 1}, "
              f"trial {ss.pulse_trial(pulse, stim.insts[stim.owners[number]].cfg):.2f} of instance "
              f"{stim.owners[number]}, amplitude x {stim.gains[number]:.3f} for S/N {pulse.snr:.0f} in "
              f"the matched filter", flush=True)
    model, beats = ss.model_frames(seed, stim.config, stim.table, stim.pulses, stim.frames, stim.gains)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    counts = []
    queued = []
    for index, inst in enumerate(stim.insts):
        _, _, result, count = ss.model_search(model, 0, inst.cfg, stim.table, integer=True)
        counts.append(count)
        queued.append(len(result.queued))
        print(f"gen: instance {index}: {count} blocks, {len(result.queued)} model candidates", flush=True)
        for candidate in result.queued:
            print(f"gen: instance {index} model candidate {ss.describe(candidate)}", flush=True)
    print(f"gen: {len(beats)} beats, {len(model)} frames", flush=True)

    script = ss.channel_setup(stim.config, stim.table)
    script.add("mem_latency", 100, 100, 8)
    for index, inst in enumerate(stim.insts):
        ss.write_instance(script, index, inst)
        ss.commit(script, index, ss.COMMIT_OK, ss.STATE_RUNNING)
        script.expect(ss.inst_reg(index, ss.LOAD), search.load(inst.cfg))
    script.add("adc", "beats.txt")
    script.add("wait_adc")
    for index, count in enumerate(counts):
        script.log(f"waiting for {count} blocks of instance {index}")
        script.poll(ss.inst_reg(index, ss.BLOCK_COUNT), count, 0xFFFFFFFF, 400000)
    script.add("wait_clocks", 2000)
    for index, inst in enumerate(stim.insts):
        ss.read_counters(script, index)
    script.read(io.FRAME_COUNT, "FRAME_COUNT")
    for index in range(len(stim.insts)):
        ss.read_candidates(script, index, min(queued[index] + 8, search.QUEUE_DEPTH))
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
