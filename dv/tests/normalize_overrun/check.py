#!/usr/bin/env python3
"""Check that the normalizer faults with an overrun at the first write past the unread block."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "normalize"))
import check as base  # noqa: E402

RING_SAMPLES = 16384


def main():
    outdir = Path(sys.argv[1])
    errors = 0
    streams = base.read_stimulus(outdir / "stim.txt")
    if len(streams) != 1:
        print(f"check: FAILED, {len(streams)} streams in the stimulus, expected 1")
        return 1
    stream = streams[0]
    out, _ = base.normalize(stream)
    samples, channels = out.shape

    # The oldest unread block stays 0, so sample 16,384 is the first one that may not be written
    limit = RING_SAMPLES
    limit_tile = limit // base.TILE
    if samples < limit + base.TILE:
        print(f"check: FAILED, {samples} samples do not complete the tile of sample {limit}")
        return 1
    print(f"check: C = {channels}, {samples} samples, the overrun is due at tile {limit_tile}")

    # Ring beats of every tile before the limit, each written once and matching the model
    writes = {}
    for line in (outdir / "beats.txt").read_text().split("\n"):
        if line.strip():
            addr, data = line.split()
            writes.setdefault(int(addr, 16), []).append(int(data, 16))
    expected = {}
    for tile in range(limit_tile):
        for group in range(channels // 4):
            addr = stream["base"] + 16 * channels * (tile % base.RING_TILES) + base.BEAT * group
            value = 0
            for j in range(4):
                for s in range(base.TILE):
                    byte = int(out[base.TILE * tile + s, 4 * group + j]) & 0xFF
                    value |= byte << (8 * (16 * j + s))
            expected[addr] = value
    wrong = [addr for addr, value in expected.items() if writes.get(addr) != [value]]
    stray = [addr for addr in writes if addr not in expected]
    for addr in wrong[:4]:
        print(f"check: beat {addr:x} written {len(writes.get(addr, []))} times, expected once "
              f"with the model's value")
    print(f"check: {len(expected)} ring beats expected, {len(wrong)} wrong, {len(stray)} stray")
    errors += len(wrong) + len(stray)

    # Exactly one overrun, once the tile at the limit is complete
    overruns = []
    for line in (outdir / "overrun.txt").read_text().split("\n"):
        if line.strip():
            cycle, line_index = (int(v) for v in line.split())
            overruns.append((cycle, line_index))
    ready_line = stream["last_beat"][limit + base.TILE - 1]
    if len(overruns) != 1:
        errors += 1
        print(f"check: {len(overruns)} overruns, expected 1")
    elif overruns[0][1] < ready_line:
        errors += 1
        print(f"check: overrun at stimulus line {overruns[0][1]}, before the tile of sample {limit} "
              f"is complete at line {ready_line}")
    else:
        print(f"check: overrun at cycle {overruns[0][0]}, stimulus line {overruns[0][1]}, "
              f"tile complete at line {ready_line}")

    summary = dict(line.split(None, 1) for line in (outdir / "summary.txt").read_text().split("\n")
                   if line.strip())
    if summary.get("overruns", "").strip() != str(len(overruns)):
        errors += 1
        print(f"check: the testbench counted {summary.get('overruns')} overruns")
    if summary["outstanding"].split() != ["0", "0"]:
        errors += 1
        print(f"check: bursts still outstanding at the end: {summary['outstanding']}")

    if errors:
        print(f"check: FAILED with {errors} errors")
        return 1
    print("check: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
