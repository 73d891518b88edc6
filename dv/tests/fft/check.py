#!/usr/bin/env python3
"""Check FFT output frames against numpy.fft of the stimulus."""

import sys
from pathlib import Path

import numpy as np

SIZES = [256, 512, 768, 1024, 1536, 2048, 3072, 4096]
BUDGET_DBC = -70.0
# Frames at the channelizer's own level, checked against the channel accuracy limit
LEVEL_BUDGET_DBC = -60.0
FULL_SCALE = 1 << 17
LANES = 4
LOST_BEFORE_RESET = 4
KINDS = ["noise", "tone", "dc", "cw", "noise_alt", "edge", "level"]


def read_stimulus(path):
    lines = path.read_text().split("\n")
    count = int(lines[0])
    frames = []
    row = 1
    for _ in range(count):
        mode, scale, gap, reset, frame, epoch, flags_on_eof, flags, kind = (int(value) for value in lines[row].split())
        size = SIZES[mode]
        data = np.array([[int(value) for value in line.split()] for line in lines[row + 1:row + 1 + size]])
        row += 1 + size
        frames.append({
            "mode": mode, "size": size, "scale": scale, "reset": reset, "frame": frame, "epoch": epoch,
            "kind": KINDS[kind],
            "flags": flags, "x": data[:, 0] + 1j * data[:, 1], "y": data[:, 2] + 1j * data[:, 3],
        })
    return frames


