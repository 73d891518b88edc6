"""Triggers, pins, token buckets and dump packets."""

from dataclasses import dataclass, field

from . import search

# Refusal codes of TRIG_STATUS[2:0]
TRIG_OK = 0
TRIG_RING_OFF = 1
TRIG_INST_OFF = 2
TRIG_BUSY = 3
TRIG_QUOTA = 4
TRIG_TOKENS = 5
TRIG_NO_SLOT = 6
TRIG_FIFO_FULL = 7

TOKEN_FRAC_BITS = 28
TOKEN_RATE_MASK = 0xFFFF
TOKEN_DEPTH_MASK = 0x7FF

DUMP_BEAT_BYTES = 64
HEADER_WORDS = 16

# Header word 0 fields
HEAD_FIRST = 1 << 16
HEAD_LAST = 1 << 17
HEAD_LOST = 1 << 18
HEAD_CUT = 1 << 19
HEAD_DROPPED = 1 << 20
HEAD_NO_START = 1 << 21

# o_dump_tuser bits
USER_HEADER = 1 << 0
USER_LAST_OF_SPAN = 1 << 1
USER_READ_ERROR = 1 << 2


def span(candidate, cfg, start_frame, pre, post, M, seg_log2, sweep=None):
    """Frames [S, E) of a candidate's dump and the segments n it may need.

    candidate carries sample, dm and width_log2 (a model candidate or one
    read from CAND_HEAD). A tree instance gives the sweep of the candidate's
    trial.
    """
    return search.trigger_span(candidate, cfg, start_frame, pre, post, M, seg_log2, sweep)


def refusal(ring_running, inst_running, busy, segments, quota, tokens, fifo_full=False):
    """Refusal code of a trigger request, TRIG_OK when it is accepted.

    tokens is the bucket's whole-token count when the request is checked.
    The queue check stands last in the table but is met first in time, so a
    full queue refuses whatever the other checks say.
    """
    if fifo_full:
        return TRIG_FIFO_FULL
    if not ring_running:
        return TRIG_RING_OFF
    if not inst_running:
        return TRIG_INST_OFF
    if busy:
        return TRIG_BUSY
    if segments > quota:
        return TRIG_QUOTA
    if tokens < segments:
        return TRIG_TOKENS
    return TRIG_OK


class TokenBucket:
    """Token bucket of one instance, in 2^-28 segments, stepped by clocks."""

    def __init__(self, rate=0, depth=0):
        self.rate = rate & TOKEN_RATE_MASK
        self.depth = depth & TOKEN_DEPTH_MASK
        self.level = 0

    @property
    def cap(self):
        return self.depth << TOKEN_FRAC_BITS

    @property
    def whole(self):
        """TOKEN_LEVEL, the whole tokens held."""
        return self.level >> TOKEN_FRAC_BITS

    def configure(self, rate, depth):
        """A commit: new rate and depth, the level cut to a lower depth."""
        self.rate = rate & TOKEN_RATE_MASK
        self.depth = depth & TOKEN_DEPTH_MASK
        self.level = min(self.level, self.cap)

    def run(self, clocks):
        """Refill for a number of clocks."""
        self.level = min(self.level + self.rate * clocks, self.cap)

    def clock(self, charge=0):
        """One clock with an optional charge of whole segments, both applied."""
        self.level = min(self.level + self.rate, self.cap) - (charge << TOKEN_FRAC_BITS)
        if self.level < 0:
            raise ValueError("token charge beyond the level")

    def take(self, segments):
        """Charge an accepted request."""
        if self.whole < segments:
            raise ValueError("token charge beyond the level")
        self.level -= segments << TOKEN_FRAC_BITS

    def clocks_to(self, segments):
        """Clocks of refill from the current level until ``segments`` whole tokens are held."""
        want = segments << TOKEN_FRAC_BITS
        if want > self.cap:
            return None
        if self.level >= want:
            return 0
        if self.rate == 0:
            return None
        return search.ceil_div(want - self.level, self.rate)


