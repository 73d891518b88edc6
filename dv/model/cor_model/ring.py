"""Voltage ring writer."""

from dataclasses import dataclass, field

import numpy as np

BEAT_BYTES = 16
BURST_BYTES = 1024
SEG_LOG2_MIN = 16
SEG_LOG2_MAX = 26
NSEG_MIN = 2
NSEG_MAX = 1024


def frame_bytes(chan8):
    """Bytes of one requantized frame in stream order.

    chan8 is the (2, M) integer-valued complex array of a frame. Beat j
    carries channels 4j to 4j + 3, lane l in bytes 4l to 4l + 3 as X.I, X.Q,
    Y.I, Y.Q (tdata byte i at address offset i), so the frame is 4M bytes.
    """
    chan8 = np.asarray(chan8)
    parts = np.stack(
        [chan8[0].real, chan8[0].imag, chan8[1].real, chan8[1].imag], axis=1
    )
    values = np.rint(parts).astype(np.int64)
    if values.min() < -128 or values.max() > 127:
        raise ValueError("channel value outside int8")
    return (values & 0xFF).astype(np.uint8).tobytes()


@dataclass
class SegmentEntry:
    """Segment table entry of one physical segment.

    Attributes follow the segment table fields. ``closed`` is False for the
    slot still being written when the run ended, whose valid_bytes is then
    the count written so far. first_frame and frame_offset are None while no
    frame has started in the slot.
    """

    seq: int
    first_frame: int
    frame_offset: int
    valid_bytes: int
    epoch: int
    written: bool = True
    dropped: bool = False
    pins: int = 0
    closed: bool = True


@dataclass
class RingImage:
    """Expected ring state after a run.

    Attributes:
        base: RING_BASE.
        seg_bytes: 2^SEG_LOG2.
        nseg: number of physical segments.
        memory: dict physical segment -> bytearray of the segment as the
            memory should hold it (bytes never written are zero).
        written: dict physical segment -> bytearray mask, 1 where the ring
            wrote the byte at some time.
        entries: list per physical segment of SegmentEntry, or None for a
            segment never used.
        slots: list of (seq, physical segment) in slot order.
    """

    base: int
    seg_bytes: int
    nseg: int
    memory: dict
    written: dict
    entries: list
    slots: list = field(default_factory=list)

    def address(self, segment, offset=0):
        """Byte address of an offset in a physical segment."""
        return self.base + segment * self.seg_bytes + offset

    @property
    def current_slot(self):
        """Sequence number of the slot being written (RING_SLOT)."""
        return self.slots[-1][0] if self.slots else None

    @property
    def current_segment(self):
        """Physical segment being written (RING_STATUS current segment)."""
        return self.slots[-1][1] if self.slots else None


def expected_ring(frames_bytes, base, seg_log2, nseg, pinned=(), dropped=()):
    """Expected ring memory and segment table after a run.

    Slot 0 starts with the first frame given, in the first unpinned physical
    segment from segment 0 on. Every later slot takes the next unpinned
    physical segment after the previous slot's, with wrap. A slot ends when
    its segment is full, or early when a frame of a new mode epoch starts,
    which then opens a new slot. Frames straddle segment ends. A frame
    dropped from the ring takes no space and marks its slot dropped.

    Arguments:
        frames_bytes: list of (number, epoch, data) for every frame in stream
            order from the first frame start after the ring enable.
        base: RING_BASE byte address (64 KB aligned).
        seg_log2: SEG_LOG2, segment size 2^seg_log2 bytes.
        nseg: number of physical segments.
        pinned: physical segments held pinned for the whole run.
        dropped: frame numbers dropped from the ring.

    Returns:
        A RingImage.
    """
    if not SEG_LOG2_MIN <= seg_log2 <= SEG_LOG2_MAX:
        raise ValueError(f"SEG_LOG2 {seg_log2} out of range")
    if not NSEG_MIN <= nseg <= NSEG_MAX:
        raise ValueError(f"NSEG {nseg} out of range")
    if base % (1 << SEG_LOG2_MIN):
        raise ValueError("ring base not 64 KB aligned")
    seg_bytes = 1 << seg_log2
    pinned = set(pinned)
    dropped = set(dropped)
    if len(pinned) >= nseg:
        raise ValueError("every segment is pinned")
    image = RingImage(base, seg_bytes, nseg, {}, {}, [None] * nseg)

    def next_segment(previous):
        segment = 0 if previous is None else (previous + 1) % nseg
        while segment in pinned:
            segment = (segment + 1) % nseg
        return segment

    state = {"segment": None, "offset": 0, "entry": None}

    def open_slot(epoch):
        if state["entry"] is not None:
            state["entry"].closed = True
        segment = next_segment(state["segment"])
        seq = len(image.slots)
        entry = SegmentEntry(seq, None, None, 0, epoch, closed=False)
        entry.pins = 0
        image.entries[segment] = entry
        image.slots.append((seq, segment))
        image.memory.setdefault(segment, bytearray(seg_bytes))
        image.written.setdefault(segment, bytearray(seg_bytes))
        state.update(segment=segment, offset=0, entry=entry)

    epoch_now = None
    for number, epoch, data in frames_bytes:
        if number in dropped:
            if state["entry"] is None or epoch != epoch_now:
                open_slot(epoch)
                epoch_now = epoch
            state["entry"].dropped = True
            continue
        if state["entry"] is None or epoch != epoch_now:
            open_slot(epoch)
            epoch_now = epoch
        elif state["offset"] == seg_bytes:
            open_slot(epoch)
        entry = state["entry"]
        if entry.first_frame is None:
            entry.first_frame = number
            entry.frame_offset = state["offset"]
        position = 0
        while position < len(data):
            if state["offset"] == seg_bytes:
                open_slot(epoch)
                entry = state["entry"]
            room = seg_bytes - state["offset"]
            chunk = data[position:position + room]
            start = state["offset"]
            image.memory[state["segment"]][start:start + len(chunk)] = chunk
            image.written[state["segment"]][start:start + len(chunk)] = b"\x01" * len(chunk)
            state["offset"] += len(chunk)
            entry.valid_bytes = state["offset"]
            position += len(chunk)
    return image
