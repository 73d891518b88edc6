#!/usr/bin/env python3
"""Compare the Stokes output unit's stream and counts with the model.

Usage: check.py OUTDIR SEED. Reads stim.txt and cases.txt (formats in
gen.py), and out.txt and summary.txt from the testbench. out.txt has one
line per event, in clock order:

    B CLOCK TID TLAST TUSER TDATA   beat accepted (TUSER 12, TDATA 128 hex digits)
    S CLOCK INST COUNT              saturated values counted in that clock
    T CLOCK INST                    truncated packet counted
    D CLOCK INST                    sample dropped whole
    R CLOCK                         reset asserted from this clock on

Fields appended to these lines, and a READY field appended to a case line,
are read as gen.py describes and otherwise ignored. The model (cor_model.stokes_stream) plays the same stimulus and tready
pattern, and every accepted beat and every count must equal its own, clock
included, with the pipeline latencies of stokes_stream.Latency. The stream's
rules are checked from the stimulus alone as well:

* a packet opens with a first beat and ends with one tlast, and an instance
  never has two packets open;
* tuser bit 47 is 0, the sample number and stream count are 0 on beats that
  are not first, and the flags are 0 on beats that are not last;
* each instance's packets follow its samples in order, with their sample
  numbers, stream counts and frame flags;
* a packet has C/8 beats unless truncated, a truncated packet is shorter, and
  a cut sample's packet is truncated and ends with a zero beat;
* every sample with a formed beat is sent or counts one drop, and every
  truncated packet counts one truncation;
* tagged cases carry their channels in order and saturate nothing;
* cases with tready high and the load at one beat per clock lose nothing;
* cases with tready high and the rate rule met send every sample with a
  formed beat, and a cut sample as its formed beats and a closing beat;
* the model has sent every beat by the end of the drain.
"""

import sys
from collections import Counter, defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from cor_model import stokes_stream as ss  # noqa: E402

SHOWN = 30
FLAG_MASK = 0x3F << ss.INVALID_BIT
HEAD_MASK = (1 << ss.FIRST_BIT) - 1


class Sample:
    def __init__(self, inst, clock, segment, number, stream):
        self.inst = inst
        self.clock = clock
        self.segment = segment
        self.number = number
        self.stream = stream
        self.channels = 0
        self.flags = 0
        self.cut = False
        self.done = False
        self.packet = None


def read_samples(stimulus):
    """Each instance's samples as presented, and the clocks at which resets begin."""
    samples = [[] for _ in range(ss.NUM_INST)]
    open_samples = [None] * ss.NUM_INST
    resets = []
    for clock in range(stimulus.clocks):
        if not stimulus.rst_n[clock]:
            if clock > 0 and stimulus.rst_n[clock - 1]:
                resets.append(clock)
            open_samples = [None] * ss.NUM_INST
            continue
        for inst in range(ss.NUM_INST):
            side = stimulus.side[clock, inst]
            if side[ss.FIRST] and side[ss.COUNT]:
                open_samples[inst] = Sample(inst, clock, len(resets), int(side[ss.SAMPLE]), int(side[ss.STREAM]))
                samples[inst].append(open_samples[inst])
            sample = open_samples[inst]
            if sample is None:
                continue
            sample.channels += int(side[ss.COUNT])
            if side[ss.LAST] or side[ss.CUT]:
                sample.flags = int(side[ss.FLAGS])
                sample.cut = bool(side[ss.CUT])
                sample.done = True
                open_samples[inst] = None
    return samples, resets


def read_output(path):
    beats, events = [], []
    for number, line in enumerate(path.read_text().split("\n"), 1):
        words = line.split()
        if not words:
            continue
        try:
            if words[0] == "B" and len(words) >= 6:
                beats.append((int(words[1]), int(words[2]), int(words[3]), int(words[4], 16), int(words[5], 16)))
            elif words[0] == "S" and len(words) >= 4:
                events.append(("S", int(words[1]), int(words[2]), int(words[3])))
            elif words[0] in ("T", "D") and len(words) >= 3:
                events.append((words[0], int(words[1]), int(words[2])))
            elif words[0] == "R" and len(words) >= 2:
                events.append(("R", int(words[1])))
            else:
                raise ValueError
        except ValueError:
            raise ValueError(f"out.txt:{number}: unparsed line: {line}") from None
    return beats, events