@dataclass
class Slot:
    """One time slot of the ring and the segment table entry it leaves.

    data holds the valid_bytes the slot wrote, in segment byte order.
    """

    seq: int
    epoch: int
    head_frame: int = None
    tail_frame: int = None
    tail_done: bool = False
    first_frame: int = None
    frame_offset: int = None
    valid_bytes: int = 0
    dropped: bool = False
    closed: bool = False
    start_byte: int = 0
    data: bytearray = field(default_factory=bytearray)
    known: bytearray = field(default_factory=bytearray)

    @property
    def no_start(self):
        return self.first_frame is None

    def entry_first_frame(self):
        """first_frame as the table and the header give it (0 when no frame starts)."""
        return 0 if self.first_frame is None else self.first_frame

    def entry_frame_offset(self):
        return self.valid_bytes if self.first_frame is None else self.frame_offset

    def holds(self, first, end):
        """The slot holds a byte of a frame f with first <= f < end."""
        return (self.head_frame is not None and self.head_frame <= end - 1
                and self.tail_frame >= first)


def slot_stream(frames, seg_log2, dropped=()):
    """Slots the ring writer fills from its enable, whatever physical segment each takes.

    Arguments:
        frames: list of (number, epoch, data, known) in stream order from the
            first frame start after the enable. known is None or a bytes-like
            mask, 1 where the model knows the byte.
        seg_log2: SEG_LOG2.
        dropped: frame numbers dropped from the ring.

    Returns:
        The list of Slot, the last one still open (closed False).
    """
    seg_bytes = 1 << seg_log2
    dropped = set(dropped)
    slots = []
    stream_byte = 0

    def open_slot(epoch):
        if slots:
            slots[-1].closed = True
        slots.append(Slot(len(slots), epoch, start_byte=stream_byte))
        return slots[-1]

    for item in frames:
        number, epoch, data = item[:3]
        known = item[3] if len(item) > 3 and item[3] is not None else b"\x01" * len(data)
        slot = slots[-1] if slots else None
        if slot is None or epoch != slot.epoch:
            slot = open_slot(epoch)
        elif slot.valid_bytes == seg_bytes:
            slot = open_slot(epoch)
        if number in dropped:
            slot.dropped = True
            continue
        position = 0
        while position < len(data):
            if slot.valid_bytes == seg_bytes:
                slot = open_slot(epoch)
            if slot.first_frame is None and position == 0:
                slot.first_frame = number
                slot.frame_offset = slot.valid_bytes
            if slot.head_frame is None:
                slot.head_frame = number
            chunk = min(seg_bytes - slot.valid_bytes, len(data) - position)
            slot.data += data[position:position + chunk]
            slot.known += known[position:position + chunk]
            slot.valid_bytes += chunk
            slot.tail_frame = number
            position += chunk
            stream_byte += chunk
            slot.tail_done = position == len(data)
    return slots


def span_slots(slots, first, end):
    """Slots of the span [first, end) in walk order, and whether the span is complete.

    The walk ends after the slot that holds the last byte of frame end - 1.
    The span is incomplete when the slots given end before that byte.
    """
    member = []
    for slot in slots:
        if slot.head_frame is None:
            continue
        if slot.head_frame > end - 1:
            return member, True
        if slot.tail_frame >= first:
            member.append(slot)
            if slot.tail_frame > end - 1 or (slot.tail_frame == end - 1 and slot.tail_done):
                return member, True
    return member, False


@dataclass
class Walk:
    """Result of one pin walk.

    older_lost is set when the span begins before the oldest slot the walk
    reads, which counts as a lost slot ahead of the first packet.
    """

    pinned: list
    lost: list
    cut: bool
    code: int
    older_lost: bool = False


def walk_start(finished, nseg):
    """First slot the walk reads, max(0, W - NSEG) for W slots finished at acceptance."""
    return max(0, finished - nseg)


def pin_walk(member, lost_seqs, quota, first=None, start_seq=0):
    """Pin the slots of a span oldest first.

    Arguments:
        member: the span's slots in walk order (span_slots).
        lost_seqs: sequence numbers of slots that are overwritten, current
            or reserved when the walk reaches them.
        quota: PIN_QUOTA, the most segments the walk pins.
        first: the span start S, to tell whether the span begins before the
            oldest slot the walk reads.
        start_seq: the first slot the walk reads (walk_start).

    Returns:
        A Walk. code is TRIG_NO_SLOT when no slot could be pinned.
    """
    lost_seqs = set(lost_seqs)
    read = [slot for slot in member if slot.seq >= start_seq]
    older_lost = first is not None and (not read or read[0].head_frame > first)
    pinned = []
    lost = []
    cut = False
    for slot in read:
        if slot.seq in lost_seqs:
            lost.append(slot)
            continue
        if len(pinned) == quota:
            cut = True
            break
        pinned.append(slot)
    return Walk(pinned, lost, cut, TRIG_OK if pinned else TRIG_NO_SLOT, older_lost)


