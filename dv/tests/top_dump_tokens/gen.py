#!/usr/bin/env python3
"""Trigger refusal test: token buckets, quota, busy spans, no slot and a stopped ring."""

import dataclasses
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_dump_span"))

import dump_stim as ds  # noqa: E402
from dump_stim import io, search, ss, trigger  # noqa: E402

SNR = 20.0
PULSE_OFFSET = 100
RESET_CLOCKS = 16
DECIDE_CLOCKS = 200000

# Bucket of the burst instance: two tokens take 1.5 block periods to refill
BURST_RATE = 21845
BURST_DEPTH = 2


@dataclasses.dataclass
class Phase:
    """One phase of the test, run after a reset."""

    name: str
    nseg: int
    blocks: int
    pulse_blocks: list
    insts: dict
    pulse_offset: int = PULSE_OFFSET


def quiet_cfg(**fields):
    base = dict(nsk=256, norm_log2=5, snr_thresh=7 << 8, dump_thresh=10 << 8, warmup=2,
                dm_tol=3, time_tol=8, width_tol=2, block_quota=16)
    base.update(fields)
    return search.SearchConfig(**base)


def phases():
    """Bucket burst, busy spans, and a ring that loses the span and then stops."""
    burst = Phase("burst", 16, 6, [2, 3, 4, 5], {
        0: ss.Instance(quiet_cfg(ndm=8, dm_step=768, nf=2), ss.window_of(0), pin_quota=2,
                       token_rate=BURST_RATE, token_depth=BURST_DEPTH),
        1: ss.Instance(quiet_cfg(ndm=8, dm_step=768, nf=4), ss.window_of(1), pin_quota=1,
                       token_rate=0xFFFF, token_depth=4),
        2: ss.Instance(quiet_cfg(ndm=12, dm_step=512, nf=2), ss.window_of(2), pin_quota=2,
                       token_rate=0, token_depth=4),
    })
    busy = Phase("busy", 16, 6, [2, 3, 4, 5], {
        0: ss.Instance(quiet_cfg(ndm=8, dm_step=768, nf=2), ss.window_of(0), pin_quota=4,
                       token_rate=0xFFFF, token_depth=4, dump_pre=40, dump_post=60),
    })
    lost = Phase("lost", 4, 4, [2, 3], {
        0: ss.Instance(quiet_cfg(ndm=8, dm_step=768, nf=2), ss.window_of(0), pin_quota=2,
                       token_rate=0xFFFF, token_depth=4),
    }, pulse_offset=10)
    return [burst, busy, lost]


def phase_stimulus(seed, index, phase):
    config = ss.channel_config()
    table = ss.delay_table()
    frames = ss.stream_frames(phase.blocks, 1)
    pulses = [ss.Pulse(frame=search.BLOCK * block + phase.pulse_offset + 2 * (seed % 4),
                       delay=20.0, width=8, snr=SNR) for block in phase.pulse_blocks]
    model, beats = ss.model_frames(seed + 16 * index, config, table, pulses, frames)
    return config, table, pulses, frames, model, beats


def model_triggers(model, inst, table, frames):
    """Model candidates and the triggers among them, one per pulse expected."""
    blocks = ss.expected_blocks(frames, inst.cfg, 0)
    _, _, result, _ = ss.model_search(model, 0, inst.cfg, table, integer=True, blocks=blocks)
    triggers = [item for item in result.queued if item.snr >= inst.cfg.dump_thresh]
    return result, triggers, blocks


