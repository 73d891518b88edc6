#!/usr/bin/env python3
"""Check the requantizer outputs against a NumPy model of the formula."""

import json
import sys
from pathlib import Path

import numpy as np

CHANNELS = 4096
LANES = 4
PIPE_CLOCKS = 10


def to_signed(values, bits):
    values = np.asarray(values, dtype=np.int64)
    return np.where(values >= 1 << (bits - 1), values - (1 << bits), values)


def requantize(samples, gains, shift):
    """sat8(round(x g / 2^(8 + shift))) per part, and the clamped complex samples."""
    total = 8 + shift
    scaled = (samples * gains + (1 << (total - 1))) >> total
    clamped = (scaled > 127) | (scaled < -128)
    return np.clip(scaled, -128, 127), clamped


def model(stim_path):
    """Replay the stimulus clock by clock, return expected beats per frame."""
    banks = np.full((2, CHANNELS), -1, dtype=np.int64)
    frames = {}
    cut = set()
    frame_bank = 0
    frame_shift = 0
    index = 0
    current = None
    eof_clock = {}
    reset_clocks = []
    for clock, line in enumerate(stim_path.read_text().split("\n")):
        if not line:
            continue
        fields = line.split()
        rst_n, valid, sof, eof = (int(v, 16) for v in fields[0:4])
        frame, epoch, mode, flags = (int(v, 16) for v in fields[4:8])
        shift, bank, wr_valid, wr_addr, wr_data = (int(v, 16) for v in fields[8:13])
        if not rst_n:
            reset_clocks.append(clock)
            if current is not None:
                cut.add(current)
            current = None
            continue
        if valid:
            if sof:
                frame_bank = bank
                frame_shift = shift
                index = 0
                current = frame
                frames[frame] = {"beats": [], "flags": flags, "sat": False}
            values = to_signed([int(v, 16) for v in fields[14:30]], 18)
            channels = [LANES * index + lane for lane in range(LANES)]
            gains = banks[frame_bank, channels]
            if (gains < 0).any():
                raise ValueError(f"frame {frame} reads a gain that was never loaded")
            x_part = values[0:8].reshape(LANES, 2)
            y_part = values[8:16].reshape(LANES, 2)
            x_out, x_clamp = requantize(x_part, gains[:, None], frame_shift)
            y_out, y_clamp = requantize(y_part, gains[:, None], frame_shift)
            clamped = int(x_clamp.any(axis=1).sum() + y_clamp.any(axis=1).sum())
            data = 0
            for lane in range(LANES):
                word = ((int(y_out[lane, 1]) & 0xFF) << 24) | ((int(y_out[lane, 0]) & 0xFF) << 16) \
                    | ((int(x_out[lane, 1]) & 0xFF) << 8) | (int(x_out[lane, 0]) & 0xFF)
                data |= word << (32 * lane)
            record = frames[frame]
            record["sat"] = record["sat"] or clamped > 0
            record["beats"].append({"data": data, "sof": sof, "eof": eof, "clamped": clamped})
            index += 1
            if eof:
                eof_clock[frame] = clock
                current = None
        # Writes land after the reads of the same clock
        if wr_valid:
            banks[1 - bank, wr_addr] = wr_data
    for number, clock in eof_clock.items():
        if any(clock < reset <= clock + PIPE_CLOCKS for reset in reset_clocks):
            cut.add(number)
    return frames, cut


def read_stream(path, parse):
    """Split a recorded stream into reset segments of frames."""
    segments = [[]]
    for line in path.read_text().split("\n"):
        if not line:
            continue
        if line == "RESET":
            segments.append([])
            continue
        beat = parse(line.split())
        if beat["sof"] or not segments[-1]:
            segments[-1].append([])
        segments[-1][-1].append(beat)
    return segments