def read_cases(path):
    cases = []
    for line in path.read_text().split("\n"):
        words = line.split()
        if words:
            if len(words) < 6 or words[0] != "case":
                raise ValueError(f"cases.txt: unparsed line: {line}")
            ready = words[6] == "1" if len(words) > 6 else words[4] == "1"
            cases.append((words[1], int(words[2]), int(words[3]), words[4] == "1", words[5] == "1", ready))
    return cases


def tag_word(inst, sample, chan):
    return (sample.stream << 48) | (((-1 - chan) & 0xFFFF) << 32) | \
        ((((sample.number % 8192) << 2) | inst) << 16) | chan


def describe_beat(beat):
    clock, tid, last, user, _ = beat
    return (f"clock {clock} tid {tid} tlast {last} first {(user >> ss.FIRST_BIT) & 1} sample {user & 0xFFFFFFFF} "
            f"stream {(user >> 32) & 0xFF} flags {(user >> ss.INVALID_BIT) & 0x3F:02x}")


def beat_difference(want, got):
    """Name the fields in which two beats differ."""
    parts = []
    names = ("clock", "tid", "tlast", "tuser")
    for name, a, b in zip(names, want[:4], got[:4]):
        if a != b:
            parts.append(f"{name} {a:x} != {b:x}" if name == "tuser" else f"{name} {a} != {b}")
    for slot in range(ss.BEAT_CHANNELS):
        a = (want[4] >> (64 * slot)) & ((1 << 64) - 1)
        b = (got[4] >> (64 * slot)) & ((1 << 64) - 1)
        if a != b:
            values = [f"{name} {(a >> (16 * k)) & 0xFFFF:04x}/{(b >> (16 * k)) & 0xFFFF:04x}"
                      for k, name in enumerate("IQUV") if (a >> (16 * k)) & 0xFFFF != (b >> (16 * k)) & 0xFFFF]
            parts.append(f"slot {slot} " + " ".join(values))
    return "; ".join(parts)


class Checker:
    def __init__(self):
        self.errors = 0

    def error(self, text):
        if self.errors < SHOWN:
            print(f"check: {text}", flush=True)
        self.errors += 1


def compare_model(check, stimulus, beats, events, clocks):
    """Every beat and count against the model's, in order and by clock."""
    result = ss.run(stimulus, drain=clocks - stimulus.clocks)
    print(f"check: model sends {len(result.beats)} beats, the unit {len(beats)}", flush=True)
    mismatched_beats = 0
    for index, (want, got) in enumerate(zip(result.beats, beats)):
        if want != got:
            if mismatched_beats < 12:
                print(f"check: beat {index}: model {describe_beat(want)}", flush=True)
                print(f"check:          unit  {describe_beat(got)}: {beat_difference(want, got)}", flush=True)
            mismatched_beats += 1
            check.errors += 1
    if len(result.beats) != len(beats):
        check.error(f"the model sends {len(result.beats)} beats, the unit {len(beats)}")
        mismatched_beats += abs(len(result.beats) - len(beats))
    if result.left:
        check.error(f"the model still holds {result.left} beats after the drain")

    # Counts, as multisets of (kind, clock, instance, count)
    want_events = Counter(result.events)
    got_events = Counter(events)
    missing = sorted((want_events - got_events).elements(), key=lambda event: event[1])
    extra = sorted((got_events - want_events).elements(), key=lambda event: event[1])
    for event in missing[:8]:
        check.error(f"model counts {event}, the unit does not")
    for event in extra[:8]:
        check.error(f"unit counts {event}, the model does not")
    if len(missing) > 8 or len(extra) > 8:
        check.error(f"{len(missing)} counts missing and {len(extra)} extra in all")
    return result, mismatched_beats, len(missing) + len(extra)


