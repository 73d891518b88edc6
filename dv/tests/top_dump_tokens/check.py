#!/usr/bin/env python3
"""Trigger refusal test: refusal codes, counts, trigger numbers and packets against the model."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import gen  # noqa: E402  before dump_stim, which puts another test's gen on the path
import dump_stim as ds  # noqa: E402
from dump_stim import io, search, ss, trigger  # noqa: E402


def design_candidates(regs, prefix, index, count):
    """Candidates read at the end of a phase, in queue order, empty words left out."""
    found = []
    for k in range(count):
        words = [regs.get(f"{prefix}{index}_cand{k}_{word}") for word in range(4)]
        if None in words:
            return found, False
        if any(words):
            found.append(ss.DesignCandidate(
                words[0] | ((words[1] & 0xFFFF) << 32), words[2] & 0x7FF, (words[2] >> 11) & 0x7,
                ((words[2] >> 16) & 0xFFFF) / (1 << search.SNR_FRAC_BITS), words[3] & 0xFFFF,
                (words[3] >> 16) & 0xFFFF, tuple(words)))
    return found, True


def trigger_candidates(verdict, label, found, inst, model_triggers, pulses):
    """The design's candidates at the dump threshold, one per model trigger, in sample order."""
    over = sorted((item for item in found
                   if item.snr * (1 << search.SNR_FRAC_BITS) >= inst.cfg.dump_thresh),
                  key=lambda item: item.sample)
    verdict.check(len(over) == len(model_triggers),
                  f"{label}: {len(over)} design candidates at the dump threshold, model "
                  f"{len(model_triggers)}")
    for got, want in zip(over, model_triggers):
        problems = ds.trigger_match(got, want, pulses, inst.cfg)
        verdict.check(not problems, f"{label}: trigger candidate {ss.describe(got)} against "
                      f"model {ss.describe(want)}"
                      + (f": {'; '.join(problems)}" if problems else ""))
    return over


def check_phase_end(verdict, regs, prefix, index, refused, reason, dumps, label):
    value = regs.get(f"{prefix}{index}_TRIG_REFUSED")
    verdict.check(value == refused, f"{label}: TRIG_REFUSED_COUNT {value}, expected {refused}")
    status = regs.get(f"{prefix}{index}_TRIG_STATUS")
    verdict.check(status is not None and status & (ds.TRIG_REASON_MASK | ds.TRIG_HELD
                                                   | ds.TRIG_PINNED_MASK) == reason,
                  f"{label}: TRIG_STATUS {status}, reason {reason}, nothing held or pinned")
    value = regs.get(f"{prefix}{index}_DUMP_COUNT")
    verdict.check(value == dumps, f"{label}: DUMP_COUNT {value}, model {dumps}")
    value = regs.get(f"{prefix}{index}_STATE")
    verdict.check(value is not None and value & ss.STATE_MASK == ss.STATE_RUNNING,
                  f"{label}: running (STATE {value})")


