#!/usr/bin/env python3
"""Search reset test: reset with instances running, an access right after it, then a normal run."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import search_stim as ss  # noqa: E402
from search_stim import channelizer, io, search  # noqa: E402

BLOCKS = 4
SNR = 14.0
# Reset length of each seed. Seeds 3 and 4 hold rst_n low for one and two clocks and end
# the first stream at the reset, so that no beat of it reaches the block after the reset.
RESET_CLOCKS = {1: 64, 2: 64, 3: 1, 4: 2}
SHORT_RESET = 8
# Beats of the first stream left to play when the reset starts, all lost inside a long reset
TAIL_BEATS = 32
SCRATCH_VALUE = 0x5A5A1234
NSEG = 8


def instances():
    common = dict(nsk=256, norm_log2=5, dump_thresh=0xFFFF, warmup=2, dm_tol=3, time_tol=8,
                  width_tol=2, block_quota=16)
    configs = [
        search.SearchConfig(ndm=8, dm0=0, dm_step=1024, nt=1, nf=1, snr_thresh=7 << 8, **common),
        search.SearchConfig(ndm=10, dm0=512, dm_step=768, nt=1, nf=2, snr_thresh=7 << 8, **common),
    ]
    return [ss.Instance(cfg, ss.window_of(index)) for index, cfg in enumerate(configs)]


def pulses(seed):
    shift = (seed * 23) % 60
    return [ss.Pulse(frame=2 * search.BLOCK + 60 + shift, delay=16.0, width=8, snr=SNR)]


def first_frames(seed):
    """Frames of the stream cut by the reset, ending inside the third or fourth block."""
    return 3 * search.BLOCK + 40 + (seed * 97) % 200


def stimulus(seed):
    config = ss.channel_config()
    table = ss.delay_table()
    frames = ss.stream_frames(BLOCKS, 1)
    return instances(), config, table, pulses(seed), frames


def configure(script, insts, config, table):
    for line in ss.channel_setup(config, table).lines:
        script.add(line)
    ss.ring_setup(script, NSEG)
    for index, inst in enumerate(insts):
        ss.write_instance(script, index, inst)
        ss.commit(script, index, ss.COMMIT_OK, ss.STATE_RUNNING)


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    insts, config, table, chosen, frames = stimulus(seed)

    # Stream cut by the reset, and the stream of the run after it
    x, y = ss.adc_stream(seed + 100, config, table, [], first_frames(seed))
    cut = channelizer.make_beats(x, y, start_count=3 << 20)
    io.write_beats(os.path.join(outdir, "beats_cut.txt"), cut)
    model, beats = ss.model_frames(seed, config, table, chosen, frames)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    print(f"gen: {len(cut)} beats before the reset, {len(beats)} after", flush=True)
    for index, inst in enumerate(insts):
        blocks = ss.expected_blocks(frames, inst.cfg, 0)
        _, _, result, _ = ss.model_search(model, 0, inst.cfg, table, integer=True, blocks=blocks)
        print(f"gen: instance {index}, {blocks} blocks, model candidates "
              f"{[ss.describe(item) for item in result.queued]}", flush=True)

    script = io.Script()
    script.add("mem_latency", 100, 100, 8)
    configure(script, insts, config, table)
    script.add("adc", "beats_cut.txt")
    script.poll(ss.inst_reg(0, ss.BLOCK_COUNT), 1, 0xFFFFFFFF, 200000)
    script.add("wait_beats", len(cut) - TAIL_BEATS)
    script.read(ss.inst_reg(0, ss.BLOCK_COUNT), "BLOCKS_BEFORE_RESET")
    reset_clocks = RESET_CLOCKS[seed]
    script.log(f"reset of {reset_clocks} clock{'s' if reset_clocks > 1 else ''} with the instances "
               "running")
    if reset_clocks < SHORT_RESET:
        script.add("adc_stop")
    script.add("reset_access", reset_clocks, f"{io.SCRATCH:x}", f"{SCRATCH_VALUE:x}")
    script.add("chan_record", "chan_after.txt")
    script.add("wait_adc")

    # Reset values
    script.expect(io.CHAN_ACTIVE, 0)
    script.expect(io.CHAN_STATUS, 0)
    script.expect(io.FRAME_COUNT, 0)
    script.expect(io.GAP_COUNT, 0)
    script.expect(io.FRAME_DROP_COUNT, 0)
    script.expect(io.RING_DROP_COUNT, 0)
    script.expect(io.IRQ_STATUS, 0)
    script.expect(io.RING_STATUS, 0)
    script.expect(io.RING_SLOT, 0)
    script.expect(io.RING_CTRL, 0)
    script.expect(io.RING_SEG, 0)
    script.expect(io.RING_BASE_HI, 0)
    for index in range(len(insts)):
        for offset in (ss.STATE, ss.NDM, ss.WIN_BASE_HI, ss.LOAD, ss.START_FRAME, ss.CAND_LEVEL,
                       ss.EXCISED_COUNT, ss.BLOCK_COUNT, ss.QUEUE_DROP_COUNT, ss.DUMP_COUNT,
                       ss.INST_IRQ_STATUS):
            script.expect(ss.inst_reg(index, offset), 0)

    # Normal run
    script.log("run after the reset")
    configure(script, insts, config, table)
    script.add("adc", "beats.txt")
    script.add("wait_adc")
    for index, inst in enumerate(insts):
        script.poll(ss.inst_reg(index, ss.BLOCK_COUNT), ss.expected_blocks(frames, inst.cfg, 0),
                    0xFFFFFFFF, 400000)
    script.add("wait_clocks", 2000)
    for index in range(len(insts)):
        ss.read_counters(script, index)
        ss.read_candidates(script, index, 16)
    for name in ("FRAME_COUNT", "RING_DROP_COUNT", "FRAME_DROP_COUNT"):
        script.read(getattr(io, name), name)
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
