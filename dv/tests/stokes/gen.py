#!/usr/bin/env python3
"""Stokes output unit stimulus.

Usage: gen.py OUTDIR SEED. Writes OUTDIR/stim.txt, the testbench's input,
and OUTDIR/cases.txt, the list of directed cases.

stim.txt has one line per clock, starting at clock 0, of hexadecimal fields
separated by single spaces:

    rst_n tready CONTEXT0 CONTEXT1 CONTEXT2 CONTEXT3

Each CONTEXT is eight side fields followed by ``count`` channel groups:

    count first last cut sample stream shift flags [i clamp q u v]...

count is 0 to 4 and the groups fill lanes 0 up. i is the 32-bit I sum, clamp
is 1 when I was held at its clamp, and q, u and v are the low 38 bits of the
two's complement sums. flags is {invalid, gap, filter saturation, FFT
saturation} with invalid in bit 3. sample, stream and shift are read only
with first, and flags only with last or cut, so the other clocks carry noise
in them. A cut has count 0. The unit samples line n at the end of clock n.

cases.txt has one line per case:

    case NAME FIRST_CLOCK LAST_CLOCK NODROP TAGGED READY

NODROP is 1 when tready stays high and the unit's load keeps to one beat per
clock, so no packet may be truncated or dropped. READY is 1 when the same
holds but contexts may be cut, so every sample with a formed beat is sent,
a cut one as its formed beats and a closing beat. TAGGED is 1 when every sum
passes the scaling unchanged (shift 0) and names its place: channel c of
sample t of instance k in stream s has I = c, Q = 4 (t mod 8192) + k,
U = -1 - c and V = s. Each case is followed by idle clocks with tready high
in which its packets and counts drain.
"""

import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from cor_model import stokes_stream as ss  # noqa: E402

CASE_GAP = 200
SUM_LIMIT = 1 << 37
I_MAX = ss.I_MAX


def tag(inst, context, chan):
    return (chan, 0, ((context.sample % 8192) << 2) | inst, -1 - chan, context.stream)


def fits(value):
    return -SUM_LIMIT <= value < SUM_LIMIT


class Values:
    """Channel sums at random scales and at the scaling's edges."""

    def __init__(self, rng):
        self.rng = rng

    def random(self, inst, context, chan):
        scale = int(self.rng.choice([8, 16, 20, 28, 34, 37]))
        i = int(self.rng.integers(0, 1 << min(32, scale)))
        clamp = 0
        if self.rng.random() < 0.01:
            i, clamp = I_MAX, 1
        q, u, v = (int(self.rng.integers(-(1 << scale), 1 << scale)) for _ in range(3))
        return (i, clamp, q, u, v)

    def edge(self, inst, context, chan):
        """Ties of each sign, values either side of each saturation, the sums' extremes."""
        shift = context.current_shift
        half = 1 << (shift - 1) if shift else 0
        signed = [0, 1, -1, SUM_LIMIT - 1, -SUM_LIMIT,
                  (32767 << shift) + half - 1, (32767 << shift) + half + (0 if shift else 1),
                  -(32768 << shift) - half + (1 if shift else 0), -(32768 << shift) - half - 1,
                  (32767 << shift) + half + 1, -(32768 << shift) - half - (0 if shift else 2)]
        for k in (-3, -2, -1, 0, 1, 2):
            signed.append((2 * k + 1) * half if shift else k)
        signed = [value for value in signed if fits(value)]
        unsigned = [0, 1, I_MAX - 1, 1 << 31, (65535 << shift) + half - 1, (65535 << shift) + half + 1,
                    (3 << shift) + half, (2 << shift) + half]
        unsigned = [value for value in unsigned if 0 <= value < I_MAX]
        i = int(self.rng.choice(unsigned))
        clamp = 0
        if self.rng.random() < 0.15:
            i, clamp = I_MAX, 1
        q, u, v = (int(self.rng.choice(signed)) for _ in range(3))
        return (i, clamp, q, u, v)


