#!/usr/bin/env python3
"""Check the filter lane stream against a NumPy model: python3 check.py OUTDIR SEED."""

import os
import sys

import numpy as np

CODE_CHANNELS = {0: 256, 1: 512, 2: 768, 3: 1024, 4: 1536, 5: 2048, 6: 3072, 7: 4096}
RESET_CHANNELS = 256
TAPS = 12
WINDOW_HOPS = 16
INVALID_FRAMES = 12
MIN_NEW_HOP = 3
OUT_MAX = (1 << 17) - 1
OUT_MIN = -(1 << 17)
COUNT_MASK = (1 << 64) - 1
# Clocks of uncertainty between a stimulus clock and the filter's view of it
TIMING_SLACK = 12


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def unpack_beat(value):
    """Three complex samples of a beat, earliest first, as (I, Q) pairs."""
    samples = []
    for k in range(3):
        word = (value >> (16 * k)) & 0xFFFF
        samples.append((signed(word, 8), signed(word >> 8, 8)))
    return samples


class Segment:
    """One mode's sample stream, as the ingest fills its rows."""

    def __init__(self, channels, shift, coef, reset):
        self.channels = channels
        self.hop = 3 * channels // 4
        self.row_beats = channels // 4
        self.shift = shift
        self.coef = coef
        self.reset = reset
        self.x = []
        self.y = []
        self.beat_clock = []
        self.gaps = []
        self.closed_row = None
        self.switch_clock = None

    @property
    def beats(self):
        return len(self.beat_clock)


def read_stimulus(path):
    with open(path) as stim:
        header = stim.readline().split()
        lines = [line.split() for line in stim if line.strip()]
    return int(header[0]), int(header[1]), int(header[2]), lines


def model_ingest(lines):
    """Run the ingest rules over the stimulus and split it into mode streams."""
    banks = [dict(), dict()]
    bank_mode = [None, None]
    active_bank = 0
    segments = [Segment(RESET_CHANNELS, 0, None, True)]
    gap_events = []
    onepol_events = 0
    started = False
    broken = False
    expect = 0
    pending = None
    for clock, fields in enumerate(lines):
        flags = int(fields[0], 16)
        x_valid, y_valid = flags & 1, (flags >> 1) & 1
        seg = segments[-1]

        # Coefficient writes land in the shadow bank
        if flags & 8:
            shadow = 1 - active_bank
            mode = int(fields[7], 16)
            if bank_mode[shadow] != mode:
                banks[shadow] = dict()
                bank_mode[shadow] = mode
            banks[shadow][int(fields[5], 16)] = signed(int(fields[6], 16), 18)

        # A commit switches at once if the mode has no sample yet
        if flags & 4:
            cfg = int(fields[8], 16)
            pending = dict(channels=CODE_CHANNELS[(cfg >> 25) & 7], shift=(cfg >> 7) & 15,
                           swap=(cfg >> 2) & 1, clock=clock)
            if seg.beats == 0:
                active_bank ^= pending["swap"]
                seg = start_segment(segments, pending, banks, bank_mode, active_bank, clock)
                pending = None

        if x_valid and y_valid:
            x_count = int(fields[3], 16)
            y_count = int(fields[4], 16)
            gap = started and (broken or x_count != expect or y_count != expect)
            if gap:
                gap_events.append((expect, x_count))
                seg.gaps.append(3 * seg.beats)
            started = True
            broken = False
            expect = (x_count + 3) & COUNT_MASK
            for value, samples in ((int(fields[1], 16), seg.x), (int(fields[2], 16), seg.y)):
                samples.extend(unpack_beat(value))
            seg.beat_clock.append(clock)
            if pending is not None and seg.beats % seg.row_beats == 0:
                seg.closed_row = seg.beats // seg.row_beats - 1
                active_bank ^= pending["swap"]
                start_segment(segments, pending, banks, bank_mode, active_bank, clock)
                pending = None
        elif x_valid or y_valid:
            onepol_events += 1
            broken = True
    return segments, gap_events, onepol_events


