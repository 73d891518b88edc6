"""Channel stream checkers."""

from dataclasses import dataclass, field

import numpy as np

from . import channelizer, metrics
from .channelizer import MIN_FIRST_HOP

LANES = 4
TAG_MASK = 0xFF
TUSER_SOF = 1 << 8
TUSER_FLAGS = ("invalid", "gap", "pfb_sat", "fft_sat", "req_sat")
TUSER_FLAG_BITS = {"invalid": 9, "gap": 10, "pfb_sat": 11, "fft_sat": 12, "req_sat": 13}
TUSER_RESERVED = 0xC000


def _int8(value):
    value &= 0xFF
    return value - 256 if value & 0x80 else value


def unpack_beat(tdata):
    """Split a 128-bit channel beat into (2, 4) integer-valued complex samples.

    Lane l is bits [32l+31:32l] as {Y.Q, Y.I, X.Q, X.I}, X.I lowest. Row 0
    is X, row 1 is Y.
    """
    tdata = int(tdata)
    out = np.zeros((2, LANES), dtype=np.complex128)
    for lane in range(LANES):
        word = tdata >> (32 * lane)
        out[0, lane] = complex(_int8(word), _int8(word >> 8))
        out[1, lane] = complex(_int8(word >> 16), _int8(word >> 24))
    return out


def pack_beat(samples):
    """Inverse of unpack_beat: (2, 4) integer-valued complex to a 128-bit int."""
    tdata = 0
    for lane in range(LANES):
        parts = (
            samples[0][lane].real,
            samples[0][lane].imag,
            samples[1][lane].real,
            samples[1][lane].imag,
        )
        for index, part in enumerate(parts):
            tdata |= (int(round(part)) & 0xFF) << (32 * lane + 8 * index)
    return tdata


def expected_beats(frame):
    """The channel stream beats a model Frame should produce.

    Returns a list of (tdata, tlast, tuser) per beat. Flags the model leaves
    undecided (None) are given as 0, and a frame without content gives
    zero data, so compare those fields through compare_frame instead.
    """
    count = frame.M // LANES
    chan8 = frame.chan8 if frame.chan8 is not None else np.zeros((2, frame.M), np.complex128)
    flags = sum(1 << bit for name, bit in TUSER_FLAG_BITS.items() if frame.flags.get(name))
    beats = []
    for index in range(count):
        tuser = frame.number & TAG_MASK
        if index == 0:
            tuser |= TUSER_SOF
        if index == count - 1:
            tuser |= flags
        tdata = pack_beat(chan8[:, LANES * index:LANES * (index + 1)])
        beats.append((tdata, int(index == count - 1), tuser))
    return beats


@dataclass
class ReceivedFrame:
    """A frame collected from the channel output stream.

    Attributes:
        tag: frame number low 8 bits from tuser of the first beat.
        chan8: (2, 4 x beats) integer-valued complex channel values.
        flags: dict of the tuser flags on the last beat.
        errors: framing errors found while parsing (tuser bits on the wrong
            beat, a tag that changes inside the frame, a missing start).
    """

    tag: int
    chan8: np.ndarray
    flags: dict
    errors: list = field(default_factory=list)

    @property
    def beats(self):
        return self.chan8.shape[1] // LANES


def read_beats(path):
    """Read a recorded stream file, one beat a line as hex 'tdata tlast tuser'.

    Returns (tdata, tlast, tuser) lists of ints.
    """
    tdata, tlast, tuser = [], [], []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("//")[0].split("#")[0].strip()
            if not text:
                continue
            fields = text.split()
            if len(fields) != 3:
                raise ValueError(f"{path}:{number}: expected 'tdata tlast tuser'")
            tdata.append(int(fields[0], 16))
            tlast.append(int(fields[1], 16))
            tuser.append(int(fields[2], 16))
    return tdata, tlast, tuser


def parse_chan_stream(tdata, tlast, tuser):
    """Cut a recorded channel stream into frames at tlast.

    Arguments:
        tdata, tlast, tuser: per-beat values in arrival order.

    Returns:
        (frames, trailing): a list of ReceivedFrame and the number of beats
        after the last tlast (a frame still in flight when recording ended).
    """
    frames = []
    start = 0
    for index, last in enumerate(tlast):
        if not last:
            continue
        frames.append(_parse_frame(tdata[start:index + 1], tuser[start:index + 1]))
        start = index + 1
    return frames, len(tlast) - start