class Stimulus:
    def __init__(self, rng):
        self.rng = rng
        self.builder = ss.StimulusBuilder()
        self.detector = ss.Detector(self.builder, rng)
        self.values = Values(rng)
        self.cases = []

    def case(self, name, nodrop, tagged, body, ready=None):
        first = len(self.builder)
        body()
        last = len(self.builder) - 1
        self.detector.idle(CASE_GAP)
        self.detector.contexts = [None] * ss.NUM_INST
        ready = nodrop if ready is None else ready
        self.cases.append(f"case {name} {first} {last} {int(nodrop)} {int(tagged)} {int(ready)}")
        print(f"gen: case {name}, clocks {first} to {last}", flush=True)

    def start(self, configs, shift=0):
        for inst, config in enumerate(configs):
            if config is not None:
                nf, nt, channels = config[:3]
                phase = config[3] if len(config) > 3 else 0
                self.detector.start(inst, ss.Context(nf, nt, channels, phase=phase, shift=shift))

    def flags(self, inst, context):
        return int(self.rng.integers(0, 16)) if self.rng.random() < 0.3 else 0

    def random_counts(self, insts, samples, channels, values, tready=None):
        """Present samples with any pattern of 0 to 4 channels per clock."""
        remaining = {inst: samples for inst in insts}
        presented = {inst: 0 for inst in insts}
        clock = 0
        while any(remaining.values()):
            entries = []
            for inst in range(ss.NUM_INST):
                context = self.detector.contexts[inst]
                side = self.detector.noise_side()
                if inst not in insts or not remaining[inst]:
                    entries.append((side, []))
                    continue
                count = min(int(self.rng.choice([0, 1, 2, 3, 4, 4])), channels - presented[inst])
                if not count:
                    entries.append((side, []))
                    continue
                side[ss.COUNT] = count
                side[ss.FIRST] = int(presented[inst] == 0)
                side[ss.LAST] = int(presented[inst] + count == channels)
                side[ss.CUT] = 0
                if side[ss.FIRST]:
                    side[ss.SAMPLE] = context.sample
                    side[ss.STREAM] = context.stream
                    side[ss.SHIFT] = 0
                chans = [values(inst, context, presented[inst] + lane) for lane in range(count)]
                presented[inst] += count
                if side[ss.LAST]:
                    side[ss.FLAGS] = self.flags(inst, context)
                    presented[inst] = 0
                    context.sample += 1
                    remaining[inst] -= 1
                entries.append((side, chans))
            self.builder.clock(entries, tready=1 if tready is None else int(tready(clock)))
            clock += 1

    def present(self, inst, channels, values, tready=0):
        """Present one whole sample of a running context, 4 channels per clock."""
        context = self.detector.contexts[inst]
        for start in range(0, channels, ss.LANES):
            entries = [(self.detector.noise_side(), []) for _ in range(ss.NUM_INST)]
            side = entries[inst][0]
            side[ss.COUNT], side[ss.FIRST], side[ss.LAST], side[ss.CUT] = \
                ss.LANES, int(start == 0), int(start + ss.LANES == channels), 0
            if side[ss.FIRST]:
                side[ss.SAMPLE], side[ss.STREAM], side[ss.SHIFT] = context.sample, context.stream, 0
            if side[ss.LAST]:
                side[ss.FLAGS] = self.flags(inst, context)
            entries[inst] = (side, [values(inst, context, start + lane) for lane in range(ss.LANES)])
            if side[ss.LAST]:
                context.sample += 1
            self.builder.clock(entries, tready=tready)

    def single_ready(self, offset, reserved):
        """Stall with the FIFO filled, form a two-beat sample and raise tready for one
        clock, `offset` clocks from the clock in which the unit's merge takes the
        sample's first beat. Without `reserved`, context 0 fills the 24 places below
        the reserved ones and the sample is context 1's. With it, context 2 holds
        both its reserved places, the first beat of its older packet has left, and
        the sample is context 2's third."""
        self.detector.idle(60)
        self.detector.idle(10, tready=0)
        if reserved:
            self.present(2, 2 * ss.BEAT_CHANNELS, tag)
            self.present(2, 2 * ss.BEAT_CHANNELS, tag)
            self.detector.idle(20, tready=0)
            self.detector.idle(1, tready=1)
        else:
            self.present(0, 24 * ss.BEAT_CHANNELS, tag)
        self.detector.idle(40, tready=0)
        moved = len(self.builder) + 1 + ss.Latency().form
        self.present(2 if reserved else 1, 2 * ss.BEAT_CHANNELS, tag)
        for clock in range(len(self.builder), moved + 30):
            self.detector.idle(1, tready=int(clock == moved + offset))