def expected_codes(count):
    """Outcome of each trigger of the burst instance, from the bucket stepped by block periods.

    The first trigger finds a full bucket, and each later one comes one
    block period after the one before.
    """
    bucket = trigger.TokenBucket(BURST_RATE, BURST_DEPTH)
    bucket.run(10 ** 7)
    codes = []
    for k in range(count):
        if k:
            bucket.run(ds.BLOCK_CLOCKS)
        code = trigger.refusal(True, True, False, 2, 2, bucket.whole)
        if code == trigger.TRIG_OK:
            bucket.take(2)
        codes.append(code)
    return codes


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    script = io.Script()
    for number, phase in enumerate(phases()):
        config, table, pulses, frames, model, beats = phase_stimulus(seed, number, phase)
        beats_name = f"beats_{phase.name}.txt"
        io.write_beats(os.path.join(outdir, beats_name), beats)
        print(f"gen: phase {phase.name}, {len(beats)} beats, pulses at "
              f"{[pulse.frame for pulse in pulses]}", flush=True)
        for index, inst in phase.insts.items():
            result, triggers, blocks = model_triggers(model, inst, table, frames)
            if len(triggers) != len(pulses):
                raise SystemExit(f"gen: phase {phase.name} instance {index} has "
                                 f"{len(triggers)} model triggers for {len(pulses)} pulses")
            spans = [search.trigger_span(item, inst.cfg, 0, inst.dump_pre, inst.dump_post, ss.M,
                                         ds.SEG_LOG2) for item in triggers]
            print(f"gen:   instance {index}, {blocks} blocks, spans {spans}", flush=True)

        # Reset, mode, ring and instances
        if number:
            script.add("reset", RESET_CLOCKS)
        script.add("chan_record", f"chan_{phase.name}.txt")
        script.add("dump_record", f"dump_{phase.name}.txt")
        setup = ss.channel_setup(config, table) if not number else short_setup(config)
        script.lines.extend(setup.lines)
        script.add("mem_latency", 100, 100, 8)
        script.add("dump_ready", 100, 0)
        ds.ring_setup(script, phase.nseg)
        for index, inst in phase.insts.items():
            ss.write_instance(script, index, inst)
            script.add("clock", f"{phase.name}{index}_COMMIT_CLOCK")
            ss.commit(script, index, ss.COMMIT_OK, ss.STATE_RUNNING)

        # Refill from empty, timed against the rate, while the stream starts
        script.add("adc", f"beats_{phase.name}.txt")
        for index, inst in phase.insts.items():
            if inst.token_rate:
                script.poll(ds.inst_reg(index, ds.TOKEN_LEVEL), inst.token_depth,
                            ds.TOKEN_LEVEL_MASK, 40000)
                script.add("clock", f"{phase.name}{index}_FULL_CLOCK")
            else:
                script.expect(ds.inst_reg(index, ds.TOKEN_LEVEL), 0, ds.TOKEN_LEVEL_MASK)
        prefix = phase.name
        if phase.name == "burst":
            run_burst(script, phase, frames, prefix)
        elif phase.name == "busy":
            run_busy(script, phase, frames, prefix)
        else:
            run_lost(script, phase, frames, prefix)
        script.add("stats")
    script.add("clock", "END_CLOCK")
    script.save(outdir)
    print(f"gen: {len(script.lines)} script lines", flush=True)


def short_setup(config):
    """The mode after a reset, from the banks loaded before it.

    A reset keeps the table contents and makes bank 0 active, so the swap
    at the commit brings back bank 1, which holds the tables loaded in the
    first phase.
    """
    script = io.Script()
    script.log(f"mode M = {config.M} from the tables kept across the reset")
    script.write(io.CHAN_SCALE, config.fft_scale)
    script.write(io.CHAN_SHIFT, config.pfb_shift | (config.req_shift << 8))
    code = io.channelizer.size_code(config.M)
    script.write(io.CHAN_MODE, code | io.SWAP_COEF | io.SWAP_GAIN | ss.SWAP_DELAY)
    script.write(io.CHAN_COMMIT, 1)
    script.add("wait_clocks", ss.MODE_DECIDE_CLOCKS)
    script.expect(io.CHAN_STATUS, 0, io.STATUS_REFUSED)
    return script


