#!/usr/bin/env python3
"""Dump fault test: a failed dump read, a restart and a fault of the holder, and a ring stop."""

import dataclasses
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_dump_span"))
sys.path.insert(0, os.path.join(HERE, "..", "top_dump_tokens"))

import dump_stim as ds  # noqa: E402
from dump_stim import io, search, ss, trigger  # noqa: E402

NSEG = 16
BLOCKS = 4
PULSE_BLOCK = 2
PULSE_OFFSET = 120
SNR = 20.0
RESET_CLOCKS = 16
PIN_CLOCKS = 200000
DUMP_CLOCKS = 60000
PAGE = 4096

# The failed page lies in the first packet, this many pages into its segment
ERROR_PAGE = 5

# The stop comes this many beats into the first packet, while the sink takes 40%
STOP_AT_BEAT = 400
STOP_READY = 40


@dataclasses.dataclass
class Phase:
    name: str
    insts: dict


def cfg(**fields):
    base = dict(nsk=256, norm_log2=5, snr_thresh=7 << 8, dump_thresh=10 << 8, warmup=2,
                dm_tol=3, time_tol=8, width_tol=2, block_quota=16)
    base.update(fields)
    return search.SearchConfig(**base)


def holder(index, **fields):
    inst = ss.Instance(cfg(ndm=8, dm_step=768, nf=2), ss.window_of(index), pin_quota=4,
                       token_rate=0xFFFF, token_depth=4, dump_pre=80, dump_post=40)
    return dataclasses.replace(inst, **fields)


def phases():
    return [
        Phase("error", {0: holder(0)}),
        Phase("holder", {0: holder(0), 2: dataclasses.replace(
            holder(2), cfg=cfg(ndm=12, dm_step=512, nf=2), dump_pre=20)}),
        Phase("stop", {0: holder(0)}),
    ]


def phase_stimulus(seed, number):
    config = ss.channel_config()
    table = ss.delay_table()
    frames = ss.stream_frames(BLOCKS, 1)
    pulses = [ss.Pulse(frame=search.BLOCK * PULSE_BLOCK + PULSE_OFFSET + 2 * (seed % 4),
                       delay=20.0, width=8, snr=SNR)]
    model, beats = ss.model_frames(seed + 32 * number, config, table, pulses, frames)
    return config, table, pulses, frames, model, beats


def model_span(model, inst, table, frames):
    """The model's one trigger of an instance, its span and its slots."""
    blocks = ss.expected_blocks(frames, inst.cfg, 0)
    _, _, result, _ = ss.model_search(model, 0, inst.cfg, table, integer=True, blocks=blocks)
    triggers = [item for item in result.queued if item.snr >= inst.cfg.dump_thresh]
    if len(triggers) != 1:
        raise SystemExit(f"gen: {len(triggers)} model triggers, expected one")
    first, end, count = search.trigger_span(triggers[0], inst.cfg, 0, inst.dump_pre,
                                            inst.dump_post, ss.M, ds.SEG_LOG2)
    slots = trigger.slot_stream(ds.model_ring_frames(model), ds.SEG_LOG2)
    member, _ = trigger.span_slots(slots, first, end)
    return triggers[0], (first, end, count), [slot.seq for slot in member], blocks