def total_shift(size, scale):
    radix3 = size % 3 == 0
    log2n = (size // 3 if radix3 else size).bit_length() - 1
    shift = (scale & 3) if radix3 else 0
    for stage in range(12 - log2n, 12):
        shift += (scale >> (2 + stage)) & 1
    return shift


def read_output(path):
    frames = []
    current = None
    problems = []
    reset_cycle = None
    for line in path.read_text().split("\n"):
        if not line.strip():
            continue
        if line.startswith("R"):
            # A reset drops the frame being output
            current = None
            reset_cycle = int(line.split()[1])
            continue
        values = [int(value) for value in line.split()]
        cycle, sof, eof, frame, epoch, mode, flags = values[:7]
        lanes = values[7:]
        x = [lanes[2 * lane] + 1j * lanes[2 * lane + 1] for lane in range(LANES)]
        y = [lanes[8 + 2 * lane] + 1j * lanes[8 + 2 * lane + 1] for lane in range(LANES)]
        if sof:
            if current is not None:
                problems.append(f"frame {current['frame']} cut by a new start at clock {cycle}")
            current = {"frame": frame, "epoch": epoch, "mode": mode, "flags": flags, "cycles": [], "x": [], "y": []}
        if current is None and reset_cycle is not None and cycle <= reset_cycle + 1:
            continue
        if current is None:
            problems.append(f"beat without a frame start at clock {cycle}")
            continue
        if (frame, epoch, mode) != (current["frame"], current["epoch"], current["mode"]):
            problems.append(f"frame {current['frame']} changes its tags at clock {cycle}")
        current["cycles"].append(cycle)
        current["x"] += x
        current["y"] += y
        if eof:
            current["flags"] = flags
            frames.append(current)
            current = None
    if current is not None:
        problems.append(f"frame {current['frame']} has no end")
    return frames, problems


def main():
    outdir = Path(sys.argv[1])
    stimulus = read_stimulus(outdir / "stim.txt")
    output, problems = read_output(outdir / "out.txt")
    sat_lines = [line for line in (outdir / "sat.txt").read_text().split("\n") if line.strip()]
    sat_union = 0
    for line in sat_lines:
        sat_union |= int(line.split()[1])
    print(f"check: {len(stimulus)} frames in, {len(output)} out, {len(sat_lines)} saturation pulses")

    by_number = {frame["frame"]: frame for frame in stimulus}
    may_be_lost = set()
    for index, frame in enumerate(stimulus):
        if frame["reset"]:
            may_be_lost |= {item["frame"] for item in stimulus[max(0, index - LOST_BEFORE_RESET):index]}
    seen = set()
    results = {}
    for frame in output:
        number = frame["frame"]
        if number not in by_number:
            problems.append(f"unknown frame {number}")
            continue
        if number in seen:
            problems.append(f"frame {number} twice")
        seen.add(number)
        reference = by_number[number]
        size = reference["size"]
        if frame["epoch"] != reference["epoch"] or frame["mode"] != reference["mode"]:
            problems.append(f"frame {number} tags differ")
        if len(frame["cycles"]) != size // LANES:
            problems.append(f"frame {number} has {len(frame['cycles'])} beats, expected {size // LANES}")
            continue
        if frame["cycles"][-1] - frame["cycles"][0] != size // LANES - 1:
            problems.append(f"frame {number} is not contiguous")
        shift = total_shift(size, reference["scale"])
        kind_sat = reference["kind"] in ("dc", "cw", "edge")
        expected_flags = reference["flags"] | int(kind_sat)
        if frame["flags"] != expected_flags:
            problems.append(f"frame {number} ({size}) flags {frame['flags']:#x}, expected {expected_flags:#x}")
        error_power = 0.0
        signal_power = 0.0
        for pol in ("x", "y"):
            got = np.array(frame[pol])
            want = np.fft.fft(reference[pol]) / 2.0**shift
            if kind_sat:
                peak = int(np.argmax(np.abs(want)))
                component = want[peak].real if abs(want[peak].real) >= abs(want[peak].imag) else want[peak].imag
                got_component = got[peak].real if abs(want[peak].real) >= abs(want[peak].imag) else got[peak].imag
                if np.sign(got_component) != np.sign(component) or abs(got_component) < FULL_SCALE / 2:
                    problems.append(f"frame {number} ({size}) pol {pol} peak {got[peak]} does not clamp toward {want[peak]:.0f}")
                if np.all(reference[pol] == reference[pol][0]):
                    rail = FULL_SCALE - 1 if reference[pol][0].real > 0 else -FULL_SCALE
                    clamped = np.zeros(size, complex)
                    clamped[0] = rail
                    if not np.array_equal(got, clamped):
                        problems.append(f"frame {number} ({size}) pol {pol} constant input does not give a clamped bin 0")
                continue
            error_power += float(np.sum(np.abs(got - want) ** 2))
            signal_power += float(np.sum(np.abs(want) ** 2))
        if kind_sat:
            continue
        level = 10 * np.log10(max(error_power, 1e-30) / signal_power)
        key = (size, reference["kind"])
        results.setdefault(key, []).append(level)
        budget = LEVEL_BUDGET_DBC if reference["kind"] == "level" else BUDGET_DBC
        if level > budget:
            problems.append(f"frame {number} ({size}) error {level:.1f} dBc above {budget} dBc")

    for frame in stimulus:
        if frame["frame"] not in seen and frame["frame"] not in may_be_lost:
            problems.append(f"frame {frame['frame']} ({frame['size']}) missing")
    # Constant full-scale frames saturate every active stage
    expected_sat = 0
    for item in stimulus:
        if item["kind"] == "dc":
            radix3 = item["size"] % 3 == 0
            log2n = (item["size"] // 3 if radix3 else item["size"]).bit_length() - 1
            expected_sat |= int(radix3) | sum(1 << (1 + stage) for stage in range(12 - log2n, 12))
    if sat_union & expected_sat != expected_sat:
        problems.append(f"saturation pulses {sat_union:#06x} miss stages of {expected_sat:#06x}")

    print("check: worst error per size, dBc")
    for size in SIZES:
        row = "  ".join(f"{kind} {max(results[(size, kind)]):7.1f}" for kind in ("noise", "noise_alt", "tone", "level")
                        if (size, kind) in results)
        print(f"check: {size:5d}  {row}")
    print(f"check: saturation stages seen {sat_union:#06x}")
    for problem in problems[:40]:
        print(f"check: FAIL {problem}")
    if problems:
        print(f"check: {len(problems)} problems")
        sys.exit(1)
    print("check: all frames match")


if __name__ == "__main__":
    main()
