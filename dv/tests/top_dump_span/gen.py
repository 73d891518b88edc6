#!/usr/bin/env python3
"""Dump test: overlapping spans across the ring end, a reconfiguration and dump backpressure."""

import dataclasses
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import dump_stim as ds  # noqa: E402
from dump_stim import io, search, ss  # noqa: E402

NSEG = 16
BLOCKS = 12
SNR = 20.0

# Quotas: A's is cut to 0 while it holds its span, B's raise is refused until both spans are gone
QUOTA_A = 4
QUOTA_C = 6

# Frames before the candidate in each span. C's span starts three segments before A's, so
# the round robin sends all of A's span while C still holds the shared segments, whichever
# instance the reader serves first.
PRE_A = 40
PRE_C = 240

# Sink stalls: held until both spans are pinned, then random with a long hold inside the dump
READY_PERCENT = 60
READY_PERIOD = 7
HOLD_AT_BEAT = 1500
HOLD_CLOCKS = 6000
PIN_CLOCKS = 200000
DUMP_CLOCKS = 80000

# Clocks after the stream for the last block to be searched
END_CLOCKS = 40000

# Hold after A's dump, long enough for the writer to pass every unpinned segment
WRAP_HOLD_CLOCKS = 70000


def instances():
    """A and C see the pulse and dump around it, B is quiet and is reconfigured, D stays idle."""
    quiet = dict(nsk=256, norm_log2=5, snr_thresh=0xFFFF, dump_thresh=0xFFFF, warmup=2)
    common = dict(nsk=256, norm_log2=5, snr_thresh=7 << 8, dump_thresh=10 << 8, warmup=2,
                  dm_tol=3, time_tol=8, width_tol=2, block_quota=16)
    a = ss.Instance(search.SearchConfig(ndm=8, dm0=0, dm_step=768, nt=1, nf=2, **common),
                    ss.window_of(0), pin_quota=QUOTA_A, token_rate=0xFFFF, token_depth=6,
                    dump_pre=PRE_A, dump_post=0)
    b = ss.Instance(search.SearchConfig(ndm=2, dm0=0, dm_step=256, nt=1, nf=4, **quiet),
                    ss.window_of(1), pin_quota=0)
    c = ss.Instance(search.SearchConfig(ndm=12, dm0=0, dm_step=512, nt=1, nf=2, **common),
                    ss.window_of(2), pin_quota=QUOTA_C, token_rate=0xFFFF, token_depth=6,
                    dump_pre=PRE_C, dump_post=0)
    return [a, b, c]


def pulse(seed):
    """A pulse just after the ring's first wrap at frame NSEG x 64."""
    frames_per_segment = ds.SEG_BYTES // (4 * ss.M)
    return ss.Pulse(frame=NSEG * frames_per_segment + 6 + 2 * (seed % 4), delay=20.0, width=8,
                    snr=SNR)


def stimulus(seed):
    config = ss.channel_config()
    table = ss.delay_table()
    frames = ss.stream_frames(BLOCKS, 1)
    return instances(), config, table, [pulse(seed)], frames


def model_candidates(model, inst, table, frames):
    blocks = ss.expected_blocks(frames, inst.cfg, 0)
    _, _, result, _ = ss.model_search(model, 0, inst.cfg, table, integer=True, blocks=blocks)
    return result, blocks


def expected_spans(seed):
    """Model triggers of A and C with their spans and walks, keyed by instance."""
    insts, config, table, pulses, frames = stimulus(seed)
    model, beats = ss.model_frames(seed, config, table, pulses, frames)
    slots = ds.trigger.slot_stream(ds.model_ring_frames(model), ds.SEG_LOG2)
    spans = {}
    for index, inst in ((0, insts[0]), (2, insts[2])):
        result, blocks = model_candidates(model, inst, table, frames)
        triggers = [item for item in result.queued if item.snr >= inst.cfg.dump_thresh]
        if len(triggers) != 1:
            raise SystemExit(f"instance {index} has {len(triggers)} model triggers, expected one")
        first, end, count = search.trigger_span(triggers[0], inst.cfg, 0, inst.dump_pre,
                                                inst.dump_post, ss.M, ds.SEG_LOG2)
        member, _ = ds.trigger.span_slots(slots, first, end)
        spans[index] = dict(candidate=triggers[0], first=first, end=end, count=count,
                            member=[slot.seq for slot in member], result=result, blocks=blocks,
                            pinned=min(len(member), inst.pin_quota))
    return insts, config, table, pulses, frames, model, beats, spans