def check_protocol(check, stimulus, beats, events, cases):
    samples, resets = read_samples(stimulus)
    out_resets = [event[1] for event in events if event[0] == "R"]
    if out_resets != resets:
        check.error(f"resets seen at {out_resets}, the stimulus has them at {resets}")

    def segment_of(clock):
        return sum(1 for reset in resets if clock >= reset)

    # Split the beats into packets per instance
    packets = []
    open_packets = {}
    segment = 0
    for clock, tid, last, user, data in beats:
        if segment_of(clock) != segment:
            open_packets = {}
            segment = segment_of(clock)
        first = (user >> ss.FIRST_BIT) & 1
        if user >> 47:
            check.error(f"clock {clock}: tuser bit 47 set")
        if not first and user & HEAD_MASK:
            check.error(f"clock {clock}: sample number or stream count on a beat that is not first")
        if not last and user & FLAG_MASK:
            check.error(f"clock {clock}: flags on a beat that is not last")
        if first:
            if tid in open_packets:
                check.error(f"clock {clock}: instance {tid} opens a packet inside another")
            open_packets[tid] = {"tid": tid, "clock": clock, "number": user & 0xFFFFFFFF,
                                 "stream": (user >> 32) & 0xFF, "data": [], "segment": segment}
        elif tid not in open_packets:
            check.error(f"clock {clock}: beat of instance {tid} outside a packet")
            continue
        packet = open_packets[tid]
        packet["data"].append(data)
        if last:
            packet["user"] = user
            packet["end"] = clock
            packets.append(packet)
            del open_packets[tid]
    if open_packets:
        check.error(f"packets left open at the end: instances {sorted(open_packets)}")

    # Match the packets to the samples in order
    position = defaultdict(int)
    for packet in packets:
        inst = packet["tid"]
        todo = samples[inst]
        index = position[inst]
        while index < len(todo) and (todo[index].segment != packet["segment"] or
                                     (todo[index].number, todo[index].stream) != (packet["number"], packet["stream"])):
            index += 1
        if index == len(todo):
            check.error(f"clock {packet['clock']}: instance {inst} packet of stream {packet['stream']} sample "
                        f"{packet['number']} out of order or never presented")
            continue
        position[inst] = index + 1
        sample = todo[index]
        sample.packet = packet
        user = packet["user"]
        length = len(packet["data"])
        truncated = (user >> ss.TRUNCATED_BIT) & 1
        if user & (0xF << ss.INVALID_BIT) != ss.flag_bits(sample.flags):
            check.error(f"clock {packet['end']}: instance {inst} sample {sample.number} frame flags "
                        f"{(user >> ss.INVALID_BIT) & 0xF:x} for the sample's {sample.flags:x}")
        beats_in_sample = sample.channels // ss.BEAT_CHANNELS
        if not truncated:
            if sample.cut or length != beats_in_sample:
                check.error(f"clock {packet['end']}: instance {inst} sample {sample.number}: whole packet of "
                            f"{length} beats for {sample.channels} channels{', cut' if sample.cut else ''}")
        elif sample.cut:
            if length > beats_in_sample + 1 or packet["data"][-1] != 0:
                check.error(f"clock {packet['end']}: instance {inst} cut sample {sample.number}: {length} beats "
                            f"after {beats_in_sample} formed, or a closing beat that is not zero")
        elif length >= beats_in_sample:
            check.error(f"clock {packet['end']}: instance {inst} truncated packet of {length} beats for "
                        f"{sample.channels} channels")

        # With tready high and the rate rule met, a cut packet keeps every formed beat
        case = case_of(cases, sample.clock)
        if case and case[5] and sample.cut and length != beats_in_sample + 1:
            check.error(f"clock {packet['end']}: instance {inst} cut sample {sample.number} in case {case[0]}: "
                        f"{length} beats for {beats_in_sample} formed and a closing beat")

        # Tagged cases: beats 0 up, then the last beat or a zero closing beat
        if case and case[4]:
            indexes = list(range(length))
            if truncated:
                indexes[-1] = None if sample.cut else beats_in_sample - 1
            for beat_index, data in zip(indexes, packet["data"]):
                if beat_index is None:
                    continue
                for slot in range(ss.BEAT_CHANNELS):
                    chan = beat_index * ss.BEAT_CHANNELS + slot
                    word = (data >> (64 * slot)) & ((1 << 64) - 1)
                    if word != tag_word(inst, sample, chan):
                        check.error(f"clock {packet['end']}: instance {inst} sample {sample.number} channel {chan} "
                                    f"reads {word:016x} for the tag {tag_word(inst, sample, chan):016x}")
                        break
            if (user >> ss.STOKES_SAT_BIT) & 1:
                check.error(f"clock {packet['end']}: Stokes saturation in tagged case {case[0]}")

    # Drops and truncations per case, counted after any reset inside the case
    totals = Counter()
    for index, case in enumerate(cases):
        name, first, last = case[0], case[1], cases[index + 1][1] if index + 1 < len(cases) else 1 << 62
        start = max([first] + [reset for reset in resets if first <= reset < last])
        for kind, clock, *rest in events:
            if first <= clock < last and kind in "TD" and case[3]:
                check.error(f"clock {clock}: {'drop' if kind == 'D' else 'truncation'} of instance {rest[0]} in "
                            f"case {name}, which keeps tready high and the load")
            if first <= clock < last and kind == "S" and case[4]:
                check.error(f"clock {clock}: {rest[1]} saturated values of instance {rest[0]} in tagged case {name}")
        line = Counter()
        for inst in range(ss.NUM_INST):
            drops = sum(1 for e in events if e[0] == "D" and e[2] == inst and start <= e[1] < last)
            truncations = sum(1 for e in events if e[0] == "T" and e[2] == inst and start <= e[1] < last)
            listed = [s for s in samples[inst] if start <= s.clock < last and s.done]
            formed = [s for s in listed if s.channels >= ss.BEAT_CHANNELS]
            sent = [s for s in formed if s.packet is not None]
            for sample in listed:
                if sample.channels < ss.BEAT_CHANNELS and sample.packet is not None:
                    check.error(f"instance {inst} sample {sample.number} was cut before a beat formed but was sent")
            if len(sent) + drops != len(formed):
                check.error(f"case {name} instance {inst}: {len(formed)} samples with a formed beat, {len(sent)} "
                            f"sent and {drops} dropped")
            truncated = sum(1 for s in sent if (s.packet["user"] >> ss.TRUNCATED_BIT) & 1)
            if truncated != truncations:
                check.error(f"case {name} instance {inst}: {truncated} truncated packets, {truncations} counted")
            if case[3] and len(sent) != len(listed):
                check.error(f"case {name} instance {inst}: {len(listed) - len(sent)} samples not sent")
            cut = sum(1 for s in sent if s.cut)
            if case[5] and (drops or len(sent) != len(formed) or truncations != cut):
                check.error(f"case {name} instance {inst}: {len(formed)} samples with a formed beat, {len(sent)} "
                            f"sent, {drops} dropped and {truncations} truncated, {cut} of them cut, with tready "
                            f"high and the rate rule met")
            line.update(samples=len(formed), sent=len(sent), truncated=truncated, dropped=drops)
        totals.update(line)
        print(f"check: case {name}: {line['samples']} samples, {line['sent']} sent, {line['truncated']} truncated, "
              f"{line['dropped']} dropped", flush=True)
    return packets, totals


