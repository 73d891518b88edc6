#!/usr/bin/env python3
"""Dump edge test: lost slots at the writer's next segment, and headers across a mode change."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import gen  # noqa: E402  before dump_stim, which puts another test's gen on the path
import dump_stim as ds  # noqa: E402
from dump_stim import io, search, ss, trigger  # noqa: E402
from cor_model import checker  # noqa: E402


def design_triggers(verdict, regs, prefix, count, inst):
    found = []
    for k in range(count + 4):
        words = [regs.get(f"{prefix}_cand{k}_{word}") for word in range(4)]
        if None in words:
            verdict.check(False, f"{prefix}: candidate {k} not read")
            break
        if any(words):
            found.append(ss.DesignCandidate(
                words[0] | ((words[1] & 0xFFFF) << 32), words[2] & 0x7FF, (words[2] >> 11) & 0x7,
                ((words[2] >> 16) & 0xFFFF) / (1 << search.SNR_FRAC_BITS), words[3] & 0xFFFF,
                (words[3] >> 16) & 0xFFFF, tuple(words)))
    over = sorted((item for item in found
                   if item.snr * (1 << search.SNR_FRAC_BITS) >= inst.cfg.dump_thresh),
                  key=lambda item: item.sample)
    verdict.check(len(over) == count, f"{prefix}: {len(over)} design candidates at the dump "
                  f"threshold, expected {count}")
    return over


def stream_frames(outdir, name):
    """Channel stream frames as (number, epoch, bytes), the epoch told by the frame length."""
    path = os.path.join(outdir, name)
    tdata, tlast, tuser = checker.read_beats(path)
    received, _ = checker.parse_chan_stream(tdata, tlast, tuser)
    frames = []
    epoch = 1
    length = None
    for number, frame in enumerate(received):
        data = ds.checker_bytes(frame.chan8)
        if length is not None and len(data) != length:
            epoch += 1
        length = len(data)
        frames.append((number, epoch, data, b"\x01" * len(data)))
    return frames


def check_reserved(verdict, outdir, regs, seed):
    """Each span either pins its oldest slots or loses them as the writer's position allows."""
    config, table, pulses, frames, model, beats = gen.reserved_stimulus(seed)
    inst = gen.reserved_inst()
    packets = ds.read_packets(verdict, outdir, "dump_reserved.txt")
    exact = stream_frames(outdir, "chan_reserved.txt")
    known = ds.model_ring_frames(model)
    triggers = gen.model_triggers(model, inst, table, frames)
    found = design_triggers(verdict, regs, "reserved", len(triggers), inst)
    reached = 0
    for k, candidate in enumerate(found):
        label = f"reserved trigger {k}"
        problems = (ds.trigger_match(candidate, triggers[k], pulses, inst.cfg)
                    if k < len(triggers) else ["no model trigger"])
        verdict.check(not problems, f"{label}: candidate {ss.describe(candidate)} against model")
        first, end, count = search.trigger_span(candidate, inst.cfg, 0, inst.dump_pre,
                                                inst.dump_post, ss.M, ds.SEG_LOG2)
        got = [packet for packet in packets if packet.trigger_number == k]
        status = regs.get(f"reserved{k}_TRIG_STATUS")
        if not got:
            verdict.check(status is not None and status & (ds.TRIG_REASON_MASK | ds.TRIG_HELD)
                          == trigger.TRIG_NO_SLOT,
                          f"{label}: span {first} to {end} sent nothing and was refused with "
                          f"no slot (TRIG_STATUS {status})")
            reached += 1
            continue

        # Slot 0 of this enable, from the first packet's table entry
        head = got[0]
        base = head.seq * ds.SEG_BYTES + head.header[4]
        frame_bytes = 4 * ss.M
        start = head.header[3] - base // frame_bytes
        verdict.check(base % frame_bytes == 0, f"{label}: slot 0 of this enable starts at frame "
                      f"{start}")
        model_slots = trigger.slot_stream([item for item in known if item[0] >= start],
                                          ds.SEG_LOG2)
        exact_slots = trigger.slot_stream([item for item in exact if item[0] >= start],
                                          ds.SEG_LOG2)
        ready = search.BLOCK * (gen.RESERVED_PULSES[k] + 1) + search.delay_max(inst.cfg)
        writer_low = (ready - 2 - start) * frame_bytes // ds.SEG_BYTES
        writer_high = regs.get(f"reserved{k}_RING_SLOT", 0)
        received = [packet.seq for packet in got]

        def lost(seqs, seen):
            return [seq for seq in seqs if seq < seen[0]] if seen else list(seqs)

        walk = ds.check_span(verdict, label, got, first, end, 0, k, model_slots, exact_slots,
                             inst.pin_quota, lost=lost,
                             start_seq=trigger.walk_start(writer_low, gen.RESERVED_NSEG))
        member = [slot.seq for slot in trigger.span_slots(model_slots, first, end)[0]]
        verdict.check(ds.lost_boundary_ok(member, received, writer_low, writer_high,
                                          gen.RESERVED_NSEG),
                      f"{label}: slots {member}, first pinned {received[0]}, the writer between "
                      f"slots {writer_low} and {writer_high}")
        if walk.lost or walk.older_lost:
            reached += 1
        verdict.check(status is not None and status & (ds.TRIG_HELD | ds.TRIG_PINNED_MASK)
                      == ds.TRIG_HELD | (len(walk.pinned) << ds.TRIG_PINNED_SHIFT),
                      f"{label}: TRIG_STATUS {status} while held, {len(walk.pinned)} pinned")
        after = regs.get(f"reserved{k}_AFTER_TRIG_STATUS")
        verdict.check(after is not None and after & (ds.TRIG_HELD | ds.TRIG_PINNED_MASK) == 0,
                      f"{label}: span released after its dump (TRIG_STATUS {after})")
    verdict.check(reached >= 1, f"the oldest slot was lost at the writer's position in {reached} "
                  f"of {len(found)} triggers")
    verdict.check(regs.get("reserved_RING_DROP_COUNT") == 0,
                  f"reserved: RING_DROP_COUNT {regs.get('reserved_RING_DROP_COUNT')}")


