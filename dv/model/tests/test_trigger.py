"""Trigger, pin, token and dump packet model tests."""

import sys
from dataclasses import dataclass

from common import Checks

from cor_model import search, trigger


@dataclass
class Candidate:
    sample: int
    dm: int
    width_log2: int


def frames_of(count, length, epoch_change=None, first=0):
    """Frames whose every byte is its frame number, with a mode change at a frame number."""
    result = []
    for number in range(first, first + count):
        epoch = 1 if epoch_change is None or number < epoch_change else 2
        result.append((number, epoch, bytes([number & 0xFF]) * length))
    return result


def main():
    checks = Checks("trigger")

    # Span of a candidate from the formula
    cfg = search.SearchConfig(ndm=12, dm0=0, dm_step=512, nt=2, nf=1)
    first, end, count = trigger.span(Candidate(100, 5, 3), cfg, 40, 16, 8, 256, 16)
    checks.check("span start F(t - w + 1) - pre", first == 40 + (100 - 8 + 1) * 2 - 16, f"{first}")
    checks.check("span end F(t) + (ceil(B/2^8) + 1) N_t + post",
                 end == 40 + 100 * 2 + (10 + 1) * 2 + 8, f"{end}")
    checks.check("segments ceil((E - S) 4M / 2^SEG_LOG2) + 1",
                 count == -(-(end - first) * 1024 // 65536) + 1, f"{count}")
    first, end, _ = trigger.span(Candidate(2, 0, 3), cfg, 0, 16, 0, 256, 16)
    checks.check("a span may start before frame 0", first < 0, f"{first}")

    # A tree trial's sweep in place of ceil(B(d) / 2^8), whatever the DM grid
    first, end, count = trigger.span(Candidate(100, 5, 3), cfg, 40, 16, 8, 256, 16, sweep=1234)
    checks.check("tree span start as in direct mode", first == 40 + (100 - 8 + 1) * 2 - 16, f"{first}")
    checks.check("tree span end F(t) + (sweep + 1) N_t + post", end == 40 + 100 * 2 + (1234 + 1) * 2 + 8,
                 f"{end}")
    checks.check("tree span segments from the same rule", count == -(-(end - first) * 1024 // 65536) + 1,
                 f"{count}")
    _, end, _ = trigger.span(Candidate(100, 5, 3), cfg, 40, 16, 8, 256, 16, sweep=0)
    checks.check("a sweep of 0 ends the span one sample after the peak", end == 40 + 100 * 2 + 2 + 8, f"{end}")

    # Refusal order
    order = [
        ((False, False, True, 9, 1, 0), trigger.TRIG_RING_OFF),
        ((True, False, True, 9, 1, 0), trigger.TRIG_INST_OFF),
        ((True, True, True, 9, 1, 0), trigger.TRIG_BUSY),
        ((True, True, False, 9, 1, 0), trigger.TRIG_QUOTA),
        ((True, True, False, 3, 4, 2), trigger.TRIG_TOKENS),
        ((True, True, False, 3, 3, 3), trigger.TRIG_OK),
    ]
    for args, code in order:
        checks.check(f"refusal {args} gives {code}", trigger.refusal(*args) == code)
    checks.check("a full queue refuses first", trigger.refusal(True, True, False, 1, 1, 1, True)
                 == trigger.TRIG_FIFO_FULL)

    # Token bucket by clocks
    bucket = trigger.TokenBucket(rate=0x8000, depth=3)
    checks.check("bucket empty after reset", bucket.whole == 0)
    bucket.run((1 << 28) // 0x8000 - 1)
    checks.check("one token less a step is no whole token", bucket.whole == 0)
    bucket.run(1)
    checks.check("one token after 2^28 / rate clocks", bucket.whole == 1)
    bucket.run(10 ** 7)
    checks.check("refill stops at the depth", bucket.whole == 3 and bucket.level == 3 << 28)
    bucket.level = (3 << 28) - 0x8000
    bucket.clock(charge=1)
    checks.check("refill and charge in one clock both apply", bucket.level == 2 << 28,
                 f"{bucket.level:#x}")
    bucket.clock(charge=2)
    checks.check("a charge of the whole level keeps the refill of its clock",
                 bucket.level == 0x8000,
                 f"{bucket.level:#x}")
    bucket.level = 0
    checks.check("clocks to three tokens", bucket.clocks_to(3) == 3 * (1 << 28) // 0x8000)
    bucket.run(10 ** 7)
    bucket.configure(0x8000, 2)
    checks.check("a lower depth cuts the level", bucket.whole == 2 and bucket.level == 2 << 28)
    bucket.configure(0, 7)
    bucket.run(10 ** 6)
    checks.check("rate 0 keeps the level", bucket.whole == 2 and bucket.clocks_to(3) is None)
    try:
        bucket.take(3)
        checks.check("charge beyond the level refused", False)
    except ValueError:
        checks.check("charge beyond the level refused", True)

    # Slots of 768-channel frames: a segment starts inside a frame
    length = 4 * 768
    seg_log2 = 16
    seg = 1 << seg_log2
    frames = frames_of(60, length, epoch_change=45)
    slots = trigger.slot_stream(frames, seg_log2)
    per_seg = seg // length
    checks.check("slot 0 starts with frame 0",
                 slots[0].head_frame == 0 and slots[0].first_frame == 0
                 and slots[0].frame_offset == 0)
    checks.check("slot 0 tail frame straddles", slots[0].tail_frame == per_seg
                 and not slots[0].tail_done, f"{slots[0].tail_frame} {slots[0].tail_done}")
    checks.check("slot 1 head is the straddling frame", slots[1].head_frame == per_seg
                 and slots[1].first_frame == per_seg + 1
                 and slots[1].frame_offset == (per_seg + 1) * length - seg,
                 f"{slots[1].head_frame} {slots[1].first_frame} {slots[1].frame_offset}")
    checks.check("slot data is the stream", bytes(slots[1].data[:4]) == bytes([per_seg]) * 4
                 and len(slots[1].data) == seg)
    checks.check("mode change closes slot 2 early", slots[2].valid_bytes == 45 * length - 2 * seg
                 and slots[2].tail_frame == 44 and slots[2].tail_done and slots[2].closed,
                 f"{slots[2].valid_bytes}")
    checks.check("new epoch starts slot 3 at a frame", slots[3].epoch == 2
                 and slots[3].first_frame == 45 and slots[3].frame_offset == 0
                 and not slots[3].closed)

    # A segment in which no frame starts
    slots = trigger.slot_stream(frames_of(45, length, epoch_change=43), seg_log2)
    short = slots[2]
    checks.check("slot holding only a frame tail has no frame start",
                 short.no_start and short.entry_first_frame() == 0
                 and short.entry_frame_offset() == short.valid_bytes
                 and short.head_frame == short.tail_frame == 42 and short.tail_done,
                 f"{short}"[:160])

    # Span membership through head_frame, tail_frame and tail_done
    frames = frames_of(200, length)
    slots = trigger.slot_stream(frames, seg_log2)
    member, complete = trigger.span_slots(slots, per_seg, per_seg + 1)
    checks.check("a straddling frame belongs to both slots",
                 [slot.seq for slot in member] == [0, 1] and complete)
    member, complete = trigger.span_slots(slots, 3, per_seg)
    checks.check("a span ending at a tail_done frame stops there",
                 [slot.seq for slot in member] == [0] and complete, f"{[s.seq for s in member]}")
    member, complete = trigger.span_slots(slots, -50, 2)
    checks.check("frames before the ring start belong to no slot",
                 [slot.seq for slot in member] == [0])
    member, complete = trigger.span_slots(slots[:3], 50, 150)
    checks.check("a span past the written slots is incomplete", not complete
                 and [slot.seq for slot in member] == [2])

    # Pin walk: lost oldest slots, quota cut, no slot
    member, _ = trigger.span_slots(slots, 10, 100)
    seqs = [slot.seq for slot in member]
    walk = trigger.pin_walk(member, {seqs[0]}, 2)
    checks.check("walk skips a lost slot and pins within the quota",
                 [slot.seq for slot in walk.pinned] == seqs[1:3] and walk.cut
                 and walk.code == trigger.TRIG_OK, f"{seqs}")
    walk = trigger.pin_walk(member, set(seqs), 5)
    checks.check("walk with every slot lost gives TRIG_NO_SLOT",
                 walk.code == trigger.TRIG_NO_SLOT and not walk.pinned)
    checks.check("current and reserved slots are not pinnable",
                 not trigger.pinnable(10, 10, 8) and trigger.pinnable(9, 10, 8)
                 and trigger.pinnable(4, 10, 8) and not trigger.pinnable(3, 10, 8))

    # The walk starts NSEG slots behind the writer, older frames count as lost
    checks.check("walk starts NSEG slots behind", trigger.walk_start(20, 16) == 4
                 and trigger.walk_start(3, 16) == 0)
    walk = trigger.pin_walk(member, set(), 10, first=10, start_seq=seqs[1])
    checks.check("a span older than the slots read loses its start",
                 walk.older_lost and [slot.seq for slot in walk.pinned] == seqs[1:])
    packets = trigger.span_packets(0, 0, 10, 100, member, walk)
    checks.check("the older part shows in the first packet only",
                 packets[0].header[0] & trigger.HEAD_LOST
                 and not any(p.header[0] & trigger.HEAD_LOST for p in packets[1:]))
    walk = trigger.pin_walk(member, {seqs[1]}, 10, first=10)
    packets = trigger.span_packets(0, 0, 10, 100, member, walk)
    checks.check("a lost slot in the middle shows in the next packet only",
                 [bool(p.header[0] & trigger.HEAD_LOST) for p in packets]
                 == [False, True] + [False] * (len(packets) - 2))
    walk = trigger.pin_walk(trigger.span_slots(slots, -5, 20)[0], set(), 4, first=-5)
    checks.check("a span from before frame 0 loses its start", walk.older_lost)

    # Packets and their headers
    walk = trigger.pin_walk(member, {seqs[0]}, 10)
    packets = trigger.span_packets(2, 7, 10, 100, member, walk, {seq: seq % 8 for seq in seqs})
    head = packets[0].header
    checks.check("first packet header", head[0] & 0x3 == 2 and head[0] & trigger.HEAD_FIRST
                 and head[0] & trigger.HEAD_LOST and not head[0] & trigger.HEAD_LAST
                 and (head[0] >> 8) & 0xFF == 1 and head[1] == 7 and head[2] == seqs[1]
                 and head[6] == 10 and head[7] == 100 and head[8] == seqs[1] % 8,
                 f"{[hex(word) for word in head[:9]]}")
    checks.check("last packet marks the span end", packets[-1].header[0] & trigger.HEAD_LAST
                 and packets[-1].last_of_span and not packets[0].last_of_span)
    checks.check("packet beats", packets[0].beats == 1 + seg // 64)
    value = trigger.header_value(head)
    checks.check("header words round trip", trigger.header_fields(value) == head)
    checks.check("negative span start in two's complement",
                 trigger.signed32(trigger.header_words(0, 0, slots[0], -3, 5, 0, True, True,
                                                       False, False)[6]) == -3)
    return checks.finish()


if __name__ == "__main__":
    sys.exit(main())