def raised_quota(spans):
    """B's quota that the pinned segments of A push over NSEG - 2, and that fits without them."""
    return NSEG - 2 - max(QUOTA_C, spans[2]["pinned"]) - spans[0]["pinned"] + 1


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    insts, config, table, pulses, frames, model, beats, spans = expected_spans(seed)
    a, b, c = insts
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    print(f"gen: {len(beats)} beats, {len(model)} frames, pulse at frame {pulses[0].frame}",
          flush=True)
    for index, span in spans.items():
        print(f"gen: instance {index} trigger {ss.describe(span['candidate'])}, frames "
              f"{span['first']} to {span['end']}, {span['count']} segments at most, slots "
              f"{span['member']}, {span['blocks']} blocks", flush=True)
    quota_b = raised_quota(spans)
    if QUOTA_C + quota_b > NSEG - 2 or spans[0]["pinned"] < 1:
        raise SystemExit("gen: B's raised quota would be refused without the pins")
    print(f"gen: B's quota raised to {quota_b}", flush=True)

    script = ss.channel_setup(config, table)
    script.add("mem_latency", 100, 100, 8)
    script.add("dump_ready", 0, 0)
    ds.ring_setup(script, NSEG)
    for index, inst in enumerate(insts):
        ss.write_instance(script, index, inst)
        ss.commit(script, index, ss.COMMIT_OK, ss.STATE_RUNNING)
    script.log("bucket refill to the depth before the stream")
    script.add("wait_clocks", 6 * 4096 + 200)
    for index in (0, 2):
        script.expect(ds.inst_reg(index, ds.TOKEN_LEVEL), 6, ds.TOKEN_LEVEL_MASK)
    script.add("adc", "beats.txt")

    # Both spans pinned while the sink is held
    script.log("waiting for both spans to be pinned")
    for index in (0, 2):
        script.poll(ds.inst_reg(index, ds.TRIG_STATUS), ds.TRIG_HELD, ds.TRIG_HELD, PIN_CLOCKS)
    script.add("wait_clocks", 2 * ds.SEGMENT_CLOCKS)
    script.read(io.RING_SLOT, "RING_SLOT_PINNED")
    for index, tag in ((0, "A"), (2, "C")):
        ds.read_trigger_state(script, index, f"{tag}_PINNED")

    # Reconfigure B while both spans are held, then the review's quota cut
    script.log("B's grid widened while A and C hold their spans")
    b_wide = dataclasses.replace(b, cfg=dataclasses.replace(b.cfg, ndm=4))
    ss.write_instance(script, 1, b_wide)
    ss.commit(script, 1, ss.COMMIT_OK, ss.STATE_RUNNING)
    script.log("A's quota cut to 0 while A holds its span, accepted")
    a_cut = dataclasses.replace(a, pin_quota=0)
    ss.write_instance(script, 0, a_cut)
    ss.commit(script, 0, ss.COMMIT_OK, ss.STATE_RUNNING)
    script.log("B's quota raised, refused while the pinned segments count")
    b_raised = dataclasses.replace(b_wide, pin_quota=quota_b)
    ss.write_instance(script, 1, b_raised)
    ss.commit(script, 1, ss.COMMIT_QUOTA, ss.STATE_RUNNING)

    # Release the sink with random stalls and one long hold
    script.add("clock", "CLOCK_RELEASE")
    for index, tag in ((0, "A"), (1, "B"), (2, "C")):
        script.read(ds.inst_reg(index, ss.BLOCK_COUNT), f"{tag}_BLOCKS_RELEASE")
    script.add("dump_ready", READY_PERCENT, READY_PERIOD)
    script.add("wait_dump_beats", HOLD_AT_BEAT, DUMP_CLOCKS)
    script.add("dump_hold", HOLD_CLOCKS)
    script.poll(ds.inst_reg(0, ss.INST_IRQ_STATUS), ds.IRQ_DUMP_DONE, ds.IRQ_DUMP_DONE,
                DUMP_CLOCKS)

    # Shared segments stay pinned by C while the writer passes every other segment
    script.log("sink held after A's dump while the writer wraps the ring")
    script.add("dump_hold", WRAP_HOLD_CLOCKS + 2000)
    script.read(io.RING_SLOT, "RING_SLOT_WRAP_START")
    script.add("clock", "CLOCK_WRAP_START")
    for index, tag in ((0, "A"), (1, "B"), (2, "C")):
        script.read(ds.inst_reg(index, ss.BLOCK_COUNT), f"{tag}_BLOCKS_WRAP_START")
    ds.read_trigger_state(script, 2, "C_WRAP_START")
    script.add("wait_clocks", WRAP_HOLD_CLOCKS)
    script.read(io.RING_SLOT, "RING_SLOT_WRAP_END")
    script.add("clock", "CLOCK_WRAP_END")
    for index, tag in ((0, "A"), (1, "B"), (2, "C")):
        script.read(ds.inst_reg(index, ss.BLOCK_COUNT), f"{tag}_BLOCKS_WRAP_END")
    ds.read_trigger_state(script, 2, "C_WRAP_END")
    script.poll(ds.inst_reg(2, ss.INST_IRQ_STATUS), ds.IRQ_DUMP_DONE, ds.IRQ_DUMP_DONE,
                DUMP_CLOCKS)
    script.add("clock", "CLOCK_DUMPED")
    for index, tag in ((0, "A"), (1, "B"), (2, "C")):
        script.read(ds.inst_reg(index, ss.BLOCK_COUNT), f"{tag}_BLOCKS_DUMPED")
        ds.read_trigger_state(script, index, f"{tag}_DUMPED")
    script.log("B's quota raised again once both spans are gone, accepted")
    ss.commit(script, 1, ss.COMMIT_OK, ss.STATE_RUNNING)

    # End of the stream, judged by the check
    script.add("wait_adc")
    script.add("dump_ready", 100, 0)
    script.add("wait_clocks", END_CLOCKS)
    script.read(io.RING_DROP_COUNT, "RING_DROP_COUNT")
    script.read(io.RING_STATUS, "RING_STATUS")
    for index in (0, 2):
        ss.read_candidates(script, index, len(spans[index]["result"].queued) + 2)
    for index in range(3):
        ss.read_counters(script, index)
    script.add("stats")
    script.add("clock", "END_CLOCK")
    script.save(outdir)
    print(f"gen: {len(script.lines)} script lines", flush=True)


if __name__ == "__main__":
    main()
