#!/usr/bin/env python3
"""Check the detector's power beats against a NumPy model of the stimulus."""

import sys
from pathlib import Path

import numpy as np

NUM_INST = 4
LANES = 4
DETECT_SHIFT = 12
DROP_COLS = 8
MAG_W = 18
SQUARE_ERROR = (-233, 199)
POW_MAX = (1 << 32) - 1
RUNNING = 1
# Clocks from the last beat of a sample's last frame to its last power beat,
# beyond its group count, within which a stop or restart may cut it
EMIT_MARGIN = 8
# Clocks from the last beat of a sample's last frame to the restart held for
# it, beyond its group count: 2 to the walk's start, 3 more to its last power
# beat and 1 after that
PASS_LATENCY = 5


def truncated_square(magnitude):
    """Square from the kept columns of the partial-product array, in units of 2^DROP_COLS."""
    bits = [(magnitude >> i) & 1 for i in range(MAG_W)]
    total = np.zeros_like(magnitude)
    for i in range(MAG_W):
        for j in range(i, MAG_W):
            column = 2 * i if i == j else i + j + 1
            term = bits[i] & bits[j]
            if column >= DROP_COLS:
                total += term << (column - DROP_COLS)
            elif column == DROP_COLS - 1:
                total += term
    return total


def signed18(values):
    values = values.astype(np.int64)
    return np.where(values >= 1 << 17, values - (1 << 18), values)


SQUARE_TABLE = truncated_square(np.arange(0, (1 << 17) + 1, dtype=np.int64))


def check_square_budget():
    magnitude = np.arange(0, (1 << 17) + 1, dtype=np.int64)
    error = (SQUARE_TABLE << DROP_COLS) - magnitude * magnitude
    low, high = int(error.min()), int(error.max())
    print(f"check: squarer error over every magnitude {low} to {high}")
    if (low, high) != SQUARE_ERROR:
        print("check: squarer error differs from the stated budget")
        return False
    return 4 * max(-low, high) < (1 << DETECT_SHIFT) // 4


class Context:
    def __init__(self):
        self.armed = False
        self.armed_from = 0
        self.active = False
        self.taking = False
        self.epoch = None
        self.index = 0
        self.stream = None


def read_stimulus(path):
    rows = []
    for line in path.read_text().split("\n"):
        if line.strip():
            rows.append([int(field, 16) for field in line.split()])
    return np.array(rows, dtype=np.int64)


