"""Stokes output stream model tests."""

import sys
from collections import Counter

import numpy as np
from common import Checks

from cor_model import stokes_stream as ss

SUM_LIMIT = 1 << 37
DRAIN = 600


def reference_value(value, shift, signed_value):
    # Round half away from zero and saturate with Python integers
    if shift:
        magnitude = (abs(value) + (1 << (shift - 1))) >> shift
        value = magnitude if value >= 0 else -magnitude
    low, high = (-32768, 32767) if signed_value else (0, 65535)
    return min(max(value, low), high), value < low or value > high


def tag(inst, context, chan):
    return (chan, 0, ((context.sample % 8192) << 2) | inst, -1 - chan, context.stream)


def tag_word(inst, sample, stream, chan):
    return (stream << 48) | (((-1 - chan) & 0xFFFF) << 32) | ((((sample % 8192) << 2) | inst) << 16) | chan


def play(configs, frames, values=tag, tready=None, cuts=None, flags=None, latency=None, seed=1, idle=20):
    rng = np.random.default_rng(seed)
    builder = ss.StimulusBuilder()
    detector = ss.Detector(builder, rng)
    detector.idle(idle)
    for inst, config in configs.items():
        detector.start(inst, ss.Context(*config))
    detector.frames(frames, values, tready=tready, cuts=cuts, flags=flags)
    detector.idle(50)
    stimulus = builder.build()
    return stimulus, ss.run(stimulus, latency, drain=DRAIN)


def packets_of(result):
    """Split accepted beats into packets per instance."""
    packets = [[] for _ in range(ss.NUM_INST)]
    open_packets = {}
    for clock, tid, last, user, data in result.beats:
        if (user >> ss.FIRST_BIT) & 1:
            open_packets[tid] = {"sample": user & 0xFFFFFFFF, "stream": (user >> 32) & 0xFF, "data": [],
                                 "first": clock}
        packet = open_packets[tid]
        packet["data"].append(data)
        if last:
            packet["user"] = user
            packet["end"] = clock
            packets[tid].append(packet)
            del open_packets[tid]
    return packets


def kinds(result):
    return Counter(event[0] for event in result.events)


def check_scaling(checks, rng):
    count = 20000
    shifts = rng.choice([0, 1, 2, 5, 12, 16, 17, 20, 30, 31], size=count)
    scales = rng.choice([4, 16, 20, 30, 37], size=(count, 3))
    signed = rng.integers(-(1 << 37), 1 << 37, size=(count, 3)) >> (37 - scales)
    i_sums = rng.integers(0, 1 << 32, size=count) >> rng.integers(0, 32, size=count)

    # Ties at each sign, the output limits and the 38-bit extremes
    ties = []
    for shift in (1, 2, 5, 16, 31):
        for k in (-3, -1, 0, 1, 2):
            ties.append((shift, (2 * k + 1) << (shift - 1)))
        ties += [(shift, (32767 << shift) + (1 << (shift - 1)) - 1), (shift, (32767 << shift) + (1 << (shift - 1))),
                 (shift, -(32768 << shift) - (1 << (shift - 1))), (shift, -(32768 << shift) - (1 << (shift - 1)) - 1)]
    ties += [(0, 32767), (0, 32768), (0, -32768), (0, -32769), (0, SUM_LIMIT - 1), (0, -SUM_LIMIT),
             (31, SUM_LIMIT - 1), (31, -SUM_LIMIT)]
    ties = [(shift, value) for shift, value in ties if -SUM_LIMIT <= value < SUM_LIMIT]
    extra = np.array([[value, value, value] for _, value in ties], dtype=np.int64)
    signed = np.concatenate([signed, extra])
    shifts = np.concatenate([shifts, [shift for shift, _ in ties]])
    extra_i = np.array([max(value, 0) for _, value in ties], dtype=np.int64) & ss.I_MAX
    i_sums = np.concatenate([i_sums, extra_i])

    # Clamped I sums at every shift, and 2^32 - 1 unclamped
    clamp = np.zeros(i_sums.shape[0], dtype=np.int64)
    i_sums[:40] = ss.I_MAX
    clamp[:40] = 1
    shifts[:40] = np.arange(40) % 32
    chans = np.column_stack([i_sums, clamp, signed & ss.SUM_MASK])
    words, saturated = ss.scale_channels(chans, shifts)

    bad = 0
    for row in range(chans.shape[0]):
        shift = int(shifts[row])
        want_i, sat_i = reference_value(int(i_sums[row]), shift, False)
        sat_i = sat_i or bool(clamp[row])
        want = [want_i] + [reference_value(int(value), shift, True)[0] for value in signed[row]]
        sats = [sat_i] + [reference_value(int(value), shift, True)[1] for value in signed[row]]
        word = int(words[row])
        got = [(word >> (16 * k)) & 0xFFFF for k in range(4)]
        if got != [value & 0xFFFF for value in want] or list(saturated[row]) != sats:
            bad += 1
            if bad < 4:
                print(f"[stokes_stream] row {row} shift {shift}: got {got} {list(saturated[row])}, want {want} {sats}")
    checks.check("scaling rounds half away from zero and saturates I, Q, U and V", bad == 0,
                 f"{chans.shape[0]} channels, {bad} wrong")
    checks.check("an I sum held at its clamp counts as saturated at every shift", bool(saturated[:32, 0].all()))
    held_words, held = ss.scale_channels([[ss.I_MAX, 0, 0, 0, 0], [ss.I_MAX, 1, 0, 0, 0]], [31, 31])
    checks.check("the clamp bit, not the value 2^32 - 1, marks a held I sum",
                 list(held[:, 0]) == [False, True] and [int(word) & 0xFFFF for word in held_words] == [2, 2])
    for name, column in (("Q", 1), ("U", 2), ("V", 3)):
        values = signed[:, column - 1]
        high = saturated[:, column] & (values > 0)
        low = saturated[:, column] & (values < 0)
        checks.check(f"cases saturate {name} at each sign", bool(high.any() and low.any()),
                     f"{int(high.sum())} high, {int(low.sum())} low")