def check_packets(verdict, label, packets, accepted, inst, index, model_slots, exact_slots):
    """Packets of the accepted spans, numbered 0, 1, 2 in acceptance order."""
    total = 0
    for number, candidate in enumerate(accepted):
        first, end, _ = search.trigger_span(candidate, inst.cfg, 0, inst.dump_pre,
                                            inst.dump_post, ss.M, ds.SEG_LOG2)
        got = [packet for packet in packets
               if packet.instance == index and packet.trigger_number == number]
        walk = ds.check_span(verdict, f"{label} span {number}", got, first, end, index, number,
                             model_slots, exact_slots, inst.pin_quota, lost=())
        total += len(walk.pinned)
    numbers = sorted({packet.trigger_number for packet in packets if packet.instance == index})
    verdict.check(numbers == list(range(len(accepted))),
                  f"{label}: trigger numbers {numbers}, expected 0 to {len(accepted) - 1}")
    return total


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_dump_tokens")
    ds.require_files(verdict, outdir, ["regs_out.txt"] + [
        f"{kind}_{phase.name}.txt" for phase in gen.phases() for kind in ("chan", "dump")])
    regs = io.read_regs(outdir)
    verdict.info(f"run ended at clock {regs.get('END_CLOCK')}")
    for number, phase in enumerate(gen.phases()):
        verdict.info(f"phase {phase.name}")
        config, table, pulses, frames, model, beats = gen.phase_stimulus(seed, number, phase)
        packets = ds.read_packets(verdict, outdir, f"dump_{phase.name}.txt")
        model_slots = trigger.slot_stream(ds.model_ring_frames(model), ds.SEG_LOG2)
        stream, problems = ds.stream_ring_frames(outdir, name=f"chan_{phase.name}.txt")
        verdict.extend(problems)
        exact_slots = trigger.slot_stream(stream, ds.SEG_LOG2)
        prefix = phase.name
        drops = regs.get(f"{prefix}_RING_DROP_COUNT")
        verdict.check(drops == 0, f"{prefix}: RING_DROP_COUNT {drops}")

        # Refill from empty at the bucket rate
        for position, (index, inst) in enumerate(phase.insts.items()):
            if not inst.token_rate:
                continue
            start = regs.get(f"{prefix}{index}_COMMIT_CLOCK")
            full = regs.get(f"{prefix}{index}_FULL_CLOCK")
            need = trigger.TokenBucket(inst.token_rate, inst.token_depth).clocks_to(
                inst.token_depth)
            if start is None or full is None:
                verdict.check(False, f"{prefix} instance {index}: refill clocks not logged")
                continue
            high = need + ds.REFILL_SLACK if position == 0 else None
            verdict.check(full - start >= need - 2 and (high is None or full - start <= high),
                          f"{prefix} instance {index}: bucket full {full - start} clocks after "
                          f"the commit write, model {need}")

        found = {}
        over = {}
        for index, inst in phase.insts.items():
            label = f"{prefix} instance {index}"
            _, model_triggers, _ = gen.model_triggers(model, inst, table, frames)
            found[index], complete = design_candidates(regs, prefix, index,
                                                       len(phase.pulse_blocks) + 4)
            verdict.check(complete, f"{label}: candidate reads present")
            over[index] = trigger_candidates(verdict, label, found[index], inst, model_triggers,
                                             pulses)

        if phase.name == "burst":
            codes = gen.expected_codes(len(phase.pulse_blocks))
            verdict.info(f"burst: expected outcomes {codes}")
            accepted = [item for item, code in zip(over[0], codes) if code == trigger.TRIG_OK]
            dumps = check_packets(verdict, "burst instance 0", packets, accepted,
                                  phase.insts[0], 0, model_slots, exact_slots)
            refused = codes.count(trigger.TRIG_TOKENS)
            check_phase_end(verdict, regs, prefix, 0, refused, trigger.TRIG_TOKENS, dumps,
                            "burst instance 0")
            count = len(phase.pulse_blocks)
            check_phase_end(verdict, regs, prefix, 1, count, trigger.TRIG_QUOTA, 0,
                            "quota instance 1")
            check_phase_end(verdict, regs, prefix, 2, count, trigger.TRIG_TOKENS, 0,
                            "empty bucket instance 2")
            others = [packet for packet in packets if packet.instance != 0]
            verdict.check(not others, f"burst: no packet of instances 1 and 2 ({len(others)})")
        elif phase.name == "busy":
            held = regs.get(f"{prefix}_HELD_TRIG_STATUS")
            verdict.check(held is not None and held & (ds.TRIG_REASON_MASK | ds.TRIG_HELD)
                          == trigger.TRIG_BUSY | ds.TRIG_HELD,
                          f"busy: TRIG_STATUS {held} while held, reason busy")
            accepted = [over[0][0], over[0][3]] if len(over[0]) == 4 else []
            verdict.check(bool(accepted), "busy: the triggers of the first and last pulse "
                          "were found")
            dumps = check_packets(verdict, "busy instance 0", packets, accepted, phase.insts[0], 0,
                                  model_slots, exact_slots)
            check_phase_end(verdict, regs, prefix, 0, 2, trigger.TRIG_BUSY, dumps,
                            "busy instance 0")
        else:
            status = regs.get(f"{prefix}_NO_SLOT_TRIG_STATUS")
            verdict.check(status is not None and status & (ds.TRIG_REASON_MASK | ds.TRIG_HELD
                                                           | ds.TRIG_PINNED_MASK)
                          == trigger.TRIG_NO_SLOT,
                          f"lost: TRIG_STATUS {status} after the walk, no slot, nothing held")
            if over[0]:
                first, end, count = search.trigger_span(over[0][0], phase.insts[0].cfg, 0, 0, 0,
                                                        ss.M, ds.SEG_LOG2)
                member, _ = trigger.span_slots(model_slots, first, end)
                ready = search.BLOCK * (phase.pulse_blocks[0] + 1) + search.delay_max(
                    phase.insts[0].cfg)
                finished = ready * 4 * ss.M // ds.SEG_BYTES
                pinnable = [slot.seq for slot in member
                            if trigger.pinnable(slot.seq, finished, phase.nseg)]
                verdict.check(not pinnable, f"lost: span {first} to {end}, slots "
                              f"{[slot.seq for slot in member]}, none pinnable once the writer "
                              f"has finished slot {finished - 1}")
                tokens = regs.get(f"{prefix}_NO_SLOT_TOKEN_LEVEL")
                verdict.check(tokens is not None and tokens <= 4 - count + 1,
                              f"lost: TOKEN_LEVEL {tokens}, the {count} tokens stay spent")
            check_phase_end(verdict, regs, prefix, 0, 2, trigger.TRIG_RING_OFF, 0,
                            "lost instance 0")
            verdict.check(not packets, f"lost: no packet ({len(packets)})")
            status = regs.get(f"{prefix}_RING_STATUS")
            verdict.check(status is not None and status & 0x7 == 0,
                          f"lost: RING_STATUS {status}, stopped without a fault")
    verdict.finish()


if __name__ == "__main__":
    main()