def runs(rng, high, low):
    """A tready pattern of random runs, high for about `high` clocks and low for about `low`."""
    state = {"ready": 1, "left": 0}

    def ready(clock):
        if state["left"] <= 0:
            state["ready"] ^= 1
            mean = high if state["ready"] else low
            state["left"] = int(rng.integers(1, 2 * mean + 1))
        state["left"] -= 1
        return state["ready"]
    return ready


def build(seed):
    rng = np.random.default_rng(seed)
    stim = Stimulus(rng)
    detector = stim.detector
    values = stim.values
    detector.idle(20)

    # Rate limit: N_f 1 and three at N_f 3 (M = 768, 48 + 3 x 16 = 96)
    def rate_nf1_nf3():
        stim.start([(1, 1, 768), (3, 1, 256), (3, 1, 256), (3, 1, 256)])
        detector.frames(6, tag, flags=stim.flags)
    stim.case("rate_nf1_nf3", True, True, rate_nf1_nf3)

    # Rate limit: four at N_f 2 (M = 256, 4 x 24 = 96), mixed N_t
    def rate_nf2():
        stim.start([(2, 1, 128), (2, 2, 128), (2, 1, 128), (2, 3, 128, 1)])
        detector.frames(18, tag, flags=stim.flags)
    stim.case("rate_nf2", True, True, rate_nf2)

    # Four at N_f 4 and M = 4,096, packets of 128 beats
    def rate_nf4_4096():
        stim.start([(4, 1, 1024), (4, 1, 1024), (4, 2, 1024), (4, 1, 1024)])
        detector.frames(3, tag, flags=stim.flags)
    stim.case("rate_nf4_4096", True, True, rate_nf4_4096)

    # N_f 1, 2 and 16 at M = 256 (48 + 24 + 3 + 3), two-beat packets at N_f 16
    def rate_nf16():
        stim.start([(1, 1, 256), (2, 1, 128), (16, 1, 16), (16, 2, 16)])
        detector.frames(12, tag, flags=stim.flags)
    stim.case("rate_nf16", True, True, rate_nf16)

    # Beyond the rule's sum (144 and 192) with last frames apart, so the load stays at one beat per clock
    def beyond_144():
        stim.start([(1, 2, 256, 0), (1, 2, 256, 1), (2, 1, 128), (2, 1, 128)])
        detector.frames(12, tag, flags=stim.flags)
    stim.case("beyond_144", True, True, beyond_144)

    def beyond_192():
        stim.start([(1, 4, 256, 0), (1, 4, 256, 1), (1, 4, 256, 2), (1, 4, 256, 3)])
        detector.frames(12, tag, flags=stim.flags)
    stim.case("beyond_192", True, True, beyond_192)

    # Random sums at shifts 0, 1 and 31, and at any shift, N_f 3, 4, 12 and 16 at M = 768
    def shifts():
        stim.start([(3, 1, 256), (4, 1, 192), (12, 1, 64), (16, 1, 48)],
                   shift=lambda generator: int(generator.choice([0, 1, 31, 31, 0, 1, int(generator.integers(0, 32))])))
        detector.frames(8, values.random, flags=stim.flags)
    stim.case("shifts", True, False, shifts)

    # Ties and values either side of each saturation, clamped I sums
    def edges():
        stim.start([(4, 1, 64), (4, 1, 64), (16, 1, 16), (2, 1, 128)],
                   shift=lambda generator: int(generator.choice([0, 1, 2, 5, 16, 17, 22, 31])))
        detector.frames(24, values.edge, flags=stim.flags)
    stim.case("edges", True, False, edges)

    # Long stalls at the rate limit: truncation, then whole drops
    def stall_long():
        stim.start([(1, 1, 256), (2, 1, 128), (4, 1, 64), (4, 2, 64)],
                   shift=lambda generator: int(generator.integers(0, 32)))
        detector.frames(40, values.random, flags=stim.flags,
                        tready=lambda clock: int(not (10 <= clock < 900 or 1500 <= clock < 1530 or 1700 <= clock < 2300)))
    stim.case("stall_long", False, False, stall_long)

    # Random stalls in runs
    def stall_random():
        stim.start([(2, 1, 384), (3, 1, 256), (6, 2, 128), (12, 1, 64)],
                   shift=lambda generator: int(generator.integers(0, 32)))
        detector.frames(12, values.random, flags=stim.flags, tready=runs(rng, 40, 25))
    stim.case("stall_random", False, False, stall_random)

    # Short random stalls near the room limit
    def stall_short():
        stim.start([(1, 1, 256), (2, 1, 128), (4, 1, 64), (16, 1, 16)])
        detector.frames(24, tag, flags=stim.flags, tready=runs(rng, 6, 3))
    stim.case("stall_short", False, True, stall_short)

    # tready low for long: the FIFO fills and every later sample drops whole
    def full_fifo():
        stim.start([(4, 1, 64), (4, 1, 64), (8, 1, 32), (16, 1, 16)])
        detector.frames(10, tag, flags=stim.flags, tready=lambda clock: int(clock >= 500))
    stim.case("full_fifo", False, True, full_fifo)

    # Cuts in mid-packet, before the first beat, in an idle frame, of a stopped
    # context, then restarts of the cut contexts with their stream count stepped
    def cuts():
        stim.start([(1, 1, 256), (2, 1, 128), (4, 1, 64), (4, 2, 64)])
        detector.frames(4, tag, flags=stim.flags, cuts={(1, 0): 30, (2, 1): 1, (3, 3): 40})
        stim.start([(1, 1, 256), (2, 1, 128), None, (4, 2, 64)])
        detector.frames(4, tag, flags=stim.flags,
                        cuts={(1, 0): int(rng.integers(2, 63)), (2, 1): int(rng.integers(2, 63)), (1, 2): 20})
        detector.frames(1, tag, flags=stim.flags, cuts={(0, 3): 10})
    stim.case("cuts", False, True, cuts, ready=True)

    # Cuts while the stream is stalled: closing beats of truncated packets, a cut after a whole drop
    def cut_stalled():
        stim.start([(1, 1, 256), (2, 1, 128), (4, 1, 64), (4, 1, 64)])
        detector.frames(10, tag, flags=stim.flags, tready=lambda clock: int(clock < 100 or clock > 500),
                        cuts={(1, 0): 51, (3, 1): 20, (5, 2): 50, (8, 3): 60})
    stim.case("cut_stalled", False, True, cut_stalled)

    # Any pattern of 0 to 4 channels per clock, two contexts at a time
    def packer():
        stim.start([(1, 1, 256), (1, 1, 256), None, None])
        stim.random_counts([0, 1], 5, 256, tag)
        stim.start([None, None, (1, 1, 136), (1, 1, 136)])
        stim.random_counts([2, 3], 5, 136, tag, tready=runs(rng, 30, 4))
    stim.case("packer", False, True, packer)

    # Restarts with the stream stalled across them: stream counts and sample numbers
    def restart_stalled():
        stim.start([(1, 1, 256), (2, 1, 128), (4, 1, 64), (4, 1, 64)])
        detector.frames(5, tag, flags=stim.flags, tready=lambda clock: int(clock < 150))
        stim.start([(2, 1, 128), (4, 1, 64), (4, 2, 64), (1, 1, 256)])
        detector.frames(6, tag, flags=stim.flags, tready=lambda clock: int(clock > 200))
    stim.case("restart_stalled", False, True, restart_stalled)

    # Reset in mid-traffic, then every context starts again from stream count 0
    def reset_mid():
        stim.start([(1, 1, 256), (2, 1, 128), (4, 1, 64), (4, 1, 64)],
                   shift=lambda generator: int(generator.integers(0, 32)))
        detector.frames(3, values.random, flags=stim.flags, tready=lambda clock: int(clock % 5 != 2))
        detector.idle(int(rng.integers(3, 40)), tready=0)
        detector.reset(3)
        detector.idle(4)
        stim.start([(1, 1, 256), (2, 1, 128), (4, 1, 64), (4, 1, 64)])
        detector.frames(4, tag, flags=stim.flags)
    stim.case("reset_mid", False, False, reset_mid)

    # A beat or a last beat accepted in the clock before, of and after a move:
    # the place it leaves is free from the next clock
    def room_edge():
        stim.start([(1, 1, 192), (12, 1, 16), (12, 1, 16), None])
        for offset in (-1, 0, 1):
            stim.single_ready(offset, False)
            stim.single_ready(offset, True)
    stim.case("room_edge", False, True, room_edge)

    # Cuts with one saturated value in a formed beat, in the channels after the
    # last formed beat, before the first beat forms, or nowhere: the closing
    # beat's flag and the counts
    def cut_saturation():
        marked = {0: 121, 1: 9, 2: 200, 3: 1}

        def values(inst, context, chan):
            if chan == marked.get(inst):
                return (I_MAX, 1, 0, 0, context.stream)
            return tag(inst, context, chan)
        stim.start([(1, 1, 256), (2, 1, 128), (4, 1, 64), (4, 1, 64)])
        detector.frames(4, values, flags=stim.flags, cuts={(2, 0): 31, (2, 1): 27, (3, 2): 45, (1, 3): 3})
    stim.case("cut_saturation", False, False, cut_saturation, ready=True)

    # A cut at the rate limit one clock before the next beat would have formed,
    # so the closing beat joins two waiting beats in the merge buffer
    def cut_at_limit():
        stim.start([(1, 1, 256), (2, 1, 128), (4, 1, 64), (4, 1, 64)])
        detector.frames(3, tag, flags=stim.flags, cuts={(1, 0): 50})
    stim.case("cut_at_limit", False, True, cut_at_limit, ready=True)

    # A closing beat three clocks after the N_f 4 context's eighth beat, in a
    # frame in which every context sends (M = 512, sum 87): the N_f 1 context
    # holds three beats
    def cut_burst():
        stim.start([(4, 1, 128), (2, 2, 256), (16, 2, 32), (1, 2, 512)])
        detector.frames(3, tag, flags=stim.flags, cuts={(2, 0): 66})
    stim.case("cut_burst", False, True, cut_burst, ready=True)

    # Two contexts cut in consecutive clocks in mid-sample (M = 256, sum 78)
    def cut_pair():
        stim.start([(1, 1, 256), (2, 1, 128), (16, 1, 16), (16, 2, 16)])
        detector.frames(4, tag, flags=stim.flags, cuts={(1, 1): 33, (1, 3): 34})
    stim.case("cut_pair", False, True, cut_pair, ready=True)

    # Cuts of a stream's first sample after one or more beats: the first
    # stream after a reset, and streams whose count has wrapped onto that of
    # an earlier stream with fewer channels
    def cut_first_sample():
        detector.reset(3)
        detector.idle(4)
        stim.start([(2, 1, 128), (16, 1, 16), (8, 1, 32), (4, 1, 64)])
        detector.frames(1, tag, flags=stim.flags, cuts={(0, 0): 5, (0, 3): 9})
        detector.stop(1)
        detector.stop(2)
        detector.idle(40)
        stim.start([(16, 1, 16), None, None, (16, 1, 16)])
        detector.frames(2, tag, flags=stim.flags)
        stim.start([(8, 1, 32), None, None, (8, 1, 32)])
        detector.frames(1, tag, flags=stim.flags)
        detector.idle(40)
        detector.start(0, ss.Context(1, 1, 256, stream=2))
        detector.start(3, ss.Context(1, 1, 256, stream=2))
        detector.frames(1, tag, flags=stim.flags, cuts={(0, 0): 13, (0, 3): 25})
    stim.case("cut_first_sample", False, True, cut_first_sample, ready=True)

    return stim


def main():
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])
    print(f"gen: seed {seed}", flush=True)
    stim = build(seed)
    stimulus = stim.builder.build()

    # Check that the stimulus keeps the detector's promises and the merge buffers' depth
    result = ss.run(stimulus, drain=0)
    print(f"gen: merge buffers reach {result.max_merge} beats, {result.max_merge_closing} with closing beats "
          f"(first at clock {result.deepest_closing[0]}, instance {result.deepest_closing[1]}), "
          f"the FIFO {result.max_fifo}", flush=True)
    (outdir / "stim.txt").write_text(ss.format_stimulus(stimulus))
    (outdir / "cases.txt").write_text("\n".join(stim.cases) + "\n")
    print(f"gen: {stimulus.clocks} clocks, {len(stim.cases)} cases", flush=True)


if __name__ == "__main__":
    main()