def read_end(script, phase, frames, prefix):
    """Wait for every block, then read the counters and candidates of the phase."""
    for index, inst in phase.insts.items():
        blocks = ss.expected_blocks(frames, inst.cfg, 0)
        script.poll(ds.inst_reg(index, ss.BLOCK_COUNT), blocks, 0xFFFFFFFF, 100000)
    script.add("wait_clocks", 8000)
    for index in phase.insts:
        ds.read_trigger_state(script, index, f"{prefix}{index}")
        script.read(ds.inst_reg(index, ss.STATE), f"{prefix}{index}_STATE")
        for k in range(len(phase.pulse_blocks) + 4):
            for word in range(4):
                script.read(ds.inst_reg(index, ss.CAND_HEAD0 + 4 * word),
                            f"{prefix}{index}_cand{k}_{word}")
            script.write(ds.inst_reg(index, ss.CAND_POP), 1)
    script.read(io.RING_DROP_COUNT, f"{prefix}_RING_DROP_COUNT")
    script.read(io.RING_STATUS, f"{prefix}_RING_STATUS")


def run_burst(script, phase, frames, prefix):
    """Triggers one block apart against a bucket that refills two tokens in 1.5 blocks."""
    script.add("wait_adc")
    read_end(script, phase, frames, prefix)

    # The bucket refills to its depth, and a commit that lowers the depth cuts the level
    script.log("lowering the burst instance's depth below its level")
    script.poll(ds.inst_reg(0, ds.TOKEN_LEVEL), BURST_DEPTH, ds.TOKEN_LEVEL_MASK, 40000)
    lowered = dataclasses.replace(phase.insts[0], token_depth=1)
    ss.write_instance(script, 0, lowered)
    ss.commit(script, 0, ss.COMMIT_OK, ss.STATE_RUNNING)
    script.expect(ds.inst_reg(0, ds.TOKEN_LEVEL), 1, ds.TOKEN_LEVEL_MASK)
    script.expect(ds.inst_reg(2, ds.TOKEN_LEVEL), 0, ds.TOKEN_LEVEL_MASK)
    script.expect(ds.inst_reg(1, ds.TOKEN_LEVEL), 4, ds.TOKEN_LEVEL_MASK)


def run_busy(script, phase, frames, prefix):
    """A span held by a stalled sink refuses the next triggers as busy."""
    script.add("dump_ready", 0, 0)
    script.log("sink held until the triggers of blocks 3 and 4 have been refused")
    script.poll(ds.inst_reg(0, ds.TRIG_STATUS), ds.TRIG_HELD, ds.TRIG_HELD, DECIDE_CLOCKS)
    script.poll(ds.inst_reg(0, ss.TRIG_REFUSED_COUNT), 2, 0xFFFFFFFF, DECIDE_CLOCKS)
    ds.read_trigger_state(script, 0, f"{prefix}_HELD")
    script.add("dump_ready", 100, 0)
    script.poll(ds.inst_reg(0, ss.INST_IRQ_STATUS), ds.IRQ_DUMP_DONE, ds.IRQ_DUMP_DONE, 50000)
    script.write(ds.inst_reg(0, ss.INST_IRQ_STATUS), ds.IRQ_DUMP_DONE)
    script.add("wait_adc")
    read_end(script, phase, frames, prefix)


def run_lost(script, phase, frames, prefix):
    """A span overwritten before its trigger, then a trigger while the ring is stopped."""
    script.poll(ds.inst_reg(0, ss.TRIG_REFUSED_COUNT), 1, 0xFFFFFFFF, DECIDE_CLOCKS)
    ds.read_trigger_state(script, 0, f"{prefix}_NO_SLOT")
    script.log("ring stopped before the second trigger")
    script.write(io.RING_CTRL, 0)
    script.poll(io.RING_STATUS, 0, ds.RING_RUNNING, 20000)
    script.add("wait_adc")
    read_end(script, phase, frames, prefix)


if __name__ == "__main__":
    main()
