#!/usr/bin/env python3
"""Dump test: packets, pins, quota decisions and block counts against the model."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import gen  # noqa: E402  before dump_stim, which puts another test's gen on the path
import dump_stim as ds  # noqa: E402
from dump_stim import io, search, ss, trigger  # noqa: E402


def design_trigger(verdict, regs, index, inst, label):
    """The design's queued candidates and the one at the dump threshold."""
    found, _ = ss.parse_candidates(regs, index, search.QUEUE_DEPTH)
    found = [item for item in found if any(item.words)]
    over = [item for item in found if item.snr * (1 << search.SNR_FRAC_BITS)
            >= inst.cfg.dump_thresh]
    verdict.check(len(over) == 1, f"{label}: {len(over)} design candidates at the dump "
                  f"threshold, expected one")
    return found, (over[0] if over else None)


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_dump_span")
    ds.require_files(verdict, outdir, ["regs_out.txt", "chan.txt", "dump_stream.txt"])
    insts, config, table, pulses, frames, model, beats, spans = gen.expected_spans(seed)
    regs = io.read_regs(outdir)
    verdict.info(f"run ended at clock {regs.get('END_CLOCK')}")
    packets = ds.read_packets(verdict, outdir)
    groups = ds.group_packets(packets)
    verdict.info(f"dump stream spans {sorted(groups)}")

    # Ring slots from the model and from the channel stream
    model_slots = trigger.slot_stream(ds.model_ring_frames(model), ds.SEG_LOG2)
    stream, problems = ds.stream_ring_frames(outdir)
    verdict.extend(problems)
    exact_slots = trigger.slot_stream(stream, ds.SEG_LOG2)

    # Spans of A and C: header span from the design's candidate, every packet against the model
    pinned_seqs = {}
    for index, label in ((0, "A"), (2, "C")):
        inst = insts[index]
        span = spans[index]
        found, hit = design_trigger(verdict, regs, index, inst, label)
        ss.match_sets(verdict, f"{label} candidates", found, span["result"].queued,
                      inst.cfg.snr_thresh / (1 << search.SNR_FRAC_BITS))
        got = groups.get((index, 0), [])
        if hit is None:
            continue
        first, end, count = search.trigger_span(hit, inst.cfg, 0, inst.dump_pre, inst.dump_post,
                                                ss.M, ds.SEG_LOG2)
        for packet in got:
            verdict.check((packet.first, packet.end) == (first, end),
                          f"{label}: header span {packet.first} to {packet.end}, from the "
                          f"design's candidate {first} to {end}")
        walk = ds.check_span(verdict, label, got, first, end, index, 0, model_slots, exact_slots,
                             inst.pin_quota, lost=())
        pinned_seqs[index] = [slot.seq for slot in walk.pinned]
        status = regs.get(f"{label}_PINNED_TRIG_STATUS")
        want = (len(walk.pinned) << ds.TRIG_PINNED_SHIFT) | ds.TRIG_HELD
        verdict.check(status is not None and status & (ds.TRIG_PINNED_MASK | ds.TRIG_HELD) == want,
                      f"{label}: TRIG_STATUS while held {status}, model {len(walk.pinned)} "
                      f"pinned and held")
        status = regs.get(f"{label}_DUMPED_TRIG_STATUS")
        verdict.check(status is not None and status & (ds.TRIG_PINNED_MASK | ds.TRIG_HELD) == 0,
                      f"{label}: TRIG_STATUS after the dump {status}, nothing pinned or held")
        verdict.check(regs.get(f"{label}_DUMPED_DUMP_COUNT") == len(walk.pinned),
                      f"{label}: DUMP_COUNT {regs.get(f'{label}_DUMPED_DUMP_COUNT')}, model "
                      f"{len(walk.pinned)}")
        verdict.check(regs.get(f"inst{index}_TRIG_REFUSED_COUNT") == 0,
                      f"{label}: TRIG_REFUSED_COUNT {regs.get(f'inst{index}_TRIG_REFUSED_COUNT')}")
        tokens = regs.get(f"{label}_PINNED_TOKEN_LEVEL")
        verdict.check(tokens is not None and 6 - count <= tokens <= 6,
                      f"{label}: TOKEN_LEVEL {tokens} after taking {count} of 6")

    # Shared segments: both instances pinned them and both packets carry the slot's data
    shared = sorted(set(pinned_seqs.get(0, [])) & set(pinned_seqs.get(2, [])))
    verdict.check(len(shared) >= 1, f"A and C pinned the shared slots {shared}")
    segments = {}
    for packet in packets:
        segments.setdefault(packet.seq, set()).add(packet.segment)
    verdict.check(all(len(value) == 1 for value in segments.values()),
                  f"each slot dumped from one physical segment {segments}")
    wrapped = set()
    for seq in pinned_seqs.get(0, []):
        wrapped |= segments.get(seq, set())
    verdict.check({gen.NSEG - 1, 0} <= wrapped,
                  f"A's span crosses the ring end (segments {sorted(wrapped, key=str)})")
    other = [key for key in groups if key not in ((0, 0), (2, 0))]
    verdict.check(not other, f"no packet of another span ({other})")

    # A shared slot sent by C after A's release and a whole pass of the writer
    last_a = max((k for k, packet in enumerate(packets) if packet.instance == 0), default=None)
    late = [packet.seq for k, packet in enumerate(packets)
            if last_a is not None and k > last_a and packet.instance == 2 and packet.seq in shared]
    verdict.check(bool(late), f"C sent shared slots {late} after A's span was released")
    start = regs.get("RING_SLOT_WRAP_START")
    end = regs.get("RING_SLOT_WRAP_END")
    live = gen.NSEG - len(pinned_seqs.get(2, []))
    verdict.check(start is not None and end is not None and end - start >= live,
                  f"the writer moved from slot {start} to {end} during the hold, past all "
                  f"{live} unpinned segments")
    status = regs.get("C_WRAP_END_TRIG_STATUS")
    verdict.check(status is not None and status & ds.TRIG_HELD,
                  f"C still held its span after the hold (TRIG_STATUS {status})")

    # Round robin between A and C while both had segments to send. The packet after the
    # first was chosen when the first started, which may have been before the other span
    # was pinned, so only later repeats count.
    order = [packet.instance for packet in packets]
    verdict.info(f"packet order {order}")
    repeats = [k for k in range(1, len(order) - 1)
               if order[k] == order[k + 1] and any(item != order[k] for item in order[k + 1:])]
    verdict.check(not repeats, f"one packet per turn while both instances had packets "
                  f"(repeats at {repeats})")

    # Quota decisions and counts
    drops = regs.get("RING_DROP_COUNT")
    verdict.check(drops == 0, f"RING_DROP_COUNT {drops}")
    status = regs.get("RING_STATUS", 0)
    verdict.check(status & 0x7 == ds.RING_RUNNING, f"RING_STATUS {status:#x}, running, no fault")
    for index, label in ((0, "A"), (1, "B"), (2, "C")):
        ds.block_count_rate(verdict, regs, index, f"{label}_BLOCKS_RELEASE",
                            f"{label}_BLOCKS_DUMPED", "CLOCK_RELEASE", "CLOCK_DUMPED")
        ds.block_count_rate(verdict, regs, index, f"{label}_BLOCKS_WRAP_START",
                            f"{label}_BLOCKS_WRAP_END", "CLOCK_WRAP_START", "CLOCK_WRAP_END")
    for index in range(3):
        start = regs.get(f"inst{index}_START_FRAME")
        verdict.check(start == 0, f"instance {index}: START_FRAME {start}, 0 because commits that "
                      f"change only the pin quota or the DM grid do not restart the stream")
    for index in (0, 2):
        count = regs.get(f"inst{index}_BLOCK_COUNT")
        verdict.check(count == spans[index]["blocks"],
                      f"instance {index}: BLOCK_COUNT {count}, expected {spans[index]['blocks']}")
    for index in range(3):
        state = regs.get(f"inst{index}_STATE", 0)
        verdict.check(state & (ss.STATE_MASK | ss.FAULT_MASK) == ss.STATE_RUNNING,
                      f"instance {index} running (STATE {state:#x})")
    verdict.check(regs.get("dump_packets") == len(packets),
                  f"the sink counted {regs.get('dump_packets')} packets")
    verdict.finish()


if __name__ == "__main__":
    main()