def pinnable(slot_seq, writer_slot, live_slots):
    """A slot can be pinned when the writer is at slot writer_slot.

    The writer's current slot and its reserved next slot count as
    overwritten, and so does every slot more than live_slots - 1 behind the
    current one, where live_slots is the number of segments the writer
    cycles through (NSEG less the segments pinned by others).
    """
    if slot_seq >= writer_slot:
        return False
    return writer_slot - slot_seq <= live_slots - 2


@dataclass
class Packet:
    """One dump packet: its header words, data bytes and tuser of the beats."""

    instance: int
    header: list
    data: bytes
    known: bytes
    last_of_span: bool
    seq: int
    segment: int = None
    error_beats: frozenset = frozenset()

    @property
    def beats(self):
        return 1 + len(self.data) // DUMP_BEAT_BYTES


def header_words(instance, trigger_number, slot, first, end, segment, first_packet, last_packet,
                 lost_before, cut):
    """The 16 header words of a packet."""
    words = [0] * HEADER_WORDS
    word = instance & 0x3
    word |= (slot.epoch & 0xFF) << 8
    word |= HEAD_FIRST if first_packet else 0
    word |= HEAD_LAST if last_packet else 0
    word |= HEAD_LOST if lost_before else 0
    word |= HEAD_CUT if cut else 0
    word |= HEAD_DROPPED if slot.dropped else 0
    word |= HEAD_NO_START if slot.no_start else 0
    words[0] = word
    words[1] = trigger_number & 0xFFFFFFFF
    words[2] = slot.seq & 0xFFFFFFFF
    words[3] = slot.entry_first_frame() & 0xFFFFFFFF
    words[4] = slot.entry_frame_offset() & 0x7FFFFFF
    words[5] = slot.valid_bytes & 0x7FFFFFF
    words[6] = first & 0xFFFFFFFF
    words[7] = end & 0xFFFFFFFF
    words[8] = (segment or 0) & 0x3FF
    return words


def span_packets(instance, trigger_number, first, end, member, walk, segments=None):
    """Expected packets of one span, in slot order.

    segments maps a slot sequence number to its physical segment, where the
    test knows it.
    """
    packets = []
    lost = {slot.seq for slot in walk.lost}
    count = len(walk.pinned)
    previous = None
    for index, slot in enumerate(walk.pinned):
        # A lost slot shows in the next packet only
        if previous is None:
            lost_before = walk.older_lost or any(seq < slot.seq for seq in lost)
        else:
            lost_before = any(previous < seq < slot.seq for seq in lost)
        previous = slot.seq
        last = index == count - 1
        segment = None if segments is None else segments.get(slot.seq)
        words = header_words(instance, trigger_number, slot, first, end, segment, index == 0, last,
                             lost_before, walk.cut and last)
        packets.append(Packet(instance, words, bytes(slot.data), bytes(slot.known), last,
                              slot.seq, segment))
    return packets


def header_value(words):
    """The 512-bit header beat of 16 words."""
    value = 0
    for index, word in enumerate(words):
        value |= (word & 0xFFFFFFFF) << (32 * index)
    return value


def header_fields(value):
    """The 16 words of a header beat."""
    return [(value >> (32 * index)) & 0xFFFFFFFF for index in range(HEADER_WORDS)]


def signed32(word):
    return word - (1 << 32) if word & (1 << 31) else word


@dataclass
class DumpBeat:
    data: int
    last: bool
    keep: int
    user: int
    tid: int


@dataclass
class ReceivedPacket:
    """A packet cut from the recorded dump stream."""

    instance: int
    header: list
    data: bytes
    beats: list
    errors: list = field(default_factory=list)

    @property
    def seq(self):
        return self.header[2]

    @property
    def trigger_number(self):
        return self.header[1]

    @property
    def first(self):
        return signed32(self.header[6])

    @property
    def end(self):
        return signed32(self.header[7])

    @property
    def segment(self):
        return self.header[8] & 0x3FF

    @property
    def flags(self):
        return self.header[0]


