#!/usr/bin/env python3
"""Check the Stokes stream's protocol rules, which need no arithmetic model.

Usage: check.py OUTDIR SEED. It reads stim.txt and cases.txt (gen.py's
docstring gives their formats) and the testbench's out.txt, and checks:

* every packet opens with a first beat and is closed by exactly one tlast,
  and the beats of an instance (tid) never belong to two packets at once;
* tuser bit 47 is zero, the sample number and stream count appear on first
  beats only and the flags on last beats only;
* each instance's packets are a subsequence of its samples in sample order,
  with the sample number and stream count of the sample presented and the
  last beat's frame flags equal to the sample's;
* a packet has C/8 beats unless it is truncated, a truncated packet is shorter
  than C/8 beats, and a cut sample's packet is truncated and ends with a zero
  beat after at most its formed beats;
* in each case, after any reset inside it, every sample with a formed beat
  leaves as a packet or counts one drop, and each truncated packet counts
  one truncation;
* in the tagged cases every data beat carries its channels in order, with
  the instance's tag, and no value saturates;
* in the cases that keep tready high and the rate rule, no packet is
  truncated or dropped, except that a cut sample's packet carries every beat
  formed before the cut and then its closing beat.

The values, the Stokes saturation flag and the saturated-value counts are left
to the comparison with the reference model.
"""

import sys
from collections import defaultdict
from pathlib import Path

NUM_INST = 4
LANES = 4
BEAT_CHANNELS = 8
CASE_GAP = 300


class Sample:
    def __init__(self, inst, stream, number, clock, segment):
        self.inst = inst
        self.stream = stream
        self.number = number
        self.clock = clock
        self.segment = segment
        self.channels = 0
        self.flags = 0
        self.cut = False
        self.done = False
        self.packet = None


def read_stimulus(path):
    """Return the samples of each instance and the clocks at which resets begin."""
    samples = [[] for _ in range(NUM_INST)]
    open_samples = [None] * NUM_INST
    resets = []
    segment = 0
    in_reset = False
    for clock, line in enumerate(path.read_text().split("\n")):
        if not line.strip():
            continue
        fields = [int(field, 16) for field in line.split()]
        rst, position = fields[0], 2
        if not rst:
            if not in_reset:
                resets.append(clock)
                segment += 1
            in_reset = True
            open_samples = [None] * NUM_INST
        else:
            in_reset = False
        for inst in range(NUM_INST):
            count, first, last, cut, number, stream, _, flags = fields[position:position + 8]
            position += 8 + 5 * count
            if not rst:
                continue
            if first:
                sample = Sample(inst, stream, number, clock, segment)
                samples[inst].append(sample)
                open_samples[inst] = sample
            sample = open_samples[inst]
            if sample is None:
                continue
            sample.channels += count
            if last or cut:
                sample.flags = flags
                sample.cut = bool(cut)
                sample.done = True
                open_samples[inst] = None
    return samples, resets


def read_output(path):
    beats, events = [], []
    for line in path.read_text().split("\n"):
        words = line.split()
        if not words:
            continue
        if words[0] == "B":
            beats.append((int(words[1]), int(words[2]), int(words[3]), int(words[4], 16), int(words[5], 16)))
        elif words[0] in "STDR":
            events.append((words[0], *[int(word) for word in words[1:]]))
        else:
            raise ValueError(f"unparsed line in out.txt: {line}")
    return beats, events


def read_cases(path):
    cases = []
    for line in path.read_text().split("\n"):
        words = line.split()
        if words:
            ready = words[6] == "1" if len(words) > 6 else words[4] == "1"
            cases.append((words[1], int(words[2]), int(words[3]), words[4] == "1", words[5] == "1", ready))
    return cases


def segment_of(clock, resets):
    return sum(1 for reset in resets if clock >= reset)


def tag_channel(inst, sample, chan):
    """Expected 64-bit channel word of a tagged sum: {V, U, Q, I}."""
    i = chan
    q = ((sample.number % 8192) << 2) | inst
    u = (-1 - chan) & 0xFFFF
    v = sample.stream
    return (v << 48) | (u << 32) | (q << 16) | i