def check_mode(verdict, outdir, regs, seed):
    """A span across a change to M = 768: an early-closed slot and slots starting inside frames."""
    config, table, pulses, frames, model, beats = gen.mode_stimulus(seed)
    inst = gen.mode_inst()
    packets = ds.read_packets(verdict, outdir, "dump_mode.txt")
    exact = stream_frames(outdir, "chan_mode.txt")
    change = next((number for number, epoch, _, _ in exact if epoch > 1), None)
    verdict.check(change is not None, f"mode: the channel stream changes length at frame {change}")
    if change is None:
        return

    # The model knows the old mode's frames, the new mode's bytes come from the channel stream
    known = {item[0]: item for item in ds.model_ring_frames(model)}
    model_frames = []
    for number, epoch, data, _ in exact:
        if number < change and number in known:
            model_frames.append((number, epoch, known[number][2], known[number][3]))
        else:
            model_frames.append((number, epoch, data, bytes(len(data))))
    model_slots = trigger.slot_stream(model_frames, ds.SEG_LOG2)
    exact_slots = trigger.slot_stream(exact, ds.SEG_LOG2)
    triggers = gen.model_triggers(model, inst, table, frames, blocks=gen.MODE_PULSE_BLOCK + 1)
    found = design_triggers(verdict, regs, "mode", 1, inst)
    if not found:
        return
    candidate = found[0]
    verdict.check(not ds.trigger_match(candidate, triggers[0], pulses, inst.cfg),
                  f"mode: candidate {ss.describe(candidate)} against model "
                  f"{ss.describe(triggers[0])}")
    first, end, count = search.trigger_span(candidate, inst.cfg, 0, inst.dump_pre,
                                            inst.dump_post, ss.M, ds.SEG_LOG2)
    walk = ds.check_span(verdict, "mode", packets, first, end, 0, 0, model_slots, exact_slots,
                         inst.pin_quota, lost=())
    pinned = walk.pinned
    early = [slot.seq for slot in pinned if slot.epoch == 1 and slot.valid_bytes < ds.SEG_BYTES]
    inside = [slot.seq for slot in pinned
              if slot.epoch == 2 and slot.first_frame is not None and slot.frame_offset > 0]
    verdict.check(bool(early), f"mode: a slot closed early by the mode change was dumped {early}")
    verdict.check(bool(inside), f"mode: an M = {gen.NEW_M} slot starting inside a frame was "
                  f"dumped {inside}")
    verdict.check(walk.cut, f"mode: the walk reached the quota of {inst.pin_quota} and cut the "
                  f"span")
    status = regs.get("mode_CHAN_STATUS")
    verdict.check(status is not None and (status >> 8) & 0xFF == 2 and not status & 0x3,
                  f"mode: CHAN_STATUS {status}, epoch 2, change done")
    status = regs.get("mode_END_TRIG_STATUS")
    verdict.check(status is not None and status & (ds.TRIG_HELD | ds.TRIG_PINNED_MASK) == 0,
                  f"mode: span released (TRIG_STATUS {status})")
    value = regs.get("mode_END_DUMP_COUNT")
    verdict.check(value == len(pinned), f"mode: DUMP_COUNT {value}, model {len(pinned)}")
    verdict.check(regs.get("mode_RING_DROP_COUNT") == 0,
                  f"mode: RING_DROP_COUNT {regs.get('mode_RING_DROP_COUNT')}")


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_dump_edges")
    ds.require_files(verdict, outdir, ["regs_out.txt"] + [
        f"{kind}_{name}.txt" for name in ("reserved", "mode") for kind in ("chan", "dump")])
    regs = io.read_regs(outdir)
    verdict.info(f"run ended at clock {regs.get('END_CLOCK')}")
    verdict.info("phase reserved")
    check_reserved(verdict, outdir, regs, seed)
    verdict.info("phase mode")
    check_mode(verdict, outdir, regs, seed)
    verdict.finish()


if __name__ == "__main__":
    main()
