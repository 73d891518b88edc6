#!/usr/bin/env python3
"""Dump edge test: spans reaching the writer's next segment, and a span across a mode change."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_dump_span"))
sys.path.insert(0, os.path.join(HERE, "..", "top_dump_tokens"))

import dump_stim as ds  # noqa: E402
from dump_stim import io, search, ss  # noqa: E402
from cor_model import channelizer  # noqa: E402

SNR = 20.0
RESET_CLOCKS = 16
HELD_CLOCKS = 200000
DUMP_CLOCKS = 60000

# Reserved phase: a ring of 4 segments, re-enabled before each trigger 16 frames later in
# the segment than the time before, so that each trigger meets the segment end at another
# clock offset
RESERVED_NSEG = 4
RESERVED_BLOCKS = 9
RESERVED_PULSES = [2, 5, 8]
RESERVED_OFFSET = 180
ENABLE_FRAME = 128
ENABLE_STEP = 16
HOLD_AFTER_PIN = 6000

# Mode phase: the span runs past a change to M = 768
MODE_NSEG = 16
MODE_BLOCKS = 4
MODE_PULSE_BLOCK = 2
MODE_OFFSET = 200
NEW_M = 768
MODE_QUOTA = 6


def cfg(**fields):
    base = dict(nsk=256, norm_log2=5, snr_thresh=7 << 8, dump_thresh=10 << 8, warmup=2,
                dm_tol=3, time_tol=8, width_tol=2, block_quota=16)
    base.update(fields)
    return search.SearchConfig(**base)


def reserved_inst():
    return ss.Instance(cfg(ndm=8, dm_step=768, nf=2), ss.window_of(0), pin_quota=2,
                       token_rate=0xFFFF, token_depth=2, dump_pre=0, dump_post=24)


def mode_inst():
    return ss.Instance(cfg(ndm=8, dm_step=768, nf=2), ss.window_of(0), pin_quota=MODE_QUOTA,
                       token_rate=0xFFFF, token_depth=MODE_QUOTA, dump_pre=0, dump_post=260)


def stimulus(seed, number, blocks, pulse_blocks, offset):
    config = ss.channel_config()
    table = ss.delay_table()
    frames = ss.stream_frames(blocks, 1)
    pulses = [ss.Pulse(frame=search.BLOCK * block + offset + 2 * (seed % 4), delay=20.0, width=8,
                       snr=SNR) for block in pulse_blocks]
    model, beats = ss.model_frames(seed + 48 * number, config, table, pulses, frames)
    return config, table, pulses, frames, model, beats


def reserved_stimulus(seed):
    return stimulus(seed, 0, RESERVED_BLOCKS, RESERVED_PULSES, RESERVED_OFFSET)


def mode_stimulus(seed):
    return stimulus(seed, 1, MODE_BLOCKS, [MODE_PULSE_BLOCK], MODE_OFFSET)


def model_triggers(model, inst, table, frames, blocks=None):
    blocks = ss.expected_blocks(frames, inst.cfg, 0) if blocks is None else blocks
    _, _, result, _ = ss.model_search(model, 0, inst.cfg, table, integer=True, blocks=blocks)
    return [item for item in result.queued if item.snr >= inst.cfg.dump_thresh]


def frame_beat(number):
    """ADC beat by which frame ``number`` has been computed."""
    return -(-ss.samples_for_frames(number + 1) // channelizer.BEAT_SAMPLES)


def enable_frames():
    """Frames at which the ring is enabled again before the second and later triggers."""
    return [search.BLOCK * (block - 1) + ENABLE_FRAME + ENABLE_STEP * k
            for k, block in enumerate(RESERVED_PULSES) if k]


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    script = io.Script()

    # Reserved phase
    config, table, pulses, frames, model, beats = reserved_stimulus(seed)
    io.write_beats(os.path.join(outdir, "beats_reserved.txt"), beats)
    inst = reserved_inst()
    triggers = model_triggers(model, inst, table, frames)
    print(f"gen: reserved phase, {len(beats)} beats, model triggers "
          f"{[ss.describe(item) for item in triggers]}, ring enabled again at frames "
          f"{enable_frames()}", flush=True)
    if len(triggers) != len(pulses):
        raise SystemExit("gen: one model trigger per pulse expected")
    script.add("chan_record", "chan_reserved.txt")
    script.add("dump_record", "dump_reserved.txt")
    script.lines.extend(ss.channel_setup(config, table).lines)
    script.add("mem_latency", 100, 100, 8)
    script.add("dump_ready", 0, 0)
    ds.ring_setup(script, RESERVED_NSEG)
    ss.write_instance(script, 0, inst)
    ss.commit(script, 0, ss.COMMIT_OK, ss.STATE_RUNNING)
    script.write(ds.inst_reg(0, ss.INST_IRQ_STATUS), 0x3F)
    script.add("adc", "beats_reserved.txt")
    enables = [None] + enable_frames()
    for k, enable in enumerate(enables):
        if enable is not None:
            script.log(f"ring enabled again at frame {enable}")
            script.write(io.RING_CTRL, 0)
            script.poll(io.RING_STATUS, 0, ds.RING_RUNNING, 20000)
            script.add("wait_beats", frame_beat(enable))
            script.write(io.RING_CTRL, 1)
            script.poll(io.RING_STATUS, ds.RING_RUNNING, 0x7, ss.RING_START_CLOCKS)
        script.log(f"trigger {k}")
        script.poll(ds.inst_reg(0, ss.BLOCK_COUNT), RESERVED_PULSES[k] + 1, 0xFFFFFFFF,
                    HELD_CLOCKS)
        script.add("wait_clocks", 3000)
        script.read(io.RING_SLOT, f"reserved{k}_RING_SLOT")
        ds.read_trigger_state(script, 0, f"reserved{k}")
        script.add("dump_hold", HOLD_AFTER_PIN)
        script.add("dump_ready", 100, 0)
        script.add("wait_clocks", HOLD_AFTER_PIN + 6000)
        ds.read_trigger_state(script, 0, f"reserved{k}_AFTER")
        script.add("dump_ready", 0, 0)
    script.add("wait_adc")
    read_end(script, "reserved", len(pulses))
    script.add("stats")

    # Mode phase
    config, table, pulses, frames, model, beats = mode_stimulus(seed)
    io.write_beats(os.path.join(outdir, "beats_mode.txt"), beats)
    inst = mode_inst()
    triggers = model_triggers(model, inst, table, frames, blocks=MODE_PULSE_BLOCK + 1)
    if len(triggers) != 1:
        raise SystemExit("gen: one model trigger expected in the mode phase")
    span = search.trigger_span(triggers[0], inst.cfg, 0, inst.dump_pre, inst.dump_post, ss.M,
                               ds.SEG_LOG2)
    print(f"gen: mode phase, {len(beats)} beats, trigger {ss.describe(triggers[0])}, span "
          f"{span}", flush=True)
    script.add("reset", RESET_CLOCKS)
    script.add("chan_record", "chan_mode.txt")
    script.add("dump_record", "dump_mode.txt")
    script.lines.extend(io.load_script("top_dump_tokens", "gen").short_setup(config).lines)
    script.add("mem_latency", 100, 100, 8)
    script.add("dump_ready", 100, 0)
    ds.ring_setup(script, MODE_NSEG)
    ss.write_instance(script, 0, inst)
    ss.commit(script, 0, ss.COMMIT_OK, ss.STATE_RUNNING)
    script.write(ds.inst_reg(0, ss.INST_IRQ_STATUS), 0x3F)
    script.add("adc", "beats_mode.txt")

    # Tables of the new mode into the shadow banks while the stream runs
    wide = io.channel_config(NEW_M)
    script.log(f"loading the tables of M = {NEW_M}")
    script.write(io.CHAN_MODE, channelizer.size_code(NEW_M) | io.SWAP_COEF | io.SWAP_GAIN
                 | ss.SWAP_DELAY)
    script.write(io.COEF_ADDR, 0)
    for value in wide.coef18:
        script.write(io.COEF_DATA, int(value) & 0x3FFFF)
    io.load_gains_only(script, wide)
    script.write(ss.DELAY_ADDR, 0)
    for value in search.unit_table(NEW_M):
        script.write(ss.DELAY_DATA, int(value))
    script.write(io.CHAN_SCALE, wide.fft_scale)

    # The change lands once the span is accepted, so the walk follows the writer across it
    script.poll(ds.inst_reg(0, ds.TRIG_STATUS), ds.TRIG_HELD, ds.TRIG_HELD, HELD_CLOCKS)
    script.log(f"mode change to M = {NEW_M} while the span is walked")
    script.write(io.CHAN_COMMIT, 1)
    script.poll(ds.inst_reg(0, ss.INST_IRQ_STATUS), ds.IRQ_DUMP_DONE, ds.IRQ_DUMP_DONE,
                HELD_CLOCKS)
    script.read(io.CHAN_STATUS, "mode_CHAN_STATUS")
    script.add("wait_adc")
    read_end(script, "mode", 1)
    script.add("stats")
    script.add("clock", "END_CLOCK")
    script.save(outdir)
    print(f"gen: {len(script.lines)} script lines", flush=True)


def read_end(script, prefix, count):
    script.add("wait_clocks", 4000)
    ds.read_trigger_state(script, 0, f"{prefix}_END")
    script.read(ds.inst_reg(0, ss.STATE), f"{prefix}_STATE")
    for k in range(count + 4):
        for word in range(4):
            script.read(ds.inst_reg(0, ss.CAND_HEAD0 + 4 * word), f"{prefix}_cand{k}_{word}")
        script.write(ds.inst_reg(0, ss.CAND_POP), 1)
    script.read(io.RING_DROP_COUNT, f"{prefix}_RING_DROP_COUNT")


if __name__ == "__main__":
    main()