def check_packing(checks):
    flags = {0: 0b1010, 1: 0b0101}
    stimulus, result = play({0: (4, 1, 64, 0, 5, 3), 1: (16, 2, 16, 1, 9, 0)}, 4,
                            flags=lambda inst, context: flags[inst])
    packets = packets_of(result)
    checks.check("packets of C/8 beats in sample order", [len(p) for p in packets[:2]] == [4, 2] and
                 [p["sample"] for p in packets[0]] == [3, 4, 5, 6] and
                 all(len(p["data"]) == 8 for p in packets[0]) and all(len(p["data"]) == 2 for p in packets[1]))
    wrong = 0
    for inst in (0, 1):
        for packet in packets[inst]:
            for beat, data in enumerate(packet["data"]):
                for slot in range(ss.BEAT_CHANNELS):
                    chan = 8 * beat + slot
                    word = (data >> (64 * slot)) & ((1 << 64) - 1)
                    wrong += word != tag_word(inst, packet["sample"], packet["stream"], chan)
    checks.check("channel 8j + l in bits 64l up as {V, U, Q, I}", wrong == 0, f"{wrong} channels wrong")
    users = [(tid, last, user) for _, tid, last, user, _ in result.beats if tid == 0][:8]
    first_ok = users[0][2] == (1 << 40) | (5 << 32) | 3
    middle_ok = all(user == 0 for _, last, user in users[1:7])
    last_ok = users[7][2] == (1 << ss.INVALID_BIT) | (1 << ss.PFB_SAT_BIT)
    checks.check("tuser: sample and stream on the first beat, flags on the last, zero between",
                 first_ok and middle_ok and last_ok, f"{[hex(u) for _, _, u in users]}")
    flags_1 = packets[1][0]["user"]
    checks.check("gap and FFT saturation map to tuser bits 42 and 44",
                 flags_1 == (1 << ss.GAP_BIT) | (1 << ss.FFT_SAT_BIT), hex(flags_1))


