#!/usr/bin/env python3
"""Check the Stokes values of every beat against the shift's rounding rule.

Usage: check.py OUTDIR SEED. It reads stim.txt (gen.py's docstring gives its
format) and the testbench's out.txt, and computes each value from the
specification's rule: round to nearest with ties away from zero, then
saturate I to 0..65,535 and Q, U and V to -32,768..32,767. It checks the data
of every beat, the Stokes saturation flag of each sample's last beat and the
total of saturated values counted, in which a clamped I sum counts too.
"""

import sys
from pathlib import Path

SUM_BITS = 38
LANES = 4
BEAT_CHANNELS = 8


def to_signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def rounded(value, shift):
    if shift == 0:
        return value
    magnitude = (abs(value) + (1 << (shift - 1))) >> shift
    return magnitude if value >= 0 else -magnitude


def main():
    outdir = Path(sys.argv[1])
    samples = []
    for line in (outdir / "stim.txt").read_text().split("\n"):
        if not line.strip():
            continue
        fields = [int(field, 16) for field in line.split()]
        first, last, shift = fields[0:3]
        if not (first or last or samples and not samples[-1]["done"]):
            continue
        if first:
            samples.append({"shift": shift, "channels": [], "done": False})
        for lane in range(LANES):
            i, clamp, q, u, v = fields[3 + 5 * lane:8 + 5 * lane]
            samples[-1]["channels"].append((i, clamp, *[to_signed(x, SUM_BITS) for x in (q, u, v)]))
        if last:
            samples[-1]["done"] = True

    expected_beats = []
    expected_sat = 0
    for sample in samples:
        words = []
        sample_sat = False
        for i, clamp, q, u, v in sample["channels"]:
            i_out = rounded(i, sample["shift"])
            sat = int(i_out > 65535 or clamp)
            i_out = min(i_out, 65535)
            word = i_out
            for position, value in enumerate((q, u, v)):
                out = rounded(value, sample["shift"])
                sat += int(out > 32767 or out < -32768)
                out = max(-32768, min(32767, out))
                word |= (out & 0xFFFF) << (16 * (position + 1))
            words.append(word)
            expected_sat += sat
            sample_sat = sample_sat or sat > 0
        for beat in range(len(words) // BEAT_CHANNELS):
            data = 0
            for slot in range(BEAT_CHANNELS):
                data |= words[beat * BEAT_CHANNELS + slot] << (64 * slot)
            is_last = beat == len(words) // BEAT_CHANNELS - 1
            expected_beats.append((data, is_last, sample_sat if is_last else False))

    beats = []
    sat_total = 0
    for line in (outdir / "out.txt").read_text().split("\n"):
        words = line.split()
        if not words:
            continue
        if words[0] == "B":
            beats.append((int(words[3], 16), words[1] == "1", (int(words[2], 16) >> 45) & 1 == 1))
        elif words[0] == "S":
            sat_total += int(words[1])
        else:
            raise ValueError(f"unparsed line in out.txt: {line}")

    errors = 0
    print(f"check: {len(samples)} samples, {len(expected_beats)} beats expected, {len(beats)} formed", flush=True)
    if len(beats) != len(expected_beats):
        print(f"check: {len(beats)} beats formed, {len(expected_beats)} expected")
        errors += 1
    for index, (got, want) in enumerate(zip(beats, expected_beats)):
        if got != want:
            errors += 1
            if errors <= 20:
                print(f"check: beat {index}: last {int(got[1])} sat {int(got[2])} data {got[0]:0128x}")
                print(f"check: expected   last {int(want[1])} sat {int(want[2])} data {want[0]:0128x}")
    if sat_total != expected_sat:
        print(f"check: {sat_total} saturated values counted, {expected_sat} expected")
        errors += 1
    print(f"check: {expected_sat} saturated values")
    if errors:
        print(f"check: {errors} errors")
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