def error_page(seq):
    """Address range of the failed page in the segment of slot seq (no segment is skipped)."""
    low = ss.RING_BASE + (seq % NSEG) * ds.SEG_BYTES + ERROR_PAGE * PAGE
    return low, low + PAGE - 1


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    script = io.Script()
    for number, phase in enumerate(phases()):
        config, table, pulses, frames, model, beats = phase_stimulus(seed, number)
        io.write_beats(os.path.join(outdir, f"beats_{phase.name}.txt"), beats)
        spans = {}
        for index, inst in phase.insts.items():
            candidate, span, seqs, blocks = model_span(model, inst, table, frames)
            spans[index] = seqs
            print(f"gen: phase {phase.name} instance {index}: trigger {ss.describe(candidate)}, "
                  f"frames {span[0]} to {span[1]}, slots {seqs}", flush=True)
            if index == 0 and len(seqs) < 3:
                raise SystemExit("gen: the span needs three slots")

        # Reset, mode, ring and instances
        if number:
            script.add("reset", RESET_CLOCKS)
            script.add("mem_clear_errors")
        script.add("chan_record", f"chan_{phase.name}.txt")
        script.add("dump_record", f"dump_{phase.name}.txt")
        setup = ss.channel_setup(config, table) if not number else \
            io.load_script("top_dump_tokens", "gen").short_setup(config)
        script.lines.extend(setup.lines)
        script.add("mem_latency", 100, 100, 8)
        script.add("dump_ready", 0, 0)
        ds.ring_setup(script, NSEG)
        script.write(io.IRQ_STATUS, 0xFF)
        for index, inst in phase.insts.items():
            ss.write_instance(script, index, inst)
            ss.commit(script, index, ss.COMMIT_OK, ss.STATE_RUNNING)
            script.write(ds.inst_reg(index, ss.INST_IRQ_STATUS), 0x3F)
        script.add("adc", f"beats_{phase.name}.txt")
        for index in phase.insts:
            script.poll(ds.inst_reg(index, ds.TRIG_STATUS), ds.TRIG_HELD, ds.TRIG_HELD, PIN_CLOCKS)
        script.add("wait_clocks", 2 * ds.SEGMENT_CLOCKS)
        for index in phase.insts:
            ds.read_trigger_state(script, index, f"{phase.name}{index}_PINNED")
        if phase.name == "error":
            run_error(script, spans[0])
        elif phase.name == "holder":
            run_holder(script, phase)
        else:
            run_stop(script)
        script.add("wait_adc")
        script.add("wait_clocks", 4000)
        for index in phase.insts:
            prefix = f"{phase.name}{index}"
            ds.read_trigger_state(script, index, f"{prefix}_END")
            script.read(ds.inst_reg(index, ss.STATE), f"{prefix}_STATE")
            script.read(ds.inst_reg(index, ss.START_FRAME), f"{prefix}_START_FRAME")
            script.read(ds.inst_reg(index, ss.INST_IRQ_STATUS), f"{prefix}_IRQ_STATUS")
            for k in range(4):
                for word in range(4):
                    script.read(ds.inst_reg(index, ss.CAND_HEAD0 + 4 * word),
                                f"{prefix}_cand{k}_{word}")
                script.write(ds.inst_reg(index, ss.CAND_POP), 1)
        for name in ("RING_STATUS", "RING_CTRL", "RING_DROP_COUNT", "IRQ_STATUS"):
            script.read(getattr(io, name), f"{phase.name}_{name}")
        if phase.name == "error":
            script.log("a write of 0 clears the ring fault, and the ring starts again")
            script.write(io.RING_CTRL, 0)
            script.poll(io.RING_STATUS, 0, 0x7, 20000)
            script.write(io.RING_CTRL, 1)
            script.poll(io.RING_STATUS, ds.RING_RUNNING, 0x7, ss.RING_START_CLOCKS)
        script.add("stats")
    script.add("clock", "END_CLOCK")
    script.save(outdir)
    print(f"gen: {len(script.lines)} script lines", flush=True)


def run_error(script, seqs):
    """An error response on a page of the first packet's segment."""
    low, high = error_page(seqs[0])
    script.log(f"dump reads of {low:x} to {high:x} answer SLVERR")
    script.add("mem_read_error", f"{low:x}", f"{high:x}", ds.RESP_SLVERR)
    script.add("dump_ready", 100, 0)
    script.poll(io.RING_STATUS, ds.RING_FAULT, ds.RING_FAULT, DUMP_CLOCKS)
    script.poll(ds.inst_reg(0, ds.TRIG_STATUS), 0, ds.TRIG_HELD, DUMP_CLOCKS)
    script.expect(io.RING_CTRL, 1, 1)


def run_holder(script, phase):
    """Instance 0 restarts by a commit and instance 2 faults while both hold their spans."""
    moved = dataclasses.replace(phase.insts[0], window_base=ss.window_of(1))
    script.log("instance 0 moves its window, which restarts its stream")
    ss.write_instance(script, 0, moved)
    ss.commit(script, 0, ss.COMMIT_OK, ss.STATE_RUNNING)
    inst = phase.insts[2]
    script.log("instance 2 faulted by an error response in its window")
    script.add("mem_error", f"{inst.window_base:x}",
               f"{inst.window_base + inst.window_size - 1:x}", ds.RESP_SLVERR)
    script.poll(ds.inst_reg(2, ss.STATE), ss.STATE_FAULTED, ss.STATE_MASK, 40000)
    for index in phase.insts:
        ds.read_trigger_state(script, index, f"holder{index}_CHANGED")
    script.add("dump_ready", 70, 0)
    for index in phase.insts:
        script.poll(ds.inst_reg(index, ss.INST_IRQ_STATUS), ds.IRQ_DUMP_DONE, ds.IRQ_DUMP_DONE,
                    DUMP_CLOCKS)


def run_stop(script):
    """A ring stop while the first packet is on the stream."""
    script.add("dump_ready", STOP_READY, 0)
    script.add("wait_dump_beats", STOP_AT_BEAT, DUMP_CLOCKS)
    script.write(io.RING_CTRL, 0)
    script.read(io.RING_STATUS, "stop_RING_STATUS_AT_STOP")
    script.add("dump_ready", 100, 0)
    script.poll(io.RING_STATUS, 0, ds.RING_RUNNING, DUMP_CLOCKS)
    script.read(io.RING_STATUS, "stop_RING_STATUS_STOPPED")
    script.add("dump_ready", STOP_READY, 0)


if __name__ == "__main__":
    main()
