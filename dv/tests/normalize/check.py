#!/usr/bin/env python3
"""Check the normalizer's ring writes, SK flags and lookups against a NumPy model of its arithmetic."""

import math
import sys
from pathlib import Path

import numpy as np

MEAN_FRAC = 8
NORM_SCALE = 16
RSQRT_FIRST = 64
TILE = 16
RING_TILES = 1024
BEAT = 64
PAGE = 4096
BURST_MAX = 64
INST = 2
OWNER = INST
SK_WINDOWS = 64
SK_WORD = 32
SK_X_MAX = 2**16 - 1
SK_MEAN_MSB = 11
SK_FRAC = 12
CLOSE_SURE = 40
CLOSE_EARLIEST = 20
END_CLOCKS = 200
RESP_DELAY = 40
OVERTAKE_MARGIN = 20
RSQRT_TABLE = [math.floor(65536.0 / math.sqrt((i + 0.5) / 64.0) + 0.5) for i in range(64, 256)]


def msb(value):
    """Position of the highest set bit, 0 for 0."""
    return max(value.bit_length() - 1, 0)


def read_stimulus(path):
    """Split the stimulus into streams, each a list of (t, excise, powers, bounds) and its settings.

    Lines are numbered from 1 as the testbench counts them, and each stream keeps the line of
    every sample's last beat, the line at which the next stream starts, whether fetch busy and
    the running state hold on its last line, and how many lookups of other instances it makes.
    """
    streams = []
    current = None
    number = 0
    for line in path.read_text().split("\n"):
        if not line.strip():
            continue
        number += 1
        f = [int(v, 16) for v in line.split()]
        valid, sample, chan, sos, eos, excise = f[:6]
        power = f[6:10]
        state, restart, log2, base, busy = f[10:15]
        sk_enable, sk_code, zero_dm, sk_low, sk_high, nt, nf = f[15:22]
        req_valid, req_inst = f[22:24]
        if restart:
            if current is not None:
                current["end"] = number
            current = {"log2": log2, "base": base, "sk": sk_enable, "code": sk_code, "zdm": zero_dm,
                       "nt": nt, "nf": nf, "samples": [], "last_beat": [], "others": 0}
            streams.append(current)
        current["busy_end"] = busy
        if not busy and "busy_drop" not in current:
            current["busy_drop"] = number
        current["running_end"] = state == 1
        if req_valid and req_inst != INST:
            current["others"] += 1
        if valid and state == 1:
            if sos:
                current["samples"].append((sample, excise, [], (sk_low, sk_high)))
                current["last_beat"].append(number)
            current["samples"][-1][2].extend(power)
            if eos:
                current["last_beat"][-1] = number
    current["end"] = number + END_CLOCKS
    return streams