def check_rate(checks):
    configs = {
        "four at N_f 2, M 256": ({k: (2, 1, 128) for k in range(4)}, 12),
        "N_f 1, 2, 4, 4 at M 256": ({0: (1, 1, 256), 1: (2, 1, 128), 2: (4, 1, 64), 3: (4, 2, 64)}, 12),
        "four at N_f 4, M 4,096": ({k: (4, 1, 1024) for k in range(4)}, 3),
        "N_f 3, 6, 12, 16 and N_f 2 at M 768": ({0: (2, 1, 384), 1: (3, 1, 256), 2: (6, 3, 128), 3: (16, 1, 48)}, 8),
        "sum 144 with the N_f 1 contexts' last frames apart": (
            {0: (1, 2, 256, 0), 1: (1, 2, 256, 1), 2: (2, 1, 128), 3: (2, 1, 128)}, 12),
    }
    for name, (config, frames) in configs.items():
        for latency in (ss.Latency(1, 1), ss.Latency(4, 1), ss.Latency(6, 1), ss.Latency(4, 3)):
            stimulus, result = play(config, frames, latency=latency)
            outcomes = Counter(outcome for decisions in result.decisions for _, outcome in decisions)
            expected = sum(len(packets) for packets in packets_of(result))
            checks.check(f"tready high, {name}, latencies {latency.form} and {latency.port}: nothing cut",
                         set(outcomes) == {"sent"} and kinds(result)["T"] == 0 and kinds(result)["D"] == 0 and
                         expected == outcomes["sent"] and result.max_merge <= ss.MERGE_BEATS,
                         f"{dict(outcomes)}, merge depth {result.max_merge}")



def check_overload(checks):
    try:
        play({k: (1, 1, 256) for k in range(3)}, 2)
        raised = False
    except ss.StimulusError as error:
        raised = "rate rule" in str(error)
    checks.check("three contexts at N_f 1 overflow a merge buffer and are refused", raised)
    try:
        play({0: (16, 1, 8)}, 2)
        raised = False
    except ss.StimulusError as error:
        raised = "at least 16" in str(error)
    checks.check("a sample of one beat, below C = 16, is refused", raised)


def check_stall(checks):
    # A long stall fills the FIFO: packets in flight are truncated, later ones dropped whole
    config = {0: (2, 1, 128), 1: (2, 1, 128), 2: (4, 1, 64), 3: (4, 1, 64)}
    stimulus, result = play(config, 10, tready=lambda clock: int(not 10 <= clock < 400))
    packets = packets_of(result)
    truncated = [p for inst in packets for p in inst if (p["user"] >> ss.TRUNCATED_BIT) & 1]
    counts = kinds(result)
    checks.check("a long stall truncates packets with the flag and counts each once",
                 len(truncated) > 0 and counts["T"] == len(truncated), f"{len(truncated)} flagged, {counts['T']} counted")
    checks.check("a long stall drops samples whole and counts them", counts["D"] > 0 and
                 counts["D"] == sum(1 for d in result.decisions for _, o in d if o == "dropped"), f"{counts['D']} drops")
    beats = {0: 16, 1: 16, 2: 8, 3: 8}
    short = all(len(p["data"]) < beats[inst] and (p["data"][-1] & 0xFFFF) == 8 * beats[inst] - 8
                for inst in range(ss.NUM_INST) for p in packets[inst] if (p["user"] >> ss.TRUNCATED_BIT) & 1)
    checks.check("a truncated packet is shorter than C/8 beats and ends with its last channels", short)
    full = sum(len(p["data"]) for inst in packets for p in inst)
    checks.check("the FIFO never holds more than 32 beats", result.max_fifo <= ss.FIFO_BEATS, f"{result.max_fifo}")
    checks.check("a stalled stream sends fewer beats than formed", full < 10 * (4 * 8 + 2 * 8 + 2 * 8))

    # Each instance's packets stay in sample order, with no gap but the drops
    in_order = True
    for inst in range(ss.NUM_INST):
        sent = [p["sample"] for p in packets[inst]]
        dropped = [s for s, o in result.decisions[inst] if o == "dropped"]
        in_order &= sent == sorted(sent) and sorted(sent + dropped) == list(range(10))
    checks.check("sample order per instance, gaps only where samples were dropped", in_order)


def check_full_fifo(checks):
    # tready low from the start: two packets fit, their last beats hold both reserved places
    stimulus, result = play({0: (4, 1, 64)}, 6, tready=lambda clock: 0)
    decisions = [o for _, o in result.decisions[0]]
    checks.check("with tready low, two held last beats make every later sample drop whole",
                 decisions == ["sent"] * 2 + ["dropped"] * 4 and kinds(result)["D"] == 4, f"{decisions}")
    config = {0: (1, 1, 256)}
    stimulus, result = play(config, 4, tready=lambda clock: 0)
    packets = packets_of(result)[0]
    decisions = [o for _, o in result.decisions[0]]
    checks.check("a stalled packet keeps 24 beats and its last beat, truncated",
                 len(packets) == 1 and len(packets[0]["data"]) == 25 and decisions[0] == "truncated" and
                 (packets[0]["data"][-1] & 0xFFFF) == 248, f"{decisions}")
    checks.check("a full FIFO drops the following samples whole", decisions[1:] == ["dropped"] * 3 and
                 kinds(result)["D"] == 3)

    # Room is taken at the start of the clock: a place left in clock n is free from n + 1
    pattern = lambda clock: 0 if clock < 150 else 1
    _, early = play({0: (1, 1, 256)}, 4, tready=pattern)
    checks.check("beats find room again once the stall ends",
                 [o for _, o in early.decisions[0]][-1] == "sent", f"{early.decisions[0]}")