def model(rows):
    """Return per instance a list of (required, beats) segments."""
    contexts = [Context() for _ in range(NUM_INST)]
    segments = [[] for _ in range(NUM_INST)]
    starts = [[] for _ in range(NUM_INST)]
    frame_power = []
    frame_exact = []
    saturated = 0
    ends = {"stop": [0, 0], "restart": [0, 0], "mode change": [0, 0], "mode restart": [0, 0],
            "part sample": [0, 0]}
    restarts = [[] for _ in range(NUM_INST)]

    def end(inst, kind):
        """Count a stream end by whether its last whole sample must be out in full."""
        ctx = contexts[inst]
        if not ctx.active:
            return
        whole = bool(segments[inst]) and segments[inst][-1][0] and segments[inst][-1][3] == ctx.stream
        ends[kind][0 if whole else 1] += 1

    def kill(inst, clock):
        """End the stream, which cuts the emission of a sample that finished just before."""
        ctx = contexts[inst]
        if segments[inst]:
            segment = segments[inst][-1]
            if clock <= segment[2] + len(segment[1]) + EMIT_MARGIN:
                segment[0] = False
        ctx.taking = False

    def emit(inst, clock, sample, values, exact, excise, start):
        ctx = contexts[inst]
        beats = []
        groups = len(values) // LANES
        for group in range(groups):
            beats.append(
                (sample, 4 * group, int(group == 0), int(group == groups - 1), int(excise),
                 tuple(int(v) for v in values[4 * group:4 * group + 4]), start,
                 tuple(exact[4 * group:4 * group + 4]), ctx.nf * ctx.nt))
        segments[inst].append([True, beats, clock, ctx.stream])

    for clock, row in enumerate(rows):
        rst, valid, sof, eof, frame, epoch, flags = (int(v) for v in row[:7])
        values = signed18(row[7:23])
        ctrl = row[23:39].reshape(NUM_INST, 4)
        chan_epoch = int(row[39])

        if rst == 0:
            for inst, ctx in enumerate(contexts):
                kill(inst, clock)
                ctx.armed = ctx.active = False
            continue

        # Control comes first, it never falls near a frame boundary
        for inst, ctx in enumerate(contexts):
            state, restart = int(ctrl[inst][0]), int(ctrl[inst][1])
            if state != RUNNING:
                if ctx.active or ctx.armed:
                    kill(inst, clock)
                    end(inst, "stop")
                ctx.armed = ctx.active = False
            elif restart:
                # A restart at a mode change lets the old stream's last whole
                # sample out in full and is passed on after it, any other cuts
                # The held restart is passed on in the clock after the last
                # power beat, and the new stream starts at a later frame start
                if ctx.active and chan_epoch != ctx.epoch:
                    end(inst, "mode restart")
                    ctx.taking = False
                    restarts[inst].append(("mode", len(segments[inst])))
                    passed = clock
                    if segments[inst] and segments[inst][-1][3] == ctx.stream:
                        last = segments[inst][-1]
                        passed = max(clock, last[2] + len(last[1]) + PASS_LATENCY)
                    ctx.armed_from = passed + 1
                else:
                    kill(inst, clock)
                    end(inst, "restart")
                    restarts[inst].append(("cut", len(segments[inst])))
                    ctx.armed_from = clock + 1
                ctx.armed = True
                ctx.active = False

        if not valid:
            continue

        if sof:
            frame_power = []
            frame_exact = []
            for inst, ctx in enumerate(contexts):
                state = int(ctrl[inst][0])
                ctx.taking = False
                if state != RUNNING:
                    continue
                if ctx.active and epoch != ctx.epoch:
                    end(inst, "mode change")
                    if ctx.index != 0:
                        ends["part sample"][0] += 1
                if (ctx.armed and clock >= ctx.armed_from) or (ctx.active and epoch != ctx.epoch):
                    ctx.stream = (inst, clock)
                    ctx.armed = False
                    ctx.active = True
                    ctx.epoch = epoch
                    ctx.start = frame
                    starts[inst].append(frame)
                    ctx.nf, ctx.nt = int(ctrl[inst][2]), int(ctrl[inst][3])
                    ctx.sample = 0
                    ctx.index = 0
                if ctx.active:
                    ctx.taking = True

        lanes = values.reshape(LANES, 4)
        magnitude = np.abs(lanes)
        square = SQUARE_TABLE[magnitude]
        frame_power.extend(int(v) for v in (square.sum(axis=1) >> (DETECT_SHIFT - DROP_COLS)))
        frame_exact.extend(int(v) for v in (magnitude * magnitude).sum(axis=1))

        if not eof:
            continue
        power = np.array(frame_power, dtype=np.int64)
        exact = np.array(frame_exact, dtype=np.int64)
        excise = bool(flags & 0xC)
        for inst, ctx in enumerate(contexts):
            if not ctx.taking:
                continue
            ctx.taking = False
            sums = power.reshape(-1, ctx.nf).sum(axis=1)
            exact_sums = exact.reshape(-1, ctx.nf).sum(axis=1)
            if ctx.index == 0:
                ctx.acc = sums
                ctx.acc_exact = exact_sums
                ctx.excise = excise
            else:
                ctx.acc = np.minimum(ctx.acc + sums, POW_MAX)
                ctx.acc_exact = ctx.acc_exact + exact_sums
                ctx.excise = ctx.excise or excise
            if ctx.index == ctx.nt - 1:
                saturated += int((ctx.acc == POW_MAX).sum())
                emit(inst, clock, ctx.sample, ctx.acc.copy(), [int(v) for v in ctx.acc_exact],
                     ctx.excise, ctx.start)
                ctx.sample += 1
                ctx.index = 0
            else:
                ctx.index += 1
    return segments, starts, saturated, ends, restarts


def read_output(path):
    """Power beats of each instance, and the beat count before each restart passed on."""
    beats = [[] for _ in range(NUM_INST)]
    markers = [[] for _ in range(NUM_INST)]
    for line in path.read_text().split("\n"):
        if not line.strip():
            continue
        if line.startswith("R "):
            inst = int(line.split()[1])
            markers[inst].append(len(beats[inst]))
            continue
        f = [int(v) for v in line.split()]
        beats[f[0]].append((f[1], f[2], f[3], f[4], f[5], tuple(f[6:10]), f[10]))
    return beats, markers