def main():
    outdir = Path(sys.argv[1])
    samples, resets = read_stimulus(outdir / "stim.txt")
    beats, events = read_output(outdir / "out.txt")
    cases = read_cases(outdir / "cases.txt")
    errors = []

    def error(text):
        if len(errors) < 40:
            print(f"check: {text}")
        errors.append(text)

    out_resets = [event[1] for event in events if event[0] == "R"]
    if out_resets != resets:
        error(f"testbench saw resets at {out_resets}, the stimulus has them at {resets}")
    last_segment = len(resets)
    if not cases:
        error("cases.txt lists no case")
    print(f"check: {len(beats)} beats, {sum(len(s) for s in samples)} samples presented, {len(resets)} resets")

    def case_of(clock):
        for case in cases:
            if case[1] <= clock <= case[2]:
                return case
        return None

    def case_window(clock):
        """The case whose clocks, or the idle clocks after them, hold this clock."""
        for case in cases:
            if case[1] <= clock < case[2] + CASE_GAP:
                return case
        return None

    # Split the beats into packets per instance
    packets = []
    open_packets = {}
    segment = 0
    for clock, tid, tlast, tuser, tdata in beats:
        beat_segment = segment_of(clock, out_resets)
        if beat_segment != segment:
            open_packets = {}
            segment = beat_segment
        first = (tuser >> 40) & 1
        if (tuser >> 47) & 1:
            error(f"clock {clock}: tuser bit 47 set")
        if not first and tuser & ((1 << 40) - 1):
            error(f"clock {clock}: sample number or stream count on a beat that is not first")
        if not tlast and (tuser >> 41) & 0x3F:
            error(f"clock {clock}: flags on a beat that is not last")
        if first:
            if tid in open_packets:
                error(f"clock {clock}: instance {tid} opens a packet while one is open")
            open_packets[tid] = {"tid": tid, "clock": clock, "stream": (tuser >> 32) & 0xFF,
                                 "number": tuser & 0xFFFFFFFF, "data": [], "segment": segment}
        elif tid not in open_packets:
            error(f"clock {clock}: beat of instance {tid} outside a packet")
            continue
        packet = open_packets[tid]
        packet["data"].append(tdata)
        if tlast:
            packet["user"] = tuser
            packet["end"] = clock
            packets.append(packet)
            del open_packets[tid]
    if open_packets and segment == last_segment:
        error(f"packets left open at the end: instances {sorted(open_packets)}")

    # Match packets to the samples presented, in order
    position = defaultdict(int)
    for packet in packets:
        inst = packet["tid"]
        todo = samples[inst]
        index = position[(inst, packet["segment"])] if (inst, packet["segment"]) in position else 0
        while index < len(todo) and (todo[index].segment != packet["segment"] or
                                     (todo[index].stream, todo[index].number) !=
                                     (packet["stream"], packet["number"])):
            index += 1
        if index == len(todo):
            error(f"clock {packet['clock']}: instance {inst} packet of stream {packet['stream']} sample "
                  f"{packet['number']} out of order or never presented")
            continue
        position[(inst, packet["segment"])] = index + 1
        sample = todo[index]
        sample.packet = packet
        user = packet["user"]
        length = len(packet["data"])
        truncated = (user >> 46) & 1
        flags = (user >> 41) & 0xF
        expected_flags = ((sample.flags >> 3) & 1) | (((sample.flags >> 2) & 1) << 1) | \
            (((sample.flags >> 1) & 1) << 2) | ((sample.flags & 1) << 3)
        if flags != expected_flags:
            error(f"clock {packet['end']}: instance {inst} sample {sample.number} flags {flags:x}, "
                  f"sample has {expected_flags:x}")
        formed = sample.channels // BEAT_CHANNELS
        if not truncated:
            if sample.cut or length != formed:
                error(f"clock {packet['end']}: instance {inst} sample {sample.number} untruncated packet of "
                      f"{length} beats for {sample.channels} channels{' cut' if sample.cut else ''}")
        elif sample.cut:
            case = case_of(sample.clock)
            if case and case[5] and length != formed + 1:
                error(f"clock {packet['end']}: instance {inst} cut sample {sample.number} packet of {length} "
                      f"beats after {formed} formed, with tready high")
            if length > formed + 1 or packet["data"][-1] != 0:
                error(f"clock {packet['end']}: instance {inst} cut sample {sample.number} packet of {length} "
                      f"beats after {formed} formed, last beat {'zero' if packet['data'][-1] == 0 else 'not zero'}")
        elif length >= formed:
            error(f"clock {packet['end']}: instance {inst} truncated packet of {length} beats for "
                  f"{sample.channels} channels")

        # Tagged cases carry their channel numbers in order
        case = case_of(sample.clock)
        if case and case[4]:
            indexes = list(range(length))
            if truncated:
                indexes[-1] = None if sample.cut else formed - 1
            for beat_index, data in zip(indexes, packet["data"]):
                if beat_index is None:
                    continue
                for slot in range(BEAT_CHANNELS):
                    chan = beat_index * BEAT_CHANNELS + slot
                    word = (data >> (64 * slot)) & ((1 << 64) - 1)
                    if word != tag_channel(inst, sample, chan):
                        error(f"clock {packet['end']}: instance {inst} sample {sample.number} channel {chan} "
                              f"reads {word:016x}, tag {tag_channel(inst, sample, chan):016x}")
                        break
            if (user >> 45) & 1:
                error(f"clock {packet['end']}: Stokes saturation flag in a tagged case")

    # Count drops and truncations per case, after any reset inside it, and keep
    # the promise of the cases at the rate rule with tready high
    for event in events:
        if event[0] in "TD":
            case = case_window(event[1])
            if case and case[3]:
                error(f"clock {event[1]}: {'drop' if event[0] == 'D' else 'truncation'} of instance "
                      f"{event[2]} in case {case[0]}, which keeps tready high and the rate rule")
        if event[0] == "S":
            case = case_window(event[1])
            if case and case[4]:
                error(f"clock {event[1]}: {event[3]} saturated values of instance {event[2]} in tagged case "
                      f"{case[0]}")
    for case in cases:
        name, first, last = case[0], case[1], case[2] + CASE_GAP
        start = max([first] + [reset for reset in resets if first <= reset < last])
        totals = [0, 0, 0, 0]
        for inst in range(NUM_INST):
            drops = sum(1 for e in events if e[0] == "D" and e[2] == inst and start <= e[1] < last)
            truncations = sum(1 for e in events if e[0] == "T" and e[2] == inst and start <= e[1] < last)
            listed = [s for s in samples[inst] if start <= s.clock < last and s.done]
            expected = [s for s in listed if s.channels >= BEAT_CHANNELS]
            sent = [s for s in expected if s.packet is not None]
            for sample in listed:
                if sample.channels < BEAT_CHANNELS and sample.packet is not None:
                    error(f"instance {inst} sample {sample.number} was cut before a beat formed but was sent")
            if len(sent) + drops != len(expected):
                error(f"case {name} instance {inst}: {len(expected)} samples with a formed beat, {len(sent)} sent "
                      f"and {drops} dropped")
            truncated = sum(1 for s in sent if (s.packet["user"] >> 46) & 1)
            if truncated != truncations:
                error(f"case {name} instance {inst}: {truncated} truncated packets, {truncations} truncations "
                      f"counted")
            if case[3] and len(sent) != len(listed):
                error(f"case {name} instance {inst}: {len(listed) - len(sent)} samples not sent")
            if case[5] and (drops or len(sent) != len(expected)):
                error(f"case {name} instance {inst}: {len(expected) - len(sent)} samples with a formed beat not "
                      f"sent and {drops} dropped with tready high")
            if case[5] and truncated != sum(1 for s in sent if s.cut):
                error(f"case {name} instance {inst}: {truncated} truncated packets for "
                      f"{sum(1 for s in sent if s.cut)} cut samples with tready high")
            for index, value in enumerate([len(expected), len(sent), truncated, drops]):
                totals[index] += value
        print(f"check: case {name}: {totals[0]} samples, {totals[1]} sent, {totals[2]} truncated, "
              f"{totals[3]} dropped", flush=True)

    if errors:
        print(f"check: {len(errors)} errors")
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
