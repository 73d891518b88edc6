#!/usr/bin/env python3
"""Check ring placement, segment table and memory against a Python packing model."""

import sys
from pathlib import Path

RING_BASE = 0x01_2345_0000
SEG_BYTES = 1 << 16
NSEG = 5
BURST_BYTES = 1024
BEAT_BYTES = 64
MAX_SEGMENTS = 1024
STALL_MARGIN_BEFORE = 100
STALL_MARGIN_AFTER = 500

# Segment table entry fields, lowest first
FIELDS = [("pins", 4), ("dropped", 1), ("written", 1), ("epoch", 8), ("valid_bytes", 27),
          ("frame_offset", 27), ("first_frame", 32), ("tail_done", 1), ("tail_frame", 32),
          ("head_frame", 32), ("seq", 32)]


def decode_entry(value):
    entry = {}
    for name, width in FIELDS:
        entry[name] = value & ((1 << width) - 1)
        value >>= width
    return entry


def mix(value):
    value = (value * 0x9E3779B1) & 0xFFFFFFFF
    return value ^ (value >> 16)


def burst_words(frame, burst):
    """The 16 memory words of one burst, as integers."""
    words = []
    for word in range(16):
        value = 0
        for quarter in range(4):
            beat = burst * 64 + word * 4 + quarter
            for lane in range(4):
                data = mix((frame * 4096 + beat * 4 + lane) & 0xFFFFFFFF)
                value |= data << (128 * quarter + 32 * lane)
        words.append(value)
    return words


def pack(frames, dropped, admitted):
    """Place every frame, return the requested bursts, the table operations and the slots.

    A dropped frame takes no bytes. The bursts it had already requested are the
    leading part of its placement and are overwritten by the frames after it.
    """
    bursts = []
    operations = [("reserve", 0, 0)]
    slots = []
    errors = []
    state = {"slot": 0, "segment": 0, "offset": 0, "epoch": None, "first": None, "dropped": False,
             "head": None, "last": None}

    def close(valid_bytes, crossing=None):
        head = state["head"] if state["head"] is not None else state["first"][0]
        tail, tail_done = (crossing, 0) if crossing is not None else (state["last"], 1)
        slots.append({"slot": state["slot"], "segment": state["segment"], "valid_bytes": valid_bytes,
                      "epoch": state["epoch"], "first": state["first"], "dropped": state["dropped"],
                      "head": head, "tail": tail, "tail_done": tail_done})
        operations.append(("close", state["segment"], len(slots) - 1))

    def move(epoch):
        state["slot"] += 1
        state["segment"] = (state["segment"] + 1) % NSEG
        state["offset"] = 0
        state["epoch"] = epoch
        state["first"] = None
        state["dropped"] = False
        state["head"] = None
        operations.append(("reserve", (state["segment"] + 1) % NSEG, state["slot"] + 1))

    for number, epoch, channels in frames:
        count = channels * 4 // BURST_BYTES
        if state["epoch"] is None:
            state["epoch"] = epoch
            operations.append(("reserve", 1 % NSEG, 1))
        elif (epoch != state["epoch"] and state["offset"] != 0) or state["offset"] == SEG_BYTES:
            close(state["offset"])
            move(epoch)

        # Placement of the frame, crossing into the next segment if it fills this one
        places = []
        segment = state["segment"]
        offset = state["offset"]
        for burst in range(count):
            if offset == SEG_BYTES:
                segment = (segment + 1) % NSEG
                offset = 0
            places.append(RING_BASE + segment * SEG_BYTES + offset)
            offset += BURST_BYTES
        crossed = segment != state["segment"]

        # Bursts the writer took from the frame
        taken = admitted.get(number, [])
        matched = len(taken)
        if taken != places[:matched]:
            errors.append(f"frame {number} bursts at {[hex(a) for a in taken]}, "
                          f"expected {[hex(a) for a in places[:matched]]}")
        for burst, addr in enumerate(taken):
            bursts.append({"addr": addr, "frame": number, "burst": burst})
        if number in dropped:
            if matched == count:
                errors.append(f"frame {number} counted as dropped but written whole")
            state["dropped"] = True
            continue
        if matched != count:
            errors.append(f"frame {number} wrote {matched} of {count} bursts without a drop")
            continue
        if state["offset"] == 0:
            state["epoch"] = epoch
        if state["first"] is None:
            state["first"] = (number, state["offset"])
        if crossed:
            close(SEG_BYTES, crossing=number)
            move(epoch)
            state["head"] = number
        state["last"] = number
        state["offset"] = offset
    if state["offset"]:
        close(state["offset"])
    return bursts, operations, slots, errors


