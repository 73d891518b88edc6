#!/usr/bin/env python3
"""Dump fault test: marked beats, released spans, held spans and the stop, against the model."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import gen  # noqa: E402  before dump_stim, which puts another test's gen on the path
import dump_stim as ds  # noqa: E402
from dump_stim import io, search, ss, trigger  # noqa: E402


def design_trigger(verdict, regs, prefix, inst, label):
    found = []
    for k in range(4):
        words = [regs.get(f"{prefix}_cand{k}_{word}") for word in range(4)]
        if None in words:
            verdict.check(False, f"{label}: candidate {k} not read")
            return None
        if any(words):
            found.append(ss.DesignCandidate(
                words[0] | ((words[1] & 0xFFFF) << 32), words[2] & 0x7FF, (words[2] >> 11) & 0x7,
                ((words[2] >> 16) & 0xFFFF) / (1 << search.SNR_FRAC_BITS), words[3] & 0xFFFF,
                (words[3] >> 16) & 0xFFFF, tuple(words)))
    over = [item for item in found
            if item.snr * (1 << search.SNR_FRAC_BITS) >= inst.cfg.dump_thresh]
    verdict.check(len(over) == 1, f"{label}: {len(over)} design candidates at the dump threshold")
    return over[0] if over else None


def field_is(regs, tag, mask, value):
    read = regs.get(tag)
    return read is not None and read & mask == value, read


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_dump_faults")
    ds.require_files(verdict, outdir, ["regs_out.txt"] + [
        f"{kind}_{phase.name}.txt" for phase in gen.phases() for kind in ("chan", "dump")])
    regs = io.read_regs(outdir)
    verdict.info(f"run ended at clock {regs.get('END_CLOCK')}")
    held_mask = ds.TRIG_HELD | ds.TRIG_PINNED_MASK
    for number, phase in enumerate(gen.phases()):
        name = phase.name
        verdict.info(f"phase {name}")
        config, table, pulses, frames, model, beats = gen.phase_stimulus(seed, number)
        packets = ds.read_packets(verdict, outdir, f"dump_{name}.txt")
        model_slots = trigger.slot_stream(ds.model_ring_frames(model), ds.SEG_LOG2)
        stream, problems = ds.stream_ring_frames(outdir, name=f"chan_{name}.txt")
        verdict.extend(problems)
        exact_slots = trigger.slot_stream(stream, ds.SEG_LOG2)
        for index, inst in phase.insts.items():
            prefix = f"{name}{index}"
            label = f"{name} instance {index}"
            candidate = design_trigger(verdict, regs, prefix, inst, label)
            if candidate is None:
                continue
            model_candidate, _, _, _ = gen.model_span(model, inst, table, frames)
            problems = ds.trigger_match(candidate, model_candidate, pulses, inst.cfg)
            verdict.check(not problems, f"{label}: trigger candidate {ss.describe(candidate)} "
                          f"against model {ss.describe(model_candidate)}")
            first, end, count = search.trigger_span(candidate, inst.cfg, 0, inst.dump_pre,
                                                    inst.dump_post, ss.M, ds.SEG_LOG2)
            member, _ = trigger.span_slots(model_slots, first, end)
            seqs = [slot.seq for slot in member]
            got = [packet for packet in packets if packet.instance == index]
            pinned = min(len(seqs), inst.pin_quota)
            ok, read = field_is(regs, f"{prefix}_PINNED_TRIG_STATUS", held_mask,
                                ds.TRIG_HELD | (pinned << ds.TRIG_PINNED_SHIFT))
            verdict.check(ok, f"{label}: TRIG_STATUS {read} with the sink held, {pinned} pinned")

            if name == "error":
                # The failed packet and at most the one read ahead, then the span released
                low, _ = gen.error_page(seqs[0])
                page_beat = (low - ss.RING_BASE - (seqs[0] % gen.NSEG) * ds.SEG_BYTES) // 64
                beats_failed = set(range(page_beat, page_beat + gen.PAGE // 64))
                ds.check_span(verdict, label, got, first, end, index, 0, model_slots, exact_slots,
                              inst.pin_quota, lost=(), sent=(1, 2),
                              error_beats={seqs[0]: beats_failed})
                ok, read = field_is(regs, f"{prefix}_END_TRIG_STATUS", held_mask, 0)
                verdict.check(ok, f"{label}: span released (TRIG_STATUS {read})")
                dumps = regs.get(f"{prefix}_END_DUMP_COUNT")
                verdict.check(dumps == len(got), f"{label}: DUMP_COUNT {dumps}, {len(got)} "
                              f"packets completed")
                ok, read = field_is(regs, f"{prefix}_IRQ_STATUS", ds.IRQ_DUMP_DONE, 0)
                verdict.check(ok, f"{label}: no dump done interrupt (IRQ_STATUS {read})")
                ok, read = field_is(regs, f"{prefix}_STATE", ss.STATE_MASK, ss.STATE_RUNNING)
                verdict.check(ok, f"{label}: the instance runs on after the ring fault "
                              f"(STATE {read})")
            elif name == "holder":
                # Both spans dumped in full although their instances restarted or faulted
                ds.check_span(verdict, label, got, first, end, index, 0, model_slots, exact_slots,
                              inst.pin_quota, lost=())
                ok, read = field_is(regs, f"{prefix}_CHANGED_TRIG_STATUS", held_mask,
                                    ds.TRIG_HELD | (pinned << ds.TRIG_PINNED_SHIFT))
                verdict.check(ok, f"{label}: span still held after the "
                              f"{'restart' if index == 0 else 'fault'} (TRIG_STATUS {read})")
                ok, read = field_is(regs, f"{prefix}_END_TRIG_STATUS", held_mask, 0)
                verdict.check(ok, f"{label}: span released after its dump (TRIG_STATUS {read})")
                ok, read = field_is(regs, f"{prefix}_IRQ_STATUS", ds.IRQ_DUMP_DONE,
                                    ds.IRQ_DUMP_DONE)
                verdict.check(ok, f"{label}: dump done interrupt (IRQ_STATUS {read})")
                dumps = regs.get(f"{prefix}_END_DUMP_COUNT")
                verdict.check(dumps == pinned, f"{label}: DUMP_COUNT {dumps}, model {pinned}")
                if index == 0:
                    ok, read = field_is(regs, f"{prefix}_STATE", ss.STATE_MASK, ss.STATE_RUNNING)
                    verdict.check(ok, f"{label}: running after the restart (STATE {read})")
                    start = regs.get(f"{prefix}_START_FRAME")
                    verdict.check(start is not None and start > 0,
                                  f"{label}: the restart moved START_FRAME to {start}")
                else:
                    ok, read = field_is(regs, f"{prefix}_STATE", ss.STATE_MASK | ss.FAULT_MASK,
                                        ss.STATE_FAULTED | (2 << 4))
                    verdict.check(ok, f"{label}: faulted by the error response (STATE {read})")
            else:
                # The packet in progress completes, the rest of the span is not sent
                ds.check_span(verdict, label, got, first, end, index, 0, model_slots, exact_slots,
                              inst.pin_quota, lost=(), sent=(1, 2))
                ok, read = field_is(regs, "stop_RING_STATUS_AT_STOP", ds.RING_RUNNING,
                                    ds.RING_RUNNING)
                verdict.check(ok, f"{label}: RING_STATUS {read} still running while the packet "
                              f"is sent")
                ok, read = field_is(regs, f"{prefix}_END_TRIG_STATUS", held_mask, 0)
                verdict.check(ok, f"{label}: span released by the stop (TRIG_STATUS {read})")
                dumps = regs.get(f"{prefix}_END_DUMP_COUNT")
                verdict.check(dumps == len(got), f"{label}: DUMP_COUNT {dumps}, {len(got)} "
                              f"packets completed")
                ok, read = field_is(regs, f"{prefix}_IRQ_STATUS", ds.IRQ_DUMP_DONE, 0)
                verdict.check(ok, f"{label}: no dump done interrupt (IRQ_STATUS {read})")

        # Ring state at the end of the phase
        status = regs.get(f"{name}_RING_STATUS")
        control = regs.get(f"{name}_RING_CTRL")
        irq = regs.get(f"{name}_IRQ_STATUS")
        if name == "error":
            verdict.check(status is not None and status & 0x7 == ds.RING_FAULT,
                          f"error: RING_STATUS {status}, stopped with the fault bit")
            verdict.check(control == 1, f"error: RING_CTRL {control} still reads 1")
            verdict.check(irq is not None and irq & ds.GLOBAL_IRQ_RING_FAULT,
                          f"error: ring fault interrupt (IRQ_STATUS {irq})")
        elif name == "holder":
            verdict.check(status is not None and status & 0x7 == ds.RING_RUNNING,
                          f"holder: RING_STATUS {status}, running")
            verdict.check(irq is not None and not irq & ds.GLOBAL_IRQ_RING_FAULT,
                          f"holder: no ring fault (IRQ_STATUS {irq})")
        else:
            verdict.check(status is not None and status & 0x7 == 0,
                          f"stop: RING_STATUS {status}, stopped without a fault")
            verdict.check(control == 0, f"stop: RING_CTRL {control}")
        drops = regs.get(f"{name}_RING_DROP_COUNT")
        verdict.check(drops == 0, f"{name}: RING_DROP_COUNT {drops}")
        others = [packet for packet in packets if packet.instance not in phase.insts]
        verdict.check(not others, f"{name}: no packet of another instance ({len(others)})")
    verdict.finish()


if __name__ == "__main__":
    main()