def closing_lines(stream, channels):
    """Lines by which each closed window's flags are surely stored, and before which they are not."""
    window = 256 << stream["code"]
    closes = {}
    for w in range(len(stream["samples"]) // window):
        last = stream["last_beat"][(w + 1) * window - 1]
        closes[w] = (last + 9 * channels + CLOSE_EARLIEST, last + 9 * channels + CLOSE_SURE)
    return closes


def sk_flagged(count, s1, s2, nd, low, high):
    """Window test of the specification, exact in integers."""
    spread = count * s2 - s1 * s1
    scale = count * nd + 1
    left = (spread * scale) << SK_FRAC
    lower = low * (count - 1) * s1 * s1
    upper = high * (count - 1) * s1 * s1
    return left < lower or left > upper


def normalize(stream):
    """Ring samples s_c(t) and SK flags of one stream, as the specification defines them."""
    k = stream["log2"]
    samples = stream["samples"]
    channels = len(samples[0][2])
    window = 256 << stream["code"]
    nd = 2 * stream["nt"] * stream["nf"]
    valid = [False] * channels
    mean = [0] * channels
    var = [0] * channels
    shift = [0] * channels
    s1 = [0] * channels
    s2 = [0] * channels
    count = 0
    bounds = (0, 0)
    flags = {}
    out = np.zeros((len(samples), channels), dtype=np.int64)
    for t, excise, power, sample_bounds in samples:
        first = t == 0
        warm = (t >> k) == 0
        if t % window == 0:
            count = 0
            bounds = sample_bounds
            s1 = [0] * channels
            s2 = [0] * channels
        for c in range(channels):
            x = power[c]
            live = not first and valid[c]

            # Spectral kurtosis sums, the shift from the mean before its update
            if t % window == 0:
                level = (mean[c] >> MEAN_FRAC) if live else (0 if excise else x)
                shift[c] = max(0, msb(level) - SK_MEAN_MSB)
            if not excise:
                clipped = min(SK_X_MAX, x >> shift[c])
                s1[c] += clipped
                s2[c] += clipped * clipped

            if excise:
                if first:
                    valid[c] = False
                continue
            d = x - (mean[c] >> MEAN_FRAC)
            value = 0
            if live and not warm and var[c] != 0:
                exponent = (var[c].bit_length() - 1) // 2
                even = 2 * exponent
                index = (var[c] >> (even - 6)) if even >= 6 else (var[c] << (6 - even))
                mantissa = RSQRT_TABLE[(index & 0xFF) - RSQRT_FIRST]
                shift_out = 16 - int(math.log2(NORM_SCALE)) + exponent
                q = (abs(d) * mantissa + (1 << (shift_out - 1))) >> shift_out
                value = max(-128, min(127, -q if d < 0 else q))
            out[t, c] = value
            if live:
                mean[c] = mean[c] + (((x << MEAN_FRAC) - mean[c]) >> k)
                var[c] = var[c] + ((d * d - var[c]) >> k)
            else:
                mean[c] = x << MEAN_FRAC
                var[c] = 0
            valid[c] = True
        if not excise:
            count += 1
        if t % window == window - 1:
            flags[t // window] = [bool(stream["sk"]) and sk_flagged(count, s1[c], s2[c], nd, *bounds)
                                  for c in range(channels)]

    # Zero-DM, the mean rounded half away from zero
    if stream["zdm"]:
        for t in range(len(samples)):
            total = int(out[t].sum())
            mean_dm = (2 * abs(total) + channels) // (2 * channels)
            mean_dm = -mean_dm if total < 0 else mean_dm
            out[t] = np.clip(out[t] - mean_dm, -128, 127)
    return out, flags


def main():
    outdir = Path(sys.argv[1])
    errors = 0
    streams = read_stimulus(outdir / "stim.txt")
    print(f"check: {len(streams)} streams")

    # Burst rules
    requests = []
    for line in (outdir / "requests.txt").read_text().split("\n"):
        if line.strip():
            cycle, addr, length, owner = line.split()
            requests.append((int(cycle), int(addr, 16), int(length), int(owner)))
    for cycle, addr, length, owner in requests:
        beats = length + 1
        if beats > BURST_MAX or addr % BEAT or (addr % PAGE) + beats * BEAT > PAGE or owner != OWNER:
            errors += 1
            print(f"check: bad burst at cycle {cycle}: {addr:x} len {length} owner {owner}")
    print(f"check: {len(requests)} bursts, longest {max(r[2] for r in requests) + 1} beats")

    # Memory image, the last write of each beat wins
    image = {}
    for line in (outdir / "beats.txt").read_text().split("\n"):
        if line.strip():
            addr, data = line.split()
            image[int(addr, 16)] = int(data, 16)

    phases = {}
    for line in (outdir / "phases.txt").read_text().split("\n"):
        if line.strip():
            number, ready, events = (int(v) for v in line.split())
            phases[number] = (ready, events)
    lookups = {}
    for line in (outdir / "lookups.txt").read_text().split("\n"):
        if line.strip():
            number, request_line, inst, window, word, value = line.split()
            lookups.setdefault(int(number), []).append((int(request_line), int(inst), int(window),
                                                        int(word), int(value, 16)))

    expected = {}
    for number, stream in enumerate(streams):
        out, flags = normalize(stream)
        samples, channels = out.shape
        tiles = samples // TILE
        base = stream["base"]
        window = 256 << stream["code"]
        nonzero = int(np.count_nonzero(out[:tiles * TILE]))
        saturated = int(np.count_nonzero(np.abs(out) >= 127))
        flagged = sum(sum(f) for f in flags.values())
        print(f"check: stream {number}: C = {channels}, {samples} samples, {tiles} tiles, "
              f"{nonzero} non-zero and {saturated} saturated samples, k = {stream['log2']}, "
              f"{len(flags)} SK windows of {window} with {flagged} flags, "
              f"zero-DM {'on' if stream['zdm'] else 'off'}")

        # A last full tile still waiting for its write when the stream ends goes to the ring
        # behind the restart, unless the instance was stopped, its window moved or the next
        # stream filled its first tile while fetch busy still held the old one
        pending = tiles > 0 and (bool(stream["busy_end"]) or
                                 stream["end"] - stream["last_beat"][TILE * tiles - 1] < RESP_DELAY)
        following = streams[number + 1] if number + 1 < len(streams) else None
        moved = following is not None and following["base"] != base
        overtaken = (following is not None and len(following["last_beat"]) >= TILE and
                     following["last_beat"][TILE - 1] + OVERTAKE_MARGIN < following["busy_drop"])
        kept = tiles - int(pending and (moved or overtaken or not stream["running_end"]))
        if pending:
            fate = ("must reach the ring" if kept == tiles else
                    "must be dropped, as the instance stopped" if not stream["running_end"] else
                    "must be dropped, as the window moved" if moved else
                    "must be dropped, as the next stream overtook it")
            print(f"check: stream {number}: tile {tiles - 1} waits for its write at the restart and "
                  f"{fate}")
        for tile in range(kept):
            for group in range(channels // 4):
                addr = base + 16 * channels * (tile % RING_TILES) + BEAT * group
                value = 0
                for j in range(4):
                    for s in range(TILE):
                        byte = int(out[TILE * tile + s, 4 * group + j]) & 0xFF
                        value |= byte << (8 * (16 * j + s))
                expected[addr] = value

        # Windows whose test had finished when the stream ended
        closes = closing_lines(stream, channels)
        finished = [w for w, (_, sure) in closes.items() if sure <= stream["end"]]
        unsure = [w for w, (earliest, sure) in closes.items() if earliest < stream["end"] < sure]
        if unsure:
            errors += 1
            print(f"check: stream {number}: the stimulus ends the stream during the test of "
                  f"window {unsure[0]}")
        cut = [w for w in closes if w not in finished]
        done_flags = sum(sum(flags[w]) for w in finished)
        cut_flags = sum(sum(flags[w]) for w in cut)
        if cut:
            print(f"check: stream {number}: restart during the test of window {cut[0]}, "
                  f"{cut_flags} of its flags may be counted")

        # Samples ready and flag events
        written = TILE * (tiles - int(pending))
        ready = min(written, window * len(finished)) if stream["sk"] else written
        got_ready, got_events = phases.get(number, (None, None))
        if got_ready != ready or got_events is None or not done_flags <= got_events <= done_flags + cut_flags:
            errors += 1
            print(f"check: stream {number}: {got_ready} samples ready and {got_events} flag events, "
                  f"expected {ready} and {done_flags} to {done_flags + cut_flags}")

        # Lookups, each of the latest window of its index whose flags were stored
        answered = lookups.get(number, [])
        wrong = 0
        covered = set()
        for request_line, inst, index, word, value in answered:
            want = 0
            if inst == INST and stream["sk"]:
                stored = [w for w, (earliest, sure) in closes.items()
                          if w % SK_WINDOWS == index and sure <= request_line]
                waiting = [w for w, (earliest, sure) in closes.items()
                           if w % SK_WINDOWS == index and earliest <= request_line < sure]
                if not stored or waiting:
                    wrong += 1
                    print(f"check: stream {number}: lookup of window {index} at line {request_line} "
                          f"has no stored window")
                    continue
                w = max(stored)
                covered.add((w, word))
                window_flags = flags[w]
                for bit in range(SK_WORD):
                    channel = SK_WORD * word + bit
                    if channel < channels and window_flags[channel]:
                        want |= 1 << bit
            if value != want:
                wrong += 1
                if wrong <= 4:
                    print(f"check: stream {number}: lookup of instance {inst} window {index} "
                          f"word {word} gave {value:08x}, expected {want:08x}")

        # Every word of the last 64 stored windows is looked up unless the stream was cut
        if not cut:
            words = (channels + SK_WORD - 1) // SK_WORD
            missing = [(w, word) for w in finished[-SK_WINDOWS:] for word in range(words)
                       if stream["sk"] and (w, word) not in covered]
            others = [a for a in answered if a[1] != INST]
            if missing or len(others) != stream["others"]:
                wrong += 1
                print(f"check: stream {number}: {len(missing)} flag words never looked up and "
                      f"{len(others)} lookups of other instances")
        print(f"check: stream {number}: {len(answered)} lookups, {wrong} wrong")
        errors += wrong

    mismatches = 0
    for addr, value in expected.items():
        if image.get(addr) != value:
            mismatches += 1
            if mismatches <= 4:
                got = image.get(addr)
                print(f"check: beat {addr:x} expected {value:0128x}")
                print(f"check: beat {addr:x}      got {got:0128x}" if got is not None else
                      f"check: beat {addr:x} never written")
    stray = [addr for addr in image if addr not in expected]
    print(f"check: {len(expected)} ring beats expected, {mismatches} wrong, {len(stray)} stray")
    errors += mismatches + len(stray)

    summary = dict(line.split(None, 1) for line in (outdir / "summary.txt").read_text().split("\n")
                   if line.strip())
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