def case_of(cases, clock):
    for case in cases:
        if case[1] <= clock <= case[2]:
            return case
    return None


def main():
    outdir = Path(sys.argv[1])
    check = Checker()
    stimulus = ss.parse_stimulus((outdir / "stim.txt").read_text())
    beats, events = read_output(outdir / "out.txt")
    cases = read_cases(outdir / "cases.txt")
    if not cases:
        check.error("cases.txt lists no case")
    summary = dict(line.split() for line in (outdir / "summary.txt").read_text().split("\n") if line.strip())
    clocks = int(summary["clocks"])
    if int(summary["beats"]) != len(beats):
        check.error(f"summary gives {summary['beats']} beats, out.txt holds {len(beats)}")
    print(f"check: {stimulus.clocks} stimulus clocks, {clocks} played, {len(beats)} beats, {len(events)} counts",
          flush=True)

    packets, totals = check_protocol(check, stimulus, beats, events, cases)
    result, beat_mismatches, count_mismatches = compare_model(check, stimulus, beats, events, clocks)
    saturated = sum(event[3] for event in events if event[0] == "S")
    print(f"check: {len(beats)} beats and {len(events)} counts against the model, {beat_mismatches} beats and "
          f"{count_mismatches} counts differ; {len(packets)} packets, {totals['truncated']} truncated, "
          f"{totals['dropped']} dropped, {saturated} saturated values", flush=True)
    if check.errors:
        print(f"check: {check.errors} errors")
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
