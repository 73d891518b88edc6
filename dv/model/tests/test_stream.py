"""Ingest, frame scheduling and stream checker tests."""

import sys

import numpy as np
from common import Checks

from cor_model import channelizer, checker, prototype
from cor_model.channelizer import ModeChange


def int8_noise(rng, count, rms=30.0):
    parts = np.clip(np.rint(rng.standard_normal((2, count)) * rms), -128, 127)
    return parts[0] + 1j * parts[1]


def config_for(M, coef_cache):
    if M not in coef_cache:
        coef_cache[M] = prototype.design(M)[0]
    return channelizer.Channelizer(M, coef_cache[M], pfb_shift=8, fft_scale=0x3FFF, req_shift=3)


def stream_of(result):
    # Turn model frames into received frames, as a perfect design would send
    frames = []
    for frame in result.frames:
        flags = {name: bool(frame.flags[name]) for name in checker.TUSER_FLAGS}
        chan8 = frame.chan8 if frame.chan8 is not None else np.zeros((2, frame.M), complex)
        frames.append(checker.ReceivedFrame(frame.number & 0xFF, chan8.copy(), flags))
    return frames


def main():
    checks = Checks("stream")
    rng = np.random.default_rng(3)
    coefs = {}

    # Count gaps and one-polarization beats
    M = 256
    D = 3 * M // 4
    config = config_for(M, coefs)
    x = int8_noise(rng, 40 * D)
    y = int8_noise(rng, 40 * D)
    beats = channelizer.make_beats(x, y, start_count=1000)
    beats = channelizer.jump_count(beats, 100, 30)
    beats = channelizer.insert_idle(beats, 50, 7)
    beats = channelizer.drop_polarization(beats, 300, "y")
    result = channelizer.ingest(beats)
    checks.check("one-polarization beat counted", result.onepol_count == 1)
    checks.check("count jump and dropped beat are gaps", result.gap_count == 2, f"{result.gap_count}")
    checks.check(
        "gap log holds expected and seen counts",
        result.gap_log[0] == (1000 + 3 * 100, 1000 + 3 * 100 + 30),
        f"{result.gap_log}",
    )
    checks.check("idle clocks are neither accepted nor gaps", len(result.accepted) == len(x) // 3 - 1)
    skewed = channelizer.make_beats(x, y)
    skewed.y_count[40] = int(skewed.y_count[40]) + 3
    result = channelizer.ingest(skewed)
    checks.check(
        "a Y count off on its own is a gap, and X sets the next expected count",
        result.gap_count == 1 and result.gap_log[0] == (120, 120),
        f"{result.gap_log}",
    )
    checks.check("change at once before any sample", channelizer.change_beat(skewed, 0, M) == 0)
    checks.check(
        "change on an exact hop boundary lands there",
        channelizer.change_beat(skewed, 2 * (M // 4), M) == 2 * (M // 4),
    )

    # Check the gap flags mid-hop and on a hop boundary
    for label, beat, expect in (("mid-hop", 20 * (M // 4) + 9, 16), ("on a hop boundary", 20 * (M // 4), 15)):
        beats = channelizer.make_beats(x, y)
        beats = channelizer.jump_count(beats, beat, 300)
        stream = channelizer.run_stream(beats, config, compute=False)
        flagged = [frame.mode_index for frame in stream.frames if frame.flags["gap"]]
        a = 3 * beat
        want = [m for m in range(len(stream.frames)) if m * D < a < m * D + 12 * M]
        checks.check(
            f"gap {label} flags {expect} frames",
            flagged == want and len(flagged) == expect,
            f"{flagged}",
        )
    beats = channelizer.drop_polarization(channelizer.make_beats(x, y), 20 * (M // 4) + 4, "x")
    stream = channelizer.run_stream(beats, config, compute=False)
    flagged = [frame.mode_index for frame in stream.frames if frame.flags["gap"]]
    checks.check("a dropped beat gaps the frames around it", len(flagged) == 16, f"{flagged}")

    # Change from 1,024 to 256 channels and back, a small copy of 4,096 to 768
    big = config_for(1024, coefs)
    small = config_for(256, coefs)
    hops_big = 20
    total_beats = hops_big * (1024 // 4) + 40 * (256 // 4) + 30 * (1024 // 4)
    x = int8_noise(rng, 3 * total_beats)
    y = int8_noise(rng, 3 * total_beats)
    beats = channelizer.make_beats(x, y)
    commit = hops_big * (1024 // 4) - 100
    first = channelizer.change_beat(beats, commit, 1024)
    checks.check("commit lands at the end of the hop in progress", first == hops_big * (1024 // 4))
    second = first + 40 * (256 // 4)
    changes = [ModeChange(first, small, first_hop=5), ModeChange(second, big, first_hop=3)]
    stream = channelizer.run_stream(beats, big, changes)
    old = [frame for frame in stream.frames if frame.epoch == 0]
    new = [frame for frame in stream.frames if frame.epoch == 1]
    back = [frame for frame in stream.frames if frame.epoch == 2]
    checks.check(
        "last old frame ends at the boundary",
        old[-1].mode_index == hops_big - 1 - 16,
        f"{old[-1].mode_index}",
    )
    checks.check("numbers run on across the change", new[0].number == old[-1].number + 1)
    checks.check("first new frame is mode frame k - 15", new[0].mode_index == 5 - 15)
    invalid = [frame.mode_index for frame in new if frame.flags["invalid"]]
    checks.check("exactly 12 invalid frames", invalid == list(range(-10, 2)), f"{invalid}")
    checks.check(
        "frames reading old history have no content",
        all(frame.chan8 is None for frame in new if frame.mode_index < 0),
    )
    checks.check(
        "invalid frame with a new window is computed",
        all(frame.chan8 is not None for frame in new if frame.mode_index >= 0),
    )
    checks.check("last 768-mode frame ends at its boundary", new[-1].mode_index == 40 - 17)
    checks.check("return change starts at k - 15 = -12", back[0].mode_index == -12)
    checks.check("epochs count mode changes", [old[0].epoch, new[0].epoch, back[0].epoch] == [0, 1, 2])
    reference = small.run(x[3 * first:3 * second], y[3 * first:3 * second])
    same = all(
        np.array_equal(frame.chan8, reference[frame.mode_index].chan8)
        for frame in new
        if frame.mode_index >= 0
    )
    checks.check("new-mode frames equal a fresh run of the new mode", same)
    try:
        channelizer.run_stream(beats, big, [ModeChange(first + 1, small)])
        checks.check("a change off a hop boundary is refused", False)
    except ValueError:
        checks.check("a change off a hop boundary is refused", True)

    # Check a perfect stream, then drops, a corrupt value and a wrong flag
    received = stream_of(stream)
    report = checker.check_frame_sequence(received, stream.frames, allow_drops=False)
    checks.check("perfect stream passes", report.ok, f"{report.errors[:2]}")
    dropped = received[:5] + received[7:]
    report = checker.check_frame_sequence(dropped, stream.frames)
    checks.check("whole-frame drops pass and are listed", report.ok and len(report.missing) == 2)
    report = checker.check_frame_sequence(dropped, stream.frames, allow_drops=False)
    checks.check("drops fail when not allowed", not report.ok)
    corrupt = stream_of(stream)
    corrupt[3].chan8[1, 17] += 2
    report = checker.check_frame_sequence(corrupt, stream.frames)
    checks.check("a value 2 LSB off fails", not report.ok, report.errors[0] if report.errors else "")
    corrupt = stream_of(stream)
    corrupt[3].chan8[1, 17] += 1
    report = checker.check_frame_sequence(corrupt, stream.frames)
    checks.check("a value 1 LSB off passes", report.ok)
    corrupt = stream_of(stream)
    corrupt[len(old) + 4].flags["invalid"] = False
    report = checker.check_frame_sequence(corrupt, stream.frames)
    checks.check("a missing invalid flag fails", not report.ok)
    short = stream_of(stream)
    short[2].chan8 = short[2].chan8[:, :-4]
    report = checker.check_frame_sequence(short, stream.frames)
    checks.check("a short frame fails", not report.ok)
    swapped = stream_of(stream)
    swapped[4], swapped[5] = swapped[5], swapped[4]
    report = checker.check_frame_sequence(swapped, stream.frames)
    checks.check("reordered frames fail", not report.ok)
    report = checker.check_frame_sequence(received[:-3], stream.frames, max_tail=2)
    checks.check("a tail longer than allowed fails", not report.ok)

    # Find k from what the design sent
    k, value = checker.find_first_hop(received, stream, 0)
    checks.check("first hop recovered from the stream", k == 5, f"k={k}, {value:.1f} dB")
    k, value = checker.find_first_hop(received, stream, 1)
    checks.check("first hop of the return change recovered", k == 3, f"k={k}")

    # Check the whole mode-change flow with k left to the design
    plain = [ModeChange(change.beat, change.config, None) for change in changes]
    hops, rerun, report = checker.check_mode_changes(received, beats, big, plain)
    checks.check("mode-change check finds both k and passes", hops == [5, 3] and report.ok, f"{hops} {report.errors[:2]}")
    late = stream_of(stream)
    late[len(old) + 12].flags["invalid"] = True
    _, _, report = checker.check_mode_changes(late, beats, big, plain)
    checks.check("a 13th invalid frame fails", not report.ok)
    early = stream_of(stream)
    for frame in early[len(old):len(old) + 12]:
        frame.flags["invalid"] = False
    _, _, report = checker.check_mode_changes(early, beats, big, plain)
    checks.check("unflagged frames reading old history fail", not report.ok)

    # Round-trip the beat packing and the recorded stream format
    samples = np.array([[1 - 2j, -128 + 127j, 0, 5j], [3, -1 - 1j, 100 - 100j, -7]])
    tdata = checker.pack_beat(samples)
    checks.check("beat pack and unpack round trip", np.array_equal(checker.unpack_beat(tdata), samples))
    checks.check("X.I sits in the low byte", tdata & 0xFF == 1 and (tdata >> 8) & 0xFF == 0xFE)
    frame = next(frame for frame in stream.frames if frame.flags["gap"] is False and frame.number > 0)
    frame.flags["gap"] = True
    beats_data, tlast, tuser = (list(column) for column in zip(*checker.expected_beats(frame)))
    checks.check(
        "expected beats carry the tag, start and flags",
        tuser[0] == frame.number & 0xFF | 1 << 8 and tuser[-1] == frame.number & 0xFF | 1 << 10
        and tlast[-1] == 1 and sum(tlast) == 1,
    )
    parsed, trailing = checker.parse_chan_stream(beats_data + beats_data[:3], tlast + [0] * 3, tuser + tuser[:3])
    checks.check(
        "parsed frame equals the model frame",
        trailing == 3 and not parsed[0].errors and np.array_equal(parsed[0].chan8, frame.chan8)
        and parsed[0].flags["gap"] and parsed[0].tag == frame.number & 0xFF,
    )
    frame.flags["gap"] = False
    tuser[3] |= 1 << 9
    parsed, _ = checker.parse_chan_stream(beats_data, tlast, tuser)
    checks.check("a flag before the last beat is a framing error", bool(parsed[0].errors))
    return checks.finish()


if __name__ == "__main__":
    sys.exit(main())