def read_dump_stream(path, keep_bits=DUMP_BEAT_BYTES, user_bits=4):
    """Beats of a recorded dump stream (tdata, tlast, {tid, tuser, tkeep})."""
    beats = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 3:
                raise ValueError(f"{path}:{number}: expected 'tdata tlast tuser'")
            side = int(fields[2], 16)
            beats.append(DumpBeat(int(fields[0], 16), bool(int(fields[1], 16)),
                                  side & ((1 << keep_bits) - 1),
                                  (side >> keep_bits) & ((1 << user_bits) - 1),
                                  side >> (keep_bits + user_bits)))
    return beats


def parse_dump_stream(beats):
    """Cut dump beats into packets at tlast, checking the framing of each.

    Returns (packets, trailing beats after the last tlast).
    """
    packets = []
    start = 0
    for index, beat in enumerate(beats):
        if not beat.last:
            continue
        group = beats[start:index + 1]
        start = index + 1
        errors = []
        head = group[0]
        if not head.user & USER_HEADER:
            errors.append("first beat without the header bit")
        for position, beat_item in enumerate(group):
            if position and beat_item.user & USER_HEADER:
                errors.append(f"beat {position}: header bit on a data beat")
            if beat_item.tid != head.tid:
                errors.append(f"beat {position}: tid {beat_item.tid}, header had {head.tid}")
            if beat_item.keep != (1 << DUMP_BEAT_BYTES) - 1:
                errors.append(f"beat {position}: tkeep {beat_item.keep:#x}")
            if bool(beat_item.user & USER_LAST_OF_SPAN) != bool(head.user & USER_LAST_OF_SPAN):
                errors.append(f"beat {position}: last-of-span bit differs from the header's")
            if beat_item.user & 0x8:
                errors.append(f"beat {position}: tuser[3] set")
        data = b"".join(item.data.to_bytes(DUMP_BEAT_BYTES, "little") for item in group[1:])
        packets.append(ReceivedPacket(head.tid, header_fields(head.data), data, group, errors))
    return packets, len(beats) - start


def compare_packet(got, want, tolerance=2, reference=None):
    """Problems between a received packet and the model's, empty when they agree.

    Data bytes that the model knows must lie within tolerance LSB of it,
    because the FFT is not bit-exact and the 8-bit requantizer may round
    the other way. reference, when given,
    holds the exact bytes the same slot must hold (the channel stream), and
    the data must equal it wherever it is known. Data beats listed in the
    model's error_beats must be zero and marked with the read error bit.
    """
    problems = list(got.errors)
    for index, (word_got, word_want) in enumerate(zip(got.header, want.header)):
        if index == 8 and want.segment is None:
            continue
        if word_got != word_want:
            problems.append(f"header word {index} {word_got:#x}, model {word_want:#x}")
    if got.instance != want.instance:
        problems.append(f"tid {got.instance}, model {want.instance}")
    if len(got.data) != len(want.data):
        problems.append(f"{len(got.data)} data bytes, model {len(want.data)}")
        return problems
    if bool(got.beats[0].user & USER_LAST_OF_SPAN) != want.last_of_span:
        problems.append(f"last-of-span tuser {bool(got.beats[0].user & USER_LAST_OF_SPAN)}")
    errors = {index - 1 for index, beat in enumerate(got.beats) if beat.user & USER_READ_ERROR}
    if errors != set(want.error_beats):
        unexpected = sorted(errors - set(want.error_beats))
        missing = sorted(set(want.error_beats) - errors)
        problems.append(f"read error marks on data beats {unexpected[:4]} not expected, "
                        f"missing on {missing[:4]}")
    for beat in sorted(want.error_beats):
        if any(got.data[DUMP_BEAT_BYTES * beat:DUMP_BEAT_BYTES * (beat + 1)]):
            problems.append(f"data beat {beat} of a failed read is not zero")
            break
    failed = {beat * DUMP_BEAT_BYTES + k for beat in want.error_beats
              for k in range(DUMP_BEAT_BYTES)}
    bad = 0
    first_bad = None
    for index in range(len(want.data)):
        if not want.known[index] or index in failed:
            continue
        step = ((got.data[index] - want.data[index] + 128) & 0xFF) - 128
        if abs(step) > tolerance:
            bad += 1
            if first_bad is None:
                first_bad = index
    if bad:
        problems.append(f"{bad} data bytes differ from the model, first at byte {first_bad}")
    if reference is not None:
        data, known = reference
        differ = [index for index in range(len(want.data))
                  if known[index] and index not in failed and got.data[index] != data[index]]
        if differ:
            problems.append(f"{len(differ)} data bytes differ from the channel stream, first "
                            f"at byte {differ[0]}")
    return problems
