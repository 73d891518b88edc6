#!/usr/bin/env python3
"""Mixed search test: a one-trial instance beside fetch-heavy instances at the load limit."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import search_stim as ss  # noqa: E402
from search_stim import channelizer, io, search  # noqa: E402
from cor_model import search_sched  # noqa: E402

M = ss.M
FRAMES = 7300
NSEG = 64
SNR = 16.0
STRONG_SNR = 30.0

# Seed 4 dumps long spans back to back, seed 5 runs at a high memory latency
LONG_DUMP_SEED = 4
SLOW_MEMORY_SEED = 5
MEMORY_LATENCY = 100
SLOW_MEMORY_LATENCY = 250

# Job lengthenings for which seed 4's generator prints the scheduler model's waits
STRETCH_FACTORS = (1.1, 1.2, 1.3)

# Pulses of the fetch-heavy instances are smeared over tens of samples inside each summed
# channel at delays near 4,096, so they are wider and stronger
HEAVY_SNR = 40.0
HEAVY_WIDTH = 32

# Largest bottom delay the delay check accepts, B < 4,096 x 2^8
B_TOP = (4096 << 8) - 1

# One-trial instance, the one that dumps
DUMP_INDEX = 0
TRIG_STATUS = 0x98
TOKEN_LEVEL = 0x9C
TRIG_HELD = 1 << 4
TOKEN_RATE = 0xFFFF

# Block rate checkpoints, as fractions of the stream, and the clocks their reads may take
CHECKPOINTS = (0.45, 0.52, 0.59, 0.66, 0.73, 0.80, 0.87, 0.94)
READ_CLOCKS = 200

# Clocks allowed beyond the scheduler model's longest wait: the pipeline from a tile's last
# input beat to its ring write (filter, FFT, detector C/4 + 8 clocks, normalizer, a write
# at 100 clocks of latency), the drain of a job at 16 clocks per trial behind record reads
# at 100 clocks, and the counter's two clocks
MARGIN_CLOCKS = 2500

# Clocks the final polls may take
BLOCK_POLL_CLOCKS = 40000
DUMP_POLL_CLOCKS = 200000


def load_of(cfg):
    """Admission load from the interface's formula, apart from the model's."""
    d_max = -(-(cfg.dm0 + (cfg.ndm - 1) * cfg.dm_step) // 256)
    tiles = -(-(d_max + 256) // 16) + 1
    jobs = -(-cfg.ndm // 64)
    sizes = [cfg.ndm // jobs + (1 if j < cfg.ndm % jobs else 0) for j in range(jobs)]
    work = sum(max(128 * size, 9 * tiles) for size in sizes)
    first = sum(max(0, min(128 * size, 9 * tiles) - 64) for size in sizes)
    return -(-((work << 13) + ((cfg.nf * first) << 10)) // (cfg.nf * cfg.nt))


def seg_log2(seed):
    """Ring segments of 256 KB for the long dumps of seed 4, 64 KB otherwise.

    At the token bucket's highest rate a 256 KB segment refills in 4,096 clocks, 64 bytes
    a clock, so the tokens never hold back a dump, and the 16 MB ring keeps the whole stream.
    """
    return 18 if seed == LONG_DUMP_SEED else 16


def memory_latency(seed):
    return SLOW_MEMORY_LATENCY if seed == SLOW_MEMORY_SEED else MEMORY_LATENCY


def rate_bounded(seed):
    """Whether the block rate is held to the scheduler bound.

    The memory port's caps are set for 100 clocks of latency. At 250 clocks the window
    fetch of 14 reads of 8 beats gives at most 0.43 beats a clock, so the fetch-bound jobs
    run longer than their charge, and seed 5 only measures. Any fetch faster than one read
    in 65 clocks then holds 4 or more reads. Its blocks must still all be searched, and its
    rings must not drop.
    """
    return seed != SLOW_MEMORY_SEED


def mix(seed):
    """Instance 0 searches one trial, the others fetch windows of 273 row tiles.

    Instances 1 to 3 search 14, 14 and 9 trials, so each charges 9 T = 2,457 or 2,448
    clocks per channel block against at most 1,792 of compute, and the first window term of
    each job is its compute less 64 clocks. The one-trial instance's delay fills the load to
    just below the limit. The window fetch then needs about 0.55 beats a clock.

    Seeds 3 and 8 give instance 1 only the top 7 trials of its grid, fewer than the 8 records
    the boxcar stage reads ahead, and the one-trial instance a delay of 240 samples that makes
    up the load. In seed 8 instance 1 sees a pulse at trials 0 and 2 with S/N 0.06% apart.
    Trial 2 is the higher in the model's integer S/N and trial 0 in floating point, so either
    may be the best peak of the candidate.

    Seed 4 is the mix of seeds 1 and 2. Seed 5 leaves out instance 1, so that at 49% of
    the engine its fetch-bound jobs still fit when the memory latency stretches them.
    """
    common = dict(nsk=256, norm_log2=5, dump_thresh=0xFFFF, box_shift=0, warmup=2, time_tol=8)
    dump_thresh = (20 << 8) if seed == 2 else (12 << 8)
    short = seed in (3, 8)
    one_delay = 240 if short else 64
    trials = 7 if short else 14
    configs = [
        search.SearchConfig(ndm=1, dm0=one_delay << 8, dm_step=0, nt=1, nf=1, snr_thresh=8 << 8,
                            dm_tol=1, width_tol=1, block_quota=8,
                            **dict(common, dump_thresh=dump_thresh)),
        search.SearchConfig(ndm=trials, dm0=B_TOP - (trials - 1) * 2048, dm_step=2048, nt=1, nf=4,
                            snr_thresh=7 << 8, dm_tol=3, width_tol=1, block_quota=16, **common),
        search.SearchConfig(ndm=14, dm0=B_TOP - 13 * 2048, dm_step=2048, nt=1, nf=16,
                            snr_thresh=7 << 8, dm_tol=3, width_tol=1, block_quota=16, **common),
        search.SearchConfig(ndm=9, dm0=B_TOP - 13 * 1024, dm_step=1024, nt=1, nf=8,
                            snr_thresh=7 << 8, dm_tol=3, width_tol=1, block_quota=16, **common),
    ]
    if seed == SLOW_MEMORY_SEED:
        del configs[1]
    return configs


def trial_delay(cfg, position):
    """Bottom-band delay in frames of a fractional trial position."""
    return (cfg.dm0 + position * cfg.dm_step) / (1 << search.DELAY_FRAC_BITS) * cfg.nt


def pulses(seed):
    """(instance, pulse) pairs: pulses at trial positions of the fetch-heavy grids, and the
    one-trial instance's pulses at its single delay, whose spans are dumped.

    Instance 2's two pulses lie 30.7 and 5.4 trials below its grid.

    Seed 2 has one strong pulse of the one-trial instance with a long pre-trigger span, timed
    so that it is dumped while the fetch-heavy instances search.

    Seed 4 has a strong pulse of the one-trial instance every 250 frames from frame 4,264,
    each asking for 2,600 frames before it, so that a new span is accepted soon after the
    last one is sent. The dump reader then asks for reads from about frame 4,500 to past the
    end of the input, while the fetch-heavy instances search from frame 4,352 on. Seed 5 dumps spans of 600
    frames before its strong pulses from frame 4,380 on in the same way.
    """
    cfgs = mix(seed)
    shift = 16 * seed
    heavy = ((1, 600, 5.4), (2, 1200, -30.7), (3, 1800, 7.5), (2, 2400, -5.4))
    if seed == SLOW_MEMORY_SEED:
        heavy = ((1, 1200, -30.7), (2, 1800, 7.5), (1, 2400, -5.4))
    chosen = [
        (index, ss.Pulse(frame=frame + shift, delay=trial_delay(cfgs[index], position),
                         width=HEAVY_WIDTH, snr=HEAVY_SNR))
        for index, frame, position in heavy
    ]
    delay = trial_delay(cfgs[0], 0)
    if seed == 2:
        frames = (1040, 2400, 5360)
        chosen += [(0, ss.Pulse(frame=frame + shift, delay=delay, width=8, snr=SNR))
                   for frame in frames]
        chosen.append((0, ss.Pulse(frame=4150, delay=delay, width=8, snr=30.0)))
    else:
        frames = (1040, 1740, 2440, 3140, 3840, 4540, 5240)
        snr = SNR
        if seed == LONG_DUMP_SEED:
            frames = tuple(range(4200, 6951, 250))
            snr = STRONG_SNR
        elif seed == SLOW_MEMORY_SEED:
            frames = tuple(range(4300, 6701, 400))
            snr = STRONG_SNR
        chosen += [(0, ss.Pulse(frame=frame + shift, delay=delay, width=8, snr=snr))
                   for frame in frames]
    return chosen


def dump_settings(seed):
    """Pre and post frames, pin quota and token depth of the dumping instance."""
    if seed == 2:
        pre, post = 2000, 0
    elif seed == LONG_DUMP_SEED:
        pre, post = 2600, 0
    elif seed == SLOW_MEMORY_SEED:
        pre, post = 600, 0
    else:
        pre, post = 16, 16
    span = 8 + trial_delay(mix(seed)[0], 0) + 1 + pre + post
    segments = -(-int(span) * 4 * M // (1 << seg_log2(seed))) + 2
    if seed == LONG_DUMP_SEED:
        return pre, post, segments, 4 * segments
    return pre, post, segments, segments if seed == 2 else 2 * segments


def stimulus(seed):
    cfgs = mix(seed)
    insts = [ss.Instance(cfg, ss.window_of(index)) for index, cfg in enumerate(cfgs)]
    pre, post, quota, depth = dump_settings(seed)
    dumping = insts[DUMP_INDEX]
    dumping.dump_pre = pre
    dumping.dump_post = post
    dumping.pin_quota = quota
    dumping.token_rate = TOKEN_RATE
    dumping.token_depth = depth
    config = ss.channel_config()
    table = ss.delay_table()
    return insts, config, table, pulses(seed), FRAMES


def model_run(seed):
    """Model frames and ADC beats, with every pulse at its matched-filter S/N."""
    insts, config, table, chosen, frames = stimulus(seed)
    plain = [pulse for _, pulse in chosen]
    gains = ss.matched_gains(seed, config, table, plain, frames)
    model, beats = ss.model_frames(seed, config, table, plain, frames, gains=gains)
    return insts, config, table, chosen, frames, model, beats


def total_beats(frames):
    return -(-ss.samples_for_frames(frames) // channelizer.BEAT_SAMPLES)


def ready_beats(cfg, start_frame, blocks, tile=True):
    """Beat at which each block's last needed sample has entered, at its row tile's end."""
    return ss.ready_beats(cfg, start_frame, blocks, M, tile)


def schedule_waits(insts, frames):
    """Longest wait from ready to finished of each instance in the scheduler model, in clocks.

    The model runs the interface's credit scheduler on this mix with every job taking
    exactly its charge.
    """
    clocks = total_beats(frames) + 100000
    streams = [search_sched.Stream(inst.cfg, start=0, sk=False) for inst in insts]
    result = search_sched.simulate(streams, M, clocks)
    waits = []
    for index in range(len(insts)):
        records = [record for record in result.blocks if record.inst == index]
        waits.append(max((record.finish - record.ready for record in records), default=0.0))
    return waits, result


def stretched_waits(insts, frames, factor):
    """Longest wait of each instance in the scheduler model with every job factor times longer.

    This is the model's view of a window fetch that loses read bandwidth, as it would beside
    a dump reader served level with it. The model's instance class is swapped for the run
    only, since the model has no setting for it.
    """
    class Stretched(search_sched._Instance):
        def granted(self):
            block, last, ticks, tail = super().granted()
            return block, last, int(ticks * factor), int(tail * factor)

    plain = search_sched._Instance
    search_sched._Instance = Stretched
    try:
        _, result = schedule_waits(insts, frames)
    finally:
        search_sched._Instance = plain
    return [max((record.finish - record.ready for record in result.blocks
                 if record.inst == index), default=0.0) for index in range(len(insts))]


def allowed_clocks(insts, frames):
    """Clocks from a block's readiness by which it must be counted, for each instance.

    The model's longest wait for the instance, one job of every other instance for a grant
    order that differs from the model's, and the margin.
    """
    waits, _ = schedule_waits(insts, frames)
    jobs = [max(search.job_clocks(inst.cfg, size) for size in search.job_sizes(inst.cfg.ndm))
            * inst.cfg.channels(M) / search.CHANNEL_BLOCK for inst in insts]
    allowed = []
    for index, wait in enumerate(waits):
        others = sum(job for other, job in enumerate(jobs) if other != index)
        allowed.append(int(wait + others + MARGIN_CLOCKS))
    return allowed, waits, jobs


def ring_tiles(frames):
    """Whole row tiles of an instance stream of N_t = 1 over the frames."""
    return frames // search.TILE


def checkpoint_beats(total):
    return [int(total * fraction) for fraction in CHECKPOINTS]


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    insts, config, table, chosen, frames, model, beats = model_run(seed)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    loads = [load_of(inst.cfg) for inst in insts]
    for index, inst in enumerate(insts):
        if loads[index] != search.load(inst.cfg):
            raise SystemExit(f"gen: instance {index} load {loads[index]} differs from the "
                             f"model's {search.load(inst.cfg)}")
    total = sum(loads)
    if seed == SLOW_MEMORY_SEED:
        if total > search.LOAD_LIMIT:
            raise SystemExit(f"gen: load sum {total} above {search.LOAD_LIMIT}")
    elif not 0.99 * search.LOAD_LIMIT <= total <= search.LOAD_LIMIT:
        raise SystemExit(f"gen: load sum {total} not within 1% below {search.LOAD_LIMIT}")
    print(f"gen: {len(beats)} beats, {frames} frames, load {total} of {search.LOAD_LIMIT} "
          f"({100.0 * total / search.LOAD_LIMIT:.2f}% of the limit, "
          f"{100.0 * total / search.ENGINE_LOAD:.1f}% of the engine)", flush=True)
    allowed, waits, jobs = allowed_clocks(insts, frames)
    for index, inst in enumerate(insts):
        cfg = inst.cfg
        print(f"gen: instance {index}: N_DM {cfg.ndm}, D_max {search.delay_max(cfg)}, "
              f"C {cfg.channels(M)}, load {loads[index]}, T {search.tiles_per_window(cfg)}, "
              f"jobs {search.job_sizes(cfg.ndm)}, "
              f"{ss.expected_blocks(frames, cfg, 0)} blocks, model wait {waits[index]:.0f}, "
              f"longest job {jobs[index]:.0f}, allowed {allowed[index]} clocks", flush=True)
    if seed == LONG_DUMP_SEED:
        for factor in STRETCH_FACTORS:
            waits = stretched_waits(insts, frames, factor)
            over = [index for index in range(len(insts)) if waits[index] > allowed[index]]
            print(f"gen: scheduler model with every job {factor} times its charge: longest waits "
                  f"{[round(wait) for wait in waits]} clocks, over the allowed clocks for "
                  f"instances {over}", flush=True)
    pre, post, quota, depth = dump_settings(seed)
    print(f"gen: dump span {pre} frames before and {post} after, quota {quota}, depth {depth}, "
          f"segments of {1 << (seg_log2(seed) - 10)} KB, memory latency {memory_latency(seed)} "
          f"clocks", flush=True)

    script = ss.channel_setup(config, table)
    script.add("mem_latency", memory_latency(seed), memory_latency(seed), 0)
    script.add("chan_ready", 100, 0)
    script.add("dump_ready", 100, 0)
    ss.ring_setup(script, NSEG, seg_log2(seed))
    script.add("wait_clocks", 1200)
    for index, inst in enumerate(insts):
        ss.write_instance(script, index, inst)
        ss.commit(script, index, ss.COMMIT_OK, ss.STATE_RUNNING)
        script.expect(ss.inst_reg(index, ss.LOAD), loads[index])
    script.add("adc", "beats.txt")
    script.add("mark", "adc")

    # Block counts while the input runs
    for point, beat in enumerate(checkpoint_beats(len(beats))):
        script.add("wait_beats", beat)
        script.add("mark", f"point{point}")
        for index in range(len(insts)):
            script.read(ss.inst_reg(index, ss.BLOCK_COUNT), f"point{point}_inst{index}")
        script.read(io.RING_DROP_COUNT, f"point{point}_RING_DROP_COUNT")
    script.add("wait_adc")
    script.add("mark", "end")
    for index in range(len(insts)):
        script.read(ss.inst_reg(index, ss.BLOCK_COUNT), f"end_inst{index}")

    # Every block searched, every span dumped
    for index, inst in enumerate(insts):
        blocks = ss.expected_blocks(frames, inst.cfg, 0)
        script.poll(ss.inst_reg(index, ss.BLOCK_COUNT), blocks, 0xFFFFFFFF, BLOCK_POLL_CLOCKS)
    script.add("wait_clocks", 3000)
    script.poll(ss.inst_reg(DUMP_INDEX, TRIG_STATUS), 0, TRIG_HELD, DUMP_POLL_CLOCKS)
    script.add("mark", "done")

    counts = []
    for index, inst in enumerate(insts):
        blocks = ss.expected_blocks(frames, inst.cfg, 0)
        _, _, result, _ = ss.model_search(model, 0, inst.cfg, table, integer=True, blocks=blocks)
        counts.append(len(result.queued))
        print(f"gen: instance {index}, {len(result.queued)} model candidates", flush=True)
    for index in range(len(insts)):
        ss.read_counters(script, index)
        script.read(ss.inst_reg(index, TRIG_STATUS), f"inst{index}_TRIG_STATUS")
        script.read(ss.inst_reg(index, TOKEN_LEVEL), f"inst{index}_TOKEN_LEVEL")
        ss.read_candidates(script, index, min(counts[index] + 8, search.QUEUE_DEPTH))
    for name in ("RING_STATUS", "RING_DROP_COUNT", "FRAME_DROP_COUNT", "FRAME_COUNT", "IRQ_STATUS"):
        script.read(getattr(io, name), name)
    script.add("mark", "final")

    # Rings and boxcar records of every instance
    for index, inst in enumerate(insts):
        channels = inst.cfg.channels(M)
        script.add("dump", f"{inst.window_base:x}", f"{16 * channels * ring_tiles(frames):x}",
                   f"ring{index}.txt")
        script.add("dump", f"{search.record_address(0, channels, inst.window_base):x}",
                   f"{search.RECORD_BYTES * inst.cfg.ndm:x}", f"records{index}.txt")
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
