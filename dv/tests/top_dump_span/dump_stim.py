"""Dump test registers, ring contents and packet checks."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402
from cor_model import checker, trigger  # noqa: E402

# Instance registers of the trigger path
TRIG_STATUS = 0x98
TOKEN_LEVEL = 0x9C
INST_IRQ_ENABLE = 0xA4
TRIG_REASON_MASK = 0x7
TRIG_HELD = 1 << 4
TRIG_PINNED_SHIFT = 16
TRIG_PINNED_MASK = 0x7FF << TRIG_PINNED_SHIFT
TOKEN_LEVEL_MASK = 0x7FF

IRQ_DUMP_DONE = 1 << 5
IRQ_FAULT = 1 << 1
IRQ_COMMIT_DONE = 1 << 3
IRQ_COMMIT_REFUSED = 1 << 4
GLOBAL_IRQ_RING_FAULT = 1 << 4
RING_RUNNING = 1 << 0
RING_REFUSED = 1 << 1
RING_FAULT = 1 << 2
RESP_SLVERR = 2

SEG_LOG2 = 16

# Clocks from a commit write to its decision, plus the poll's read interval
REFILL_SLACK = 400
SEG_BYTES = 1 << SEG_LOG2
FRAME_CLOCKS = ss.M // 4
BLOCK_CLOCKS = search.BLOCK * FRAME_CLOCKS
SEGMENT_CLOCKS = SEG_BYTES // 16


def inst_reg(index, offset):
    return ss.inst_reg(index, offset)


# Enabling the ring clears its 1,024-entry segment table before slot 0 starts
RING_CLEAR_CLOCKS = 1100


def ring_setup(script, nseg):
    """Ring of nseg segments, enabled and cleared before the stream starts."""
    ss.ring_setup(script, nseg, SEG_LOG2)
    script.add("wait_clocks", RING_CLEAR_CLOCKS)


def read_trigger_state(script, index, tag):
    """TRIG_STATUS, TOKEN_LEVEL and the counters of the trigger path, tagged."""
    script.read(inst_reg(index, TRIG_STATUS), f"{tag}_TRIG_STATUS")
    script.read(inst_reg(index, TOKEN_LEVEL), f"{tag}_TOKEN_LEVEL")
    script.read(inst_reg(index, ss.TRIG_REFUSED_COUNT), f"{tag}_TRIG_REFUSED")
    script.read(inst_reg(index, ss.DUMP_COUNT), f"{tag}_DUMP_COUNT")
    script.read(inst_reg(index, ss.BLOCK_COUNT), f"{tag}_BLOCK_COUNT")


def model_ring_frames(frames):
    """Ring frames (number, epoch, bytes, known) of model frames, unknown content zero."""
    result = []
    for frame in frames:
        length = 4 * frame.M
        if frame.chan8 is None:
            result.append((frame.number, frame.epoch, bytes(length), bytes(length)))
        else:
            result.append((frame.number, frame.epoch, checker_bytes(frame.chan8),
                           b"\x01" * length))
    return result


def checker_bytes(chan8):
    from cor_model import ring

    return ring.frame_bytes(chan8)


def stream_ring_frames(outdir, epochs=None, name="chan.txt"):
    """Ring frames of the recorded channel stream, numbered from frame 0 in arrival order.

    The channel sink never stalls in these tests, so no frame is dropped at
    the output and the stream holds every frame the ring writes. epochs maps
    a frame number to its epoch (default 1 for every frame).
    """
    path = os.path.join(outdir, name)
    if not os.path.exists(path):
        raise FileNotFoundError(f"{path} is missing")
    tdata, tlast, tuser = checker.read_beats(path)
    received, _ = checker.parse_chan_stream(tdata, tlast, tuser)
    result = []
    problems = []
    for number, frame in enumerate(received):
        if frame.tag != number & 0xFF:
            problems.append(f"channel frame {number} carries tag {frame.tag}")
        chan8 = frame.chan8
        data = checker_bytes(chan8)
        epoch = 1 if epochs is None else epochs(number)
        result.append((number, epoch, data, b"\x01" * len(data)))
    return result, problems


def lost_boundary_ok(member, pinned, writer_low, writer_high, live):
    """The first pinned slot agrees with a walk made while the writer was in [low, high].

    A slot is lost when the writer is at most live - 1 slots ahead of it
    fails, so the first pinned slot b must satisfy
    writer_low - live + 2 <= b <= writer_high - live + 2, or be the first
    slot of the span.
    """
    if not pinned:
        return True
    first = pinned[0]
    low = writer_low - live + 2
    high = writer_high - live + 2
    if first == member[0]:
        return first >= low
    return low <= first <= high


def require_files(verdict, outdir, names):
    """Fail the check at once when an input file of the run is missing."""
    missing = [name for name in names if not os.path.exists(os.path.join(outdir, name))]
    for name in missing:
        verdict.check(False, f"{name} is missing")
    if missing:
        verdict.finish()


def group_packets(packets):
    """Packets per (instance, trigger number), in arrival order."""
    spans = {}
    for packet in packets:
        spans.setdefault((packet.instance, packet.trigger_number), []).append(packet)
    return spans


def check_span(verdict, label, got, first, end, instance, number, model_slots, exact_slots,
               quota, lost=None, segments=None, start_seq=0, sent=None, error_beats=None):
    """Check one span's packets against the model's walk.

    lost is the set of slot sequence numbers the walk must lose, or a
    function of the member list that returns it from the received packets.
    Returns the walk the check expected.
    """
    member, complete = trigger.span_slots(model_slots, first, end)
    verdict.check(complete, f"{label}: the model's ring holds the whole span {first} to {end}")
    seqs = [slot.seq for slot in member]
    if callable(lost):
        lost = lost(seqs, [packet.seq for packet in got])
    lost = set(lost or ())
    walk = trigger.pin_walk(member, lost, quota, first=first, start_seq=start_seq)
    want = trigger.span_packets(instance, number, first, end, member, walk, segments)
    if sent is not None:
        low, high = sent
        verdict.check(low <= len(got) <= high, f"{label}: {len(got)} packets sent before the "
                      f"span was released, {low} to {high} allowed")
        want = want[:max(low, min(len(got), high))]
    for packet in want:
        packet.error_beats = frozenset((error_beats or {}).get(packet.seq, ()))
    verdict.info(f"{label}: span {first} to {end}, slots {seqs}, lost {sorted(lost)}, "
                 f"pinned {[slot.seq for slot in walk.pinned]}, cut {walk.cut}")
    verdict.check([packet.seq for packet in got] == [packet.seq for packet in want],
                  f"{label}: packets of slots {[packet.seq for packet in got]}, model "
                  f"{[packet.seq for packet in want]}")
    exact = {slot.seq: slot for slot in exact_slots}
    for packet_got, packet_want in zip(got, want):
        slot = exact.get(packet_want.seq)
        reference = None if slot is None else (bytes(slot.data), bytes(slot.known))
        problems = trigger.compare_packet(packet_got, packet_want, reference=reference)
        verdict.check(not problems, f"{label}: slot {packet_want.seq} (segment "
                      f"{packet_got.segment}) header and {len(packet_got.data)} data bytes"
                      + (f": {'; '.join(problems[:4])}" if problems else ""))
    return walk


def read_packets(verdict, outdir, name="dump_stream.txt"):
    """Packets of a recorded dump stream; a missing file fails the check."""
    path = os.path.join(outdir, name)
    if not os.path.exists(path):
        verdict.check(False, f"{name} is missing")
        return []
    beats = trigger.read_dump_stream(path)
    packets, trailing = trigger.parse_dump_stream(beats)
    verdict.check(trailing == 0, f"{name}: {len(beats)} beats, {len(packets)} packets, "
                  f"{trailing} beats after the last tlast")
    return packets


def trigger_match(got, want, pulses, cfg):
    """Problems between a design trigger candidate and the model's, empty when they agree.

    The DM may also lie within one trial of the pulse's own trial, because
    neighbouring trials of a pulse can reach nearly the same S/N and the
    trigger checks only need the candidate that the design queued.
    """
    problems = ss.match(got, want)
    if problems and all(problem.startswith("DM ") for problem in problems):
        trials = [ss.pulse_trial(pulse, cfg) for pulse in pulses]
        if any(abs(got.dm - trial) <= 1 for trial in trials):
            return []
    return problems


def design_candidates(regs, index, count):
    found, missing = ss.parse_candidates(regs, index, count)
    return found, missing


def block_count_rate(verdict, regs, index, tag_start, tag_end, clock_start, clock_end, nt=1):
    """Blocks searched between two reads against the blocks the stream delivered meanwhile."""
    start = regs.get(tag_start)
    end = regs.get(tag_end)
    clocks_a = regs.get(clock_start)
    clocks_b = regs.get(clock_end)
    if None in (start, end, clocks_a, clocks_b):
        verdict.check(False, f"instance {index}: block count reads missing")
        return
    period = BLOCK_CLOCKS * nt
    delivered = (clocks_b - clocks_a) // period
    verdict.check(end - start >= delivered - 1,
                  f"instance {index}: {end - start} blocks searched in {clocks_b - clocks_a} "
                  f"clocks, at least {delivered - 1} at the block rate")


__all__ = ["ss", "io", "search", "trigger"]