def _parse_frame(tdata, tuser):
    errors = []
    tag = tuser[0] & TAG_MASK
    count = len(tdata)
    chan8 = np.zeros((2, LANES * count), dtype=np.complex128)
    flag_mask = sum(1 << bit for bit in TUSER_FLAG_BITS.values())
    for index, (data, user) in enumerate(zip(tdata, tuser)):
        chan8[:, LANES * index:LANES * (index + 1)] = unpack_beat(data)
        if user & TAG_MASK != tag:
            errors.append(f"beat {index}: frame tag {user & TAG_MASK:#x}, first beat had {tag:#x}")
        if bool(user & TUSER_SOF) != (index == 0):
            errors.append(f"beat {index}: start-of-frame bit {int(bool(user & TUSER_SOF))}")
        if index != count - 1 and user & flag_mask:
            errors.append(f"beat {index}: flag bits {user & flag_mask:#x} before the last beat")
        if user & TUSER_RESERVED:
            errors.append(f"beat {index}: reserved tuser bits set")
    flags = {name: bool(tuser[-1] >> bit & 1) for name, bit in TUSER_FLAG_BITS.items()}
    return ReceivedFrame(tag, chan8, flags, errors)


def compare_frame(received, expected, tolerance=1, check_invalid_content=False):
    """Compare one received frame with its model Frame.

    The length, tuser flags and channel values are checked. Values must lie
    within ``tolerance`` output LSBs of the model's requantization of the
    double-precision result. A flag the model leaves undecided (None) is not
    checked, nor is the content of an invalid frame unless
    ``check_invalid_content`` is set and the model has it. The content of a
    frame whose FFT saturates, or may saturate, is not checked either,
    because the clamped values depend on the design's stage arithmetic.

    Returns a list of error strings, empty when the frame matches.
    """
    errors = [f"frame {expected.number}: {error}" for error in received.errors]
    if received.beats != expected.M // LANES:
        errors.append(
            f"frame {expected.number}: {received.beats} beats, expected {expected.M // LANES}"
        )
        return errors
    for name in TUSER_FLAGS:
        want = expected.flags.get(name)
        if want is not None and received.flags[name] != want:
            errors.append(
                f"frame {expected.number}: flag {name} is {int(received.flags[name])}, "
                f"expected {int(want)}"
            )
    skip = expected.flags["invalid"] and not check_invalid_content
    skip = skip or expected.flags["fft_sat"] is not False
    if expected.chan8 is not None and not skip:
        diff = np.maximum(
            np.abs(received.chan8.real - expected.chan8.real),
            np.abs(received.chan8.imag - expected.chan8.imag),
        )
        worst = float(diff.max())
        if worst > tolerance:
            pol, channel = np.unravel_index(int(np.argmax(diff)), diff.shape)
            errors.append(
                f"frame {expected.number}: channel {channel} pol {'XY'[pol]} off by {worst:g} LSB "
                f"(got {received.chan8[pol, channel]}, model {expected.chan8[pol, channel]}), "
                f"{int((diff > tolerance).sum())} values beyond {tolerance}"
            )
    return errors


@dataclass
class SequenceReport:
    """Outcome of check_frame_sequence.

    Attributes:
        errors: list of error strings, empty when the stream is correct.
        matched: list of (received index, model frame number) pairs.
        missing: model frame numbers not received before the last received
            frame (drops at the output FIFO).
        tail: model frame numbers after the last received frame.
    """

    errors: list
    matched: list
    missing: list
    tail: list

    @property
    def ok(self):
        return not self.errors


def check_frame_sequence(received, expected, tolerance=1, allow_drops=True, max_tail=None,
                         check_invalid_content=False):
    """Check a received frame sequence against the model's frames.

    Frames must arrive in frame-number order, each one whole and matching
    the model (compare_frame). A frame missing in the middle is a drop,
    allowed only with ``allow_drops``. Model frames after the last received
    one are the tail, frames still in the pipeline when the run ended; more
    than ``max_tail`` of them is an error (None for no limit). Received
    frames are matched on the 8-bit tag, so fewer than 256 consecutive
    frames may go missing.

    Arguments:
        received: list of ReceivedFrame in arrival order.
        expected: list of model Frame in number order (StreamResult.frames).

    Returns:
        A SequenceReport.
    """
    errors = []
    matched = []
    missing = []
    position = 0
    for index, frame in enumerate(received):
        found = None
        for candidate in range(position, min(position + 256, len(expected))):
            if expected[candidate].number & TAG_MASK == frame.tag:
                found = candidate
                break
        if found is None:
            errors.append(
                f"received frame {index} (tag {frame.tag:#x}) matches no model frame "
                f"from number {expected[position].number if position < len(expected) else 'end'}"
            )
            break
        skipped = [expected[gap].number for gap in range(position, found)]
        if skipped and not allow_drops:
            errors.append(f"frames {skipped} missing before received frame {index}")
        missing.extend(skipped)
        errors.extend(
            compare_frame(frame, expected[found], tolerance, check_invalid_content)
        )
        matched.append((index, expected[found].number))
        position = found + 1
    tail = [frame.number for frame in expected[position:]]
    if max_tail is not None and len(tail) > max_tail:
        errors.append(f"{len(tail)} model frames never received (at most {max_tail} allowed)")
    if not received and expected:
        errors.append("no frame received")
    return SequenceReport(errors, matched, missing, tail)