def start_segment(segments, pending, banks, bank_mode, active_bank, clock):
    channels = pending["channels"]
    code = {v: k for k, v in CODE_CHANNELS.items()}[channels]
    coef = None
    if bank_mode[active_bank] == code and len(banks[active_bank]) == 6 * channels:
        half = np.array([banks[active_bank][n] for n in range(6 * channels)], dtype=np.int64)
        coef = np.concatenate([half, half[::-1]])
    seg = Segment(channels, pending["shift"], coef, False)
    seg.switch_clock = clock
    segments.append(seg)
    return seg


def frame_output(seg, m):
    """Lane values of mode frame m, in FFT input order, and its saturation count."""
    chans = seg.channels
    start = m * seg.hop
    taps = seg.coef.reshape(TAPS, chans)
    columns = []
    sat_count = 0
    for samples in (seg.x, seg.y):
        window = np.array(samples[start:start + TAPS * chans], dtype=np.int64)
        sat = np.zeros(chans, dtype=bool)
        for part in range(2):
            acc = (taps * window[:, part].reshape(TAPS, chans)).sum(axis=0)
            if seg.shift:
                acc = acc + (1 << (seg.shift - 1))
            acc = acc >> seg.shift
            sat |= (acc > OUT_MAX) | (acc < OUT_MIN)
            columns.append(np.clip(acc, OUT_MIN, OUT_MAX))
        sat_count += int(sat.sum())

    # Circular shift, v[n] = y[(n - s) mod M]
    shift = (m * seg.hop) % chans
    index = (np.arange(chans) - shift) % chans
    lanes = np.stack([column[index] for column in columns], axis=1)
    return lanes.reshape(chans // 4, 4, 4), sat_count, sat_count > 0


def read_lanes(path):
    frames = []
    current = None
    with open(path) as lanes:
        for line in lanes:
            fields = line.split()
            sof, eof = int(fields[1]), int(fields[2])
            if sof:
                current = dict(clock=int(fields[0]), frame=int(fields[3]), epoch=int(fields[4]),
                               mode=int(fields[5]), invalid=int(fields[6]), gap=int(fields[7]),
                               beats=[], sat_count=0, pfb_sat=None, sofs=0)
                frames.append(current)
            if current is None:
                raise ValueError(f"beat before the first frame start: {line}")
            current["sofs"] += sof
            current["beats"].append(fields[11:])
            current["sat_count"] += int(fields[10]) if fields[10].isdigit() else -1
            if eof:
                current["pfb_sat"] = fields[8]
                current["end_clock"] = int(fields[0])
                current["eofs"] = current.get("eofs", 0) + 1
            if int(fields[3]) != current["frame"] or int(fields[6]) != current["invalid"]:
                raise ValueError(f"frame fields change inside a frame: {line}")
    return frames


def read_events(path):
    gaps = []
    onepol = 0
    with open(path) as events:
        for line in events:
            fields = line.split()
            if fields[0] == "gap":
                gaps.append((int(fields[2]), int(fields[3])))
            elif fields[0] == "onepol":
                onepol += 1
    return gaps, onepol


def expected_frames(segments, dut_frames, fft_drain):
    """Mode frame indices of every segment, taking the first new frame from the DUT's count."""
    plan = []
    errors = []
    position = 0
    last_clock = None
    for index, seg in enumerate(segments):
        complete_rows = seg.beats // seg.row_beats
        end_row = seg.closed_row - 1 if seg.closed_row is not None else complete_rows - 1
        if seg.reset:
            first_hop = WINDOW_HOPS - 1
        else:
            # Count the DUT frames of this segment's epoch
            epoch = index
            count = sum(1 for f in dut_frames[position:] if f["epoch"] == epoch)
            first_hop = end_row - count + 1
            hop_end = [seg.beat_clock[(r + 1) * seg.row_beats - 1]
                       for r in range(complete_rows)]
            early = late = None
            for k in range(MIN_NEW_HOP, complete_rows):
                idle = last_clock is None or hop_end[k] - last_clock + TIMING_SLACK >= fft_drain
                if early is None and idle:
                    early = k
                if late is None and (last_clock is None
                                     or hop_end[k] - last_clock - TIMING_SLACK >= fft_drain):
                    late = k
            if early is None or first_hop < early or (late is not None and first_hop > late):
                errors.append(f"segment {index}: first new frame at hop {first_hop}, "
                              f"expected hop {early} to {late}")
        frames = list(range(first_hop - (WINDOW_HOPS - 1), end_row - (WINDOW_HOPS - 1) + 1))
        plan.append((seg, frames))
        position += len(frames)
        if frames and position <= len(dut_frames):
            last_clock = dut_frames[position - 1]["end_clock"]
    return plan, errors


def main():
    outdir = sys.argv[1]
    seed = int(sys.argv[2])
    _, _, fft_drain, lines = read_stimulus(os.path.join(outdir, "stim.txt"))
    print(f"seed {seed}: {len(lines)} stimulus clocks", flush=True)
    segments, model_gaps, model_onepol = model_ingest(lines)
    dut_frames = read_lanes(os.path.join(outdir, "lanes.txt"))
    dut_gaps, dut_onepol = read_events(os.path.join(outdir, "events.txt"))
    errors = []

    # Ingest events
    if dut_gaps != model_gaps:
        errors.append(f"gap events {dut_gaps} differ from the model {model_gaps}")
    if dut_onepol != model_onepol:
        errors.append(f"{dut_onepol} one-polarization events, model {model_onepol}")
    print(f"{len(model_gaps)} gap events, {model_onepol} one-polarization beats", flush=True)

    plan, plan_errors = expected_frames(segments, dut_frames, fft_drain)
    errors.extend(plan_errors)
    total = sum(len(frames) for _, frames in plan)
    if total != len(dut_frames):
        errors.append(f"{len(dut_frames)} frames from the filter, model {total}")

    # Frame by frame
    checked = invalid_seen = gap_seen = 0
    number = 0
    position = 0
    code = {v: k for k, v in CODE_CHANNELS.items()}
    for index, (seg, frames) in enumerate(plan):
        print(f"segment {index}: M = {seg.channels}, frames {frames[:1]} to {frames[-1:]}, "
              f"gaps at samples {seg.gaps}", flush=True)
        for order, m in enumerate(frames):
            if position >= len(dut_frames):
                break
            dut = dut_frames[position]
            position += 1
            name = f"frame {number} (segment {index}, m = {m})"
            invalid = (not seg.reset) and order < INVALID_FRAMES
            gap = any(m * seg.hop < a < m * seg.hop + TAPS * seg.channels for a in seg.gaps)
            expect = dict(frame=number, epoch=index, mode=code[seg.channels], invalid=int(invalid),
                          gap=int(gap), sofs=1, eofs=1)
            for key, value in expect.items():
                if dut.get(key) != value:
                    errors.append(f"{name}: {key} {dut.get(key)}, expected {value}")
            if len(dut["beats"]) != seg.channels // 4:
                errors.append(f"{name}: {len(dut['beats'])} beats, expected {seg.channels // 4}")
                number += 1
                continue
            invalid_seen += invalid
            gap_seen += gap
            if not invalid and m < 0:
                errors.append(f"{name}: valid frame reads samples before the mode's first")
            elif not invalid and seg.coef is not None:
                lanes, sat_count, sat_any = frame_output(seg, m)
                got = np.array([[signed(int(v, 16), 18) for v in beat] for beat in dut["beats"]],
                               dtype=np.int64).reshape(-1, 4, 4)
                want = lanes
                if not np.array_equal(got, want):
                    bad = np.argwhere(got != want)[0]
                    errors.append(f"{name}: beat {bad[0]} lane {bad[1]} value {bad[2]} is "
                                  f"{got[tuple(bad)]}, expected {want[tuple(bad)]}")
                if dut["sat_count"] != sat_count:
                    errors.append(f"{name}: {dut['sat_count']} saturations, expected {sat_count}")
                if dut["pfb_sat"] != str(int(sat_any)):
                    errors.append(f"{name}: pfb_sat flag {dut['pfb_sat']}, expected {int(sat_any)}")
                checked += 1
            number += 1
    print(f"{checked} frames compared bit exact, {invalid_seen} invalid, {gap_seen} gap-flagged",
          flush=True)
    if checked == 0:
        errors.append("no frame was compared")

    for text in errors[:20]:
        print("ERROR:", text)
    if errors:
        print(f"CHECK FAILED with {len(errors)} errors")
        sys.exit(1)
    print("CHECK PASSED")


if __name__ == "__main__":
    main()