def compare(inst, segments, beats):
    """Match the output in order, a beat of an optional segment may be missing from its end."""
    errors = 0
    position = 0
    bound_worst = 0.0
    required = 0
    seg_ends = []
    for needed, expected, *_ in segments:
        seg_ends.append(position)
        for index, want in enumerate(expected):
            got = beats[position] if position < len(beats) else None
            if got is not None and got[:6] == want[:6]:
                position += 1
                required += needed
                value_bound = want[8] * (1 + 4 * max(-SQUARE_ERROR[0], SQUARE_ERROR[1]) / 4096)
                for value, exact in zip(want[5], want[7]):
                    if exact / 4096 >= POW_MAX:
                        if value != POW_MAX:
                            errors += 1
                        continue
                    deviation = abs(value - exact / 4096)
                    bound_worst = max(bound_worst, deviation / value_bound)
                    if deviation > value_bound:
                        errors += 1
                        print(f"check: inst {inst} sample {want[0]} beyond the truncation bound")
                seg_ends[-1] = position
                continue
            if not needed:
                break
            errors += 1
            if errors < 6:
                print(f"check: inst {inst} expected {want[:7]}")
                print(f"check: inst {inst}      got {got}")
            return errors, required, bound_worst, seg_ends
    if position != len(beats):
        errors += 1
        print(f"check: inst {inst} has {len(beats) - position} beats beyond the model")
    return errors, required, bound_worst, seg_ends


def check_restarts(inst, restarts, markers, seg_ends):
    """One restart passed on per restart, a mode change's only after the old stream's last beat."""
    errors = 0
    if len(markers) != len(restarts):
        print(f"check: inst {inst} {len(markers)} restarts passed on, {len(restarts)} given")
        return 1
    held = 0
    for (kind, segment_count), position in zip(restarts, markers):
        if kind != "mode":
            continue
        want = seg_ends[segment_count - 1] if segment_count else 0
        if position != want:
            print(f"check: inst {inst} mode-change restart passed on after beat {position}, the old "
                  f"stream's last beat is {want}")
            errors += 1
        held += 1
    print(f"check: inst {inst} {len(markers)} restarts passed on, {held} at a mode change after the "
          f"old stream's last beat")
    return errors


def main():
    outdir = Path(sys.argv[1])
    if not check_square_budget():
        print("check: squarer budget FAILED")
        return 1
    rows = read_stimulus(outdir / "stim.txt")
    print(f"check: {len(rows)} stimulus clocks")
    segments, starts, saturated, ends, restarts = model(rows)
    logged = [[] for _ in range(NUM_INST)]
    for line in (outdir / "start.txt").read_text().split("\n"):
        if line.strip():
            inst, frame = (int(v) for v in line.split())
            logged[inst].append(frame)
    beats, markers = read_output(outdir / "pow.txt")
    summary = {}
    for line in (outdir / "summary.txt").read_text().split("\n"):
        if line.startswith("excise"):
            _, inst, count = line.split()
            summary[int(inst)] = int(count)
    errors = 0
    for inst in range(NUM_INST):
        inst_errors, required, worst, seg_ends = compare(inst, segments[inst], beats[inst])
        inst_errors += check_restarts(inst, restarts[inst], markers[inst], seg_ends)
        expected_beats = sum(len(b) for needed, b, *_ in segments[inst] if needed)
        excised = sum(1 for b in beats[inst] if b[2] and b[4])
        print(f"check: inst {inst} {len(beats[inst])} beats, {required} of {expected_beats} "
              f"required matched, {excised} samples excised, worst error {worst:.3f} of the bound")
        if logged[inst] != starts[inst]:
            print(f"check: inst {inst} start frames {logged[inst]}, model {starts[inst]}")
            inst_errors += 1
        else:
            print(f"check: inst {inst} start frames {starts[inst]}")
        if required != expected_beats:
            inst_errors += 1
        if summary.get(inst) != excised:
            print(f"check: inst {inst} excise events {summary.get(inst)}, excised sos beats {excised}")
            inst_errors += 1
        if expected_beats == 0:
            print(f"check: inst {inst} has no beats to check")
            inst_errors += 1
        errors += inst_errors
    part_samples = ends.pop("part sample")[0]
    for kind, counts in ends.items():
        print(f"check: {kind}: {counts[0]} streams ended with their last whole sample required in full, "
              f"{counts[1]} within the emission time of it or with none")
        if counts[0] == 0:
            print(f"check: no {kind} after a whole sample's emission")
            errors += 1
    print(f"check: mode change: {part_samples} streams ended in a part sample, which must not be emitted")
    if part_samples == 0:
        print("check: no mode change in a part sample")
        errors += 1
    print(f"check: {saturated} saturated channel sums in the model")
    if saturated == 0:
        print("check: the stimulus saturated nothing")
        errors += 1
    if errors:
        print(f"check: FAILED with {errors} errors")
        return 1
    print("check: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