def main():
    outdir = Path(sys.argv[1])
    errors = []

    # Read the logs
    frames = []
    frame_cycles = {}
    stalls = []
    for line in (outdir / "frames.txt").read_text().splitlines():
        fields = line.split()
        if fields[0] == "stall":
            stalls.append([int(fields[1]), None])
        elif fields[0] == "resume":
            stalls[-1][1] = int(fields[1])
        else:
            number, epoch, channels, cycle = (int(v) for v in fields)
            frames.append((number, epoch, channels))
            frame_cycles[number] = (cycle, cycle + channels // 4)
    requests = [int(v, 16) for v in (outdir / "reqs.txt").read_text().split()]
    table_writes = []
    for line in (outdir / "seg_writes.txt").read_text().splitlines():
        segment, value = line.split()
        table_writes.append((int(segment), decode_entry(int(value, 16))))
    slot_writes = [tuple(int(v) for v in line.split())
                   for line in (outdir / "slot_writes.txt").read_text().splitlines()]
    summary = dict(line.split() for line in (outdir / "summary.txt").read_text().splitlines())
    memory = {}
    for line in (outdir / "ring_mem.txt").read_text().splitlines():
        addr, data = line.split()
        memory[int(addr, 16)] = int(data, 16)
    print(f"check: {len(frames)} frames, {len(requests)} ring bursts requested, "
          f"{len(table_writes)} table writes")

    # Place frames, dropped ones take no bytes
    dropped_list = [int(v) for v in (outdir / "ring_drops.txt").read_text().split()]
    dropped_frames = set(dropped_list)
    if len(dropped_list) != len(dropped_frames):
        errors.append("drop: a frame was counted twice")
    if int(summary["drops"]) != len(dropped_list):
        errors.append(f"drop: counted {summary['drops']}, logged {len(dropped_list)}")
    admitted = {}
    for line in (outdir / "bursts.txt").read_text().splitlines():
        number, addr = line.split()
        admitted.setdefault(int(number), []).append(int(addr, 16))
    bursts, operations, slots, pack_errors = pack(frames, dropped_frames, admitted)
    errors += [f"placement: {message}" for message in pack_errors]
    if [burst["addr"] for burst in bursts] != requests:
        errors.append("placement: memory requests differ from the bursts taken, in order")

    # Drops only inside the memory stall
    for number in sorted(dropped_frames):
        start, end = frame_cycles[number]
        if not any(end >= stall - STALL_MARGIN_BEFORE and start <= resume + STALL_MARGIN_AFTER
                   for stall, resume in stalls):
            errors.append(f"drop: frame {number} dropped outside the memory stalls")
    if not dropped_frames:
        errors.append("drop: the memory stall dropped no frame")
    partial = {b["frame"] for b in bursts if b["frame"] in dropped_frames}
    print(f"check: {len(dropped_frames)} frames dropped in {len(stalls)} stalls, {len(partial)} of "
          f"them after writing some bursts")
    if len(partial) < 2:
        errors.append("drop: fewer than two frames were cut after writing some bursts")
    crossing_cuts = [number for number in partial
                     if len({(addr - RING_BASE) // SEG_BYTES for addr in admitted[number]}) > 1]
    print(f"check: {len(crossing_cuts)} cut frames had crossed a segment end")
    if not crossing_cuts:
        errors.append("drop: no frame was cut after crossing a segment end")

    # Segment table writes in order, after the clearing sweep
    sweeps = 0
    while len(table_writes) >= MAX_SEGMENTS and \
            [segment for segment, _ in table_writes[:MAX_SEGMENTS]] == list(range(MAX_SEGMENTS)) and \
            not any(any(entry.values()) for _, entry in table_writes[:MAX_SEGMENTS]):
        table_writes = table_writes[MAX_SEGMENTS:]
        sweeps += 1
    if sweeps != 1:
        errors.append(f"table: {sweeps} clearing sweeps, expected one at the enable")
    writes = table_writes
    expected = []
    for kind, segment, index in operations:
        if kind == "reserve":
            expected.append((segment, {"pins": 0, "dropped": 0, "written": 0, "epoch": 0,
                                       "valid_bytes": 0, "frame_offset": 0, "first_frame": 0,
                                       "tail_done": 0, "tail_frame": 0, "head_frame": 0,
                                       "seq": index}))
        else:
            slot = slots[index]
            first = slot["first"]
            expected.append((segment, {
                "pins": 0, "dropped": int(slot["dropped"]), "written": 1,
                "epoch": slot["epoch"], "valid_bytes": slot["valid_bytes"],
                "frame_offset": first[1] if first else slot["valid_bytes"],
                "first_frame": first[0] if first else 0, "tail_done": slot["tail_done"],
                "tail_frame": slot["tail"], "head_frame": slot["head"], "seq": slot["slot"]}))
    if len(writes) != len(expected):
        errors.append(f"table: {len(writes)} writes, model has {len(expected)}")
    for index, (got, want) in enumerate(zip(writes, expected)):
        if got != want:
            errors.append(f"table: write {index} is {got}, expected {want}")
            break
    closed = sum(1 for kind, _, _ in operations if kind == "close")
    early = sum(1 for slot in slots if slot["valid_bytes"] < SEG_BYTES)
    straddling = sum(1 for slot in slots if slot["first"] and slot["first"][1] > 0)
    print(f"check: {closed} slots closed, {early} of them early, "
          f"{sum(slot['dropped'] for slot in slots)} marked dropped, "
          f"{straddling} start with the tail of a frame")
    if straddling == 0:
        errors.append("table: no frame spans a segment end")
    if early < 2:
        errors.append("table: fewer than two slots closed early by a mode change")

    # Slot table
    expected_slots = [(slot["slot"], slot["segment"]) for slot in slots]
    if slot_writes[:len(expected_slots)] != expected_slots:
        errors.append(f"slot table: writes {slot_writes[:6]}..., expected {expected_slots[:6]}...")

    # Memory contents
    expected_memory = {}
    for burst in bursts:
        for word, value in enumerate(burst_words(burst["frame"], burst["burst"])):
            expected_memory[burst["addr"] + word * BEAT_BYTES] = value
    missing = [addr for addr in expected_memory if addr not in memory]
    wrong = [addr for addr in expected_memory if addr in memory and memory[addr] != expected_memory[addr]]
    extra = [addr for addr in memory if addr not in expected_memory]
    if missing or wrong or extra:
        errors.append(f"memory: {len(missing)} missing, {len(wrong)} wrong, {len(extra)} unexpected "
                      f"beats, first {(missing + wrong + extra)[0]:x}")
    print(f"check: {len(expected_memory)} memory beats compared")

    for message in errors[:20]:
        print(f"check: {message}")
    if errors:
        print(f"check: FAILED with {len(errors)} errors")
        return 1
    print("check: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