def single_clock_ready(latency, ready_offset, reserved):
    """Stall with the FIFO filled, form a two-beat sample, and raise tready for one
    clock only, `ready_offset` clocks from the clock in which the merge moves the
    sample's first beat.

    Without `reserved`, instance 0 fills the 24 places below the reserved ones
    and the sample is instance 1's, so the beat accepted is a first beat of
    instance 0. With it, instance 0 holds both its reserved places with two
    two-beat samples, whose first beat has been accepted earlier, so the beat
    accepted is a last beat, and the sample is instance 0's third.
    """
    rng = np.random.default_rng(5)
    builder = ss.StimulusBuilder()
    detector = ss.Detector(builder, rng)
    detector.idle(4, tready=0)
    ready = []

    def present(inst, sample, channels):
        for start in range(0, channels, ss.LANES):
            entries = [(detector.noise_side(), []) for _ in range(ss.NUM_INST)]
            side = entries[inst][0]
            side[ss.COUNT], side[ss.FIRST], side[ss.LAST], side[ss.CUT] = \
                ss.LANES, int(start == 0), int(start + ss.LANES == channels), 0
            side[ss.SAMPLE], side[ss.STREAM], side[ss.SHIFT], side[ss.FLAGS] = sample, 1, 0, 0
            entries[inst] = (side, [(start + lane, 0, 0, 0, 0) for lane in range(ss.LANES)])
            builder.clock(entries, tready=0)

    # Fill the FIFO, accept the first beat of a reserved-place test, and let it settle
    if reserved:
        present(0, 0, 2 * ss.BEAT_CHANNELS)
        present(0, 1, 2 * ss.BEAT_CHANNELS)
        detector.idle(20, tready=0)
        ready.append(len(builder))
    else:
        present(0, 0, 24 * ss.BEAT_CHANNELS)
    detector.idle(40, tready=0)

    # The first beat forms in the sample's second clock
    inst = 0 if reserved else 1
    formed = len(builder) + 1
    present(inst, 7, 2 * ss.BEAT_CHANNELS)
    moved = formed + latency.form
    ready.append(moved + ready_offset)
    detector.idle(moved + 40 - len(builder), tready=0)
    stimulus = builder.build()
    stimulus.tready[ready] = 1
    result = ss.run(stimulus, latency, drain=DRAIN)
    return [outcome for sample, outcome in result.decisions[inst] if sample == 7], result


def check_room_timing(checks):
    for latency in (ss.Latency(), ss.Latency(1, 1, 0, 0), ss.Latency(6, 3, 0, 0)):
        name = f"latencies {latency.form} and {latency.port}"
        same, _ = single_clock_ready(latency, 0, False)
        before, _ = single_clock_ready(latency, -1, False)
        checks.check(f"{name}: a beat accepted in the clock of a move leaves no room for it",
                     same == ["dropped"], f"{same}")
        checks.check(f"{name}: a beat accepted the clock before a move leaves room for it",
                     before == ["sent"], f"{before}")
        same, _ = single_clock_ready(latency, 0, True)
        before, result = single_clock_ready(latency, -1, True)
        checks.check(f"{name}: a last beat accepted in the clock of a first beat's move keeps its reserved place",
                     same == ["dropped"], f"{same}")
        checks.check(f"{name}: a last beat accepted the clock before frees its reserved place",
                     before == ["sent"] and len(result.beats) == 6, f"{before}, {len(result.beats)} beats")