def match_tags(received, numbers):
    """Pair received frames with model frame numbers by their 8-bit tags.

    Walks both lists in order, so a received frame takes the first model
    number at or after the previous match whose low 8 bits equal its tag.

    Returns a list of (received index, position in numbers), stopping at the
    first received frame that matches nothing.
    """
    pairs = []
    position = 0
    for index, frame in enumerate(received):
        found = None
        for candidate in range(position, min(position + 256, len(numbers))):
            if numbers[candidate] & TAG_MASK == frame.tag:
                found = candidate
                break
        if found is None:
            break
        pairs.append((index, found))
        position = found + 1
    return pairs


def find_first_hop(received, result, change_index, max_hop=64, limit_dbc=-30.0):
    """Find the first new hop k the design chose at a mode change.

    Frame numbers do not depend on k, so received frames are paired with
    model numbers first. The first valid received frame of the new mode,
    i frames after the first new one, is then compared with the new mode's
    frame k - 15 + i for every k from 0 to ``max_hop``, and the best match
    fixes k. The model may have been run with any first_hop for the change.

    Arguments:
        received: list of ReceivedFrame.
        result: StreamResult of run_stream.
        change_index: which mode change (0 for the first).
        max_hop: largest k tried.
        limit_dbc: a match must be better than this.

    Returns:
        (k, dbc) of the best match, or (None, best dbc) when none is good
        enough or no valid new-mode frame was received.
    """
    mode = result.modes[change_index + 1]
    numbers = [frame.number for frame in result.frames]
    epochs = [frame.epoch for frame in result.frames]
    new_numbers = [number for number, epoch in zip(numbers, epochs) if epoch == mode.epoch]
    if not new_numbers:
        return None, None
    first_number = new_numbers[0]
    target = None
    offset = None
    for index, position in match_tags(received, numbers):
        frame = received[index]
        if epochs[position] == mode.epoch and not frame.flags["invalid"]:
            target = frame
            offset = numbers[position] - first_number
            break
    if target is None:
        return None, None
    config = mode.config
    best = (None, np.inf)
    for k in range(max_hop + 1):
        m = k - 15 + offset
        if m < 0 or m * config.D + 12 * config.M > mode.x.shape[0]:
            continue
        frame = config.frame(mode.x, mode.y, m)
        if target.chan8.shape != frame.chan8.shape:
            continue
        value = metrics.dbc(target.chan8, frame.chan8)
        if value < best[1]:
            best = (k, value)
    if best[0] is None or best[1] > limit_dbc:
        return None, best[1]
    return best


def check_mode_changes(received, beats, config, mode_changes, tolerance=1, max_hop=64,
                       allow_drops=True, max_tail=None):
    """Check a stream with mode changes, letting the design choose each k.

    For every change in order, k is found from the received frames
    (find_first_hop) and must be at least 3. The model is then run with the
    found values and the whole sequence is checked (check_frame_sequence),
    which covers the 12 invalid flags from mode frame k - 15 and the content
    of every valid frame.

    Arguments:
        received: list of ReceivedFrame.
        beats, config, mode_changes: as for channelizer.run_stream. The
            first_hop of each change is ignored.

    Returns:
        (hops, result, report): the k found per change (None where not
        found), the StreamResult run with them and the SequenceReport, whose
        errors also list every k that is missing or below 3.
    """
    changes = [
        channelizer.ModeChange(change.beat, change.config, MIN_FIRST_HOP) for change in mode_changes
    ]
    hops = []
    problems = []
    for index in range(len(changes)):
        result = channelizer.run_stream(beats, config, changes, compute=False)
        k, value = find_first_hop(received, result, index, max_hop)
        hops.append(k)
        if k is None:
            problems.append(f"mode change {index}: no received frame matches any first hop k")
            continue
        if k < MIN_FIRST_HOP:
            problems.append(f"mode change {index}: first hop {k} below {MIN_FIRST_HOP}")
            continue
        changes[index] = channelizer.ModeChange(changes[index].beat, changes[index].config, k)
    result = channelizer.run_stream(beats, config, changes)
    report = check_frame_sequence(
        received, result.frames, tolerance, allow_drops=allow_drops, max_tail=max_tail
    )
    report.errors[:0] = problems
    return hops, result, report