def main():
    outdir = Path(sys.argv[1])
    errors = []
    frames, cut = model(outdir / "stim.txt")
    phases = json.loads((outdir / "phases.json").read_text())
    print(f"check: model has {len(frames)} frames, {len(cut)} cut by reset")

    def parse_req(fields):
        return {"data": int(fields[0], 16), "sof": int(fields[1]), "eof": int(fields[2]),
                "frame": int(fields[3], 16), "flags": int(fields[4], 16),
                "req_sat": int(fields[5])}

    def parse_chan(fields):
        tuser = int(fields[2], 16)
        return {"data": int(fields[0], 16), "last": int(fields[1]), "tuser": tuser,
                "sof": (tuser >> 8) & 1, "frame_tag": tuser & 0xFF}

    # Requantized stream, every frame
    req_segments = read_stream(outdir / "req.txt", parse_req)
    req_seen = set()
    req_before_reset = set()
    sat_expected = 0
    for segment_index, segment in enumerate(req_segments):
        for position, beats in enumerate(segment):
            number = beats[0]["frame"]
            last_in_segment = position == len(segment) - 1 and segment_index < len(req_segments) - 1
            if number not in frames:
                errors.append(f"req: unknown frame {number}")
                continue
            expected = frames[number]["beats"]
            if len(beats) != len(expected) and not (last_in_segment and number in cut):
                errors.append(f"req: frame {number} has {len(beats)} beats, expected {len(expected)}")
            for index, (got, want) in enumerate(zip(beats, expected)):
                sat_expected += want["clamped"]
                if got["frame"] != number:
                    errors.append(f"req: frame {number} beat {index} carries frame {got['frame']}")
                if got["data"] != want["data"]:
                    errors.append(f"req: frame {number} beat {index} data {got['data']:032x}, "
                                  f"expected {want['data']:032x}")
                if (got["sof"], got["eof"]) != (want["sof"], want["eof"]):
                    errors.append(f"req: frame {number} beat {index} sof/eof wrong")
                if want["eof"] and got["req_sat"] != int(frames[number]["sat"]):
                    errors.append(f"req: frame {number} req_sat {got['req_sat']}")
            if len(beats) == len(expected):
                req_seen.add(number)
                if segment_index < len(req_segments) - 1:
                    req_before_reset.add(number)
    missing = set(frames) - req_seen - cut
    if missing:
        errors.append(f"req: frames never delivered {sorted(missing)[:10]}")

    # Channel stream, admitted frames only
    chan_segments = read_stream(outdir / "chan.txt", parse_chan)
    chan_seen = set()
    chan_before_reset = set()
    order = []
    for segment_index, segment in enumerate(chan_segments):
        for position, beats in enumerate(segment):
            last_in_segment = position == len(segment) - 1 and segment_index < len(chan_segments) - 1
            if not beats[0]["sof"]:
                errors.append("chan: frame does not start with sof")
                continue
            candidates = [n for n in frames if (n & 0xFF) == beats[0]["frame_tag"]
                          and n not in chan_seen and (not order or n > order[-1])]
            if not candidates:
                errors.append(f"chan: no frame matches tag {beats[0]['frame_tag']}")
                continue
            number = min(candidates)
            order.append(number)
            record = frames[number]
            expected = record["beats"]
            if len(beats) != len(expected) and not last_in_segment:
                errors.append(f"chan: frame {number} has {len(beats)} beats, expected {len(expected)}")
            for index, (got, want) in enumerate(zip(beats, expected)):
                flags = record["flags"]
                tuser = number & 0xFF
                if want["sof"]:
                    tuser |= 1 << 8
                if want["eof"]:
                    tuser |= ((flags >> 3) & 1) << 9
                    tuser |= ((flags >> 2) & 1) << 10
                    tuser |= ((flags >> 1) & 1) << 11
                    tuser |= (flags & 1) << 12
                    tuser |= int(record["sat"]) << 13
                if got["data"] != want["data"]:
                    errors.append(f"chan: frame {number} beat {index} tdata {got['data']:032x}, "
                                  f"expected {want['data']:032x}")
                if got["last"] != want["eof"]:
                    errors.append(f"chan: frame {number} beat {index} tlast {got['last']}")
                if got["tuser"] != tuser:
                    errors.append(f"chan: frame {number} beat {index} tuser {got['tuser']:04x}, "
                                  f"expected {tuser:04x}")
            if len(beats) == len(expected):
                chan_seen.add(number)
                if segment_index < len(chan_segments) - 1:
                    chan_before_reset.add(number)

    # Whole-frame drops
    drops = [int(v, 16) for v in (outdir / "drops.txt").read_text().split()]
    for number in drops:
        if number in chan_seen:
            errors.append(f"drop: frame {number} counted as dropped but delivered")
    lost = req_seen - chan_seen - set(drops) - cut
    lost_to_reset = {n for n in lost if n in req_before_reset}
    if lost - lost_to_reset:
        errors.append(f"drop: frames missing from the stream without a drop "
                      f"{sorted(lost - lost_to_reset)[:10]}")
    dropped_b = set(drops) & set(phases["b"])
    if dropped_b:
        errors.append(f"drop: M = 4096 with single-clock stalls dropped {sorted(dropped_b)}")
    dropped_c = set(drops) & set(phases["c"])
    if not dropped_c:
        errors.append("drop: the long stall dropped no frame")
    print(f"check: {len(req_seen)} frames requantized, {len(chan_seen)} streamed, "
          f"{len(drops)} dropped ({len(dropped_c)} in the long stall), "
          f"{len(lost_to_reset)} lost to reset")

    # Saturation count
    summary = dict(line.split() for line in (outdir / "summary.txt").read_text().splitlines())
    if int(summary["sat"]) != sat_expected:
        errors.append(f"sat: counted {summary['sat']}, expected {sat_expected}")
    print(f"check: {sat_expected} saturated complex samples")

    for message in errors[:20]:
        print(f"check: {message}")
    if errors:
        print(f"check: FAILED with {len(errors)} errors")
        return 1
    print("check: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