def check_cut(checks):
    # Cuts: in mid-packet, before the first beat forms, and in a frame after the last channel
    config = {0: (4, 1, 64), 1: (2, 1, 128), 2: (4, 2, 64), 3: (4, 1, 64)}
    flags = lambda inst, context: 0b1000
    stimulus, result = play(config, 4, flags=flags, cuts={(1, 0): 30, (1, 1): 3, (2, 2): 20})
    packets = packets_of(result)
    cut = packets[0][-1]
    checks.check("a cut in mid-packet closes it with a zero beat, tlast and the truncated flag",
                 len(packets[0]) == 2 and cut["data"][-1] == 0 and (cut["user"] >> ss.TRUNCATED_BIT) & 1 and
                 (cut["user"] >> ss.INVALID_BIT) & 1 and len(cut["data"]) == 30 // 8 + 1,
                 f"{len(cut['data'])} beats")
    checks.check("a cut packet counts one truncation", kinds(result)["T"] == 1)
    checks.check("a cut before the first beat forms sends and counts nothing",
                 len(packets[1]) == 1 and kinds(result)["D"] == 0 and
                 [o for _, o in result.decisions[1]] == ["sent"], f"{result.decisions[1]}")
    checks.check("a cut after the last channel leaves the packet whole",
                 len(packets[2]) == 1 and all(not (p["user"] >> ss.TRUNCATED_BIT) & 1 for p in packets[2]))

    # A cut one clock before a beat would form, with two beats waiting: every formed beat, then the closing beat
    config = {0: (1, 1, 256), 1: (2, 1, 128), 2: (4, 1, 64), 3: (4, 1, 64)}
    stimulus, result = play(config, 3, cuts={(1, 0): 50})
    packet = packets_of(result)[0][1]
    chans = [packet["data"][index] & 0xFFFF for index in range(len(packet["data"]) - 1)]
    checks.check("a closing beat beside two waiting beats follows all 25 formed beats",
                 result.max_merge_closing == 3 and chans == [8 * index for index in range(25)] and
                 packet["data"][-1] == 0 and kinds(result)["T"] == 1, f"{len(packet['data'])} beats")

    # A cut while stalled: the closing beat takes the reserved place
    stimulus, result = play({0: (1, 1, 256)}, 2, tready=lambda clock: int(clock > 300), cuts={(1, 0): 40})
    outcome = [o for _, o in result.decisions[0]]
    checks.check("a cut of a truncated packet counts one truncation",
                 outcome == ["truncated", "dropped"] and kinds(result)["T"] == 1, f"{outcome}")


def check_saturation_count(checks):
    values = lambda inst, context, chan: (ss.I_MAX, 1, 1 << 37 - 1, -(1 << 37), 5)
    stimulus, result = play({0: (16, 1, 16)}, 2, values=values)
    total = sum(event[3] for event in result.events if event[0] == "S")
    sat_flags = [(user >> ss.STOKES_SAT_BIT) & 1 for _, _, last, user, _ in result.beats if last]
    checks.check("saturated values count 3 per channel here", total == 3 * 16 * 2, f"{total}")
    checks.check("the last beat carries Stokes saturation", sat_flags == [1, 1])


def check_reset(checks):
    rng = np.random.default_rng(3)
    builder = ss.StimulusBuilder()
    detector = ss.Detector(builder, rng)
    detector.idle(10)
    for inst in range(4):
        detector.start(inst, ss.Context(2, 1, 128))
    detector.frames(2, tag, tready=lambda clock: int(clock % 3 == 0))
    detector.reset(3)
    detector.idle(4)
    detector.contexts = [None] * 4
    for inst in range(4):
        detector.start(inst, ss.Context(2, 1, 128))
    detector.frames(2, tag)
    detector.idle(20)
    result = ss.run(builder.build(), drain=DRAIN)
    resets = [event for event in result.events if event[0] == "R"]
    after = [beat for beat in result.beats if beat[0] > resets[0][1]]
    first_after = [beat for beat in after if (beat[3] >> ss.FIRST_BIT) & 1]
    checks.check("a reset clears the stream, which starts again with whole packets",
                 len(resets) == 1 and len(first_after) == 8 and len(after) == 8 * 16, f"{len(after)} beats after")


def main():
    checks = Checks("stokes_stream")
    rng = np.random.default_rng(11)
    check_scaling(checks, rng)
    check_packing(checks)
    check_rate(checks)
    check_overload(checks)
    check_stall(checks)
    check_full_fifo(checks)
    check_room_timing(checks)
    check_cut(checks)
    check_saturation_count(checks)
    check_reset(checks)
    return checks.finish()


if __name__ == "__main__":
    sys.exit(main())
