#!/usr/bin/env python3
"""Write the Stokes output unit's stimulus as the detector contexts would present it.

Usage: gen.py OUTDIR SEED. The generator writes OUTDIR/stim.txt and
OUTDIR/cases.txt, and the testbench writes OUTDIR/out.txt.

stim.txt holds one line per clock, clock 0 first, in hexadecimal fields
separated by spaces:

    rst_n tready CONTEXT0 CONTEXT1 CONTEXT2 CONTEXT3

and each CONTEXT is

    count first last cut sample stream shift flags CHANNEL...

with exactly ``count`` (0 to 4) CHANNEL groups, lanes 0 up, each

    i clamp q u v

where i is the 32-bit I sum, clamp its held-at-clamp bit, and q, u and v the
38-bit sums in two's complement (the low 38 bits of the value). flags is
{invalid, gap, filter saturation, FFT saturation}, invalid in bit 3. sample,
stream and shift count only in a clock with first, and flags only in a clock
with last or cut; the generator puts noise in them elsewhere, and the
testbench puts noise in the lanes past the count. A cut line has count 0, and
the context presents no channels in the 16 clocks after it.
Each line is presented in its own clock, so the unit samples line n at the
end of clock n.

cases.txt holds one line per directed case:

    case NAME FIRST_CLOCK LAST_CLOCK NODROP TAGGED READY

NODROP is 1 where tready stays high and the contexts keep the rate rule, so
the specification promises no truncated or dropped packet. READY is 1 where
the same holds but contexts may be cut, so every sample with a formed beat is
sent, a cut one as its formed beats and a closing beat. TAGGED is 1 where
every sum is a tag that passes the scaling unchanged (shift 0, in range):
channel c of sample t of context k in stream s has I = c, Q = 4 (t mod 8192)
+ k, U = -1 - c and V = s. Cases are separated by idle clocks with tready
high, so every case's packets and events have left before the next case
starts.

out.txt, written by the testbench, holds one line per event, in clock order:

    B CLOCK TID TLAST TUSER TDATA   beat accepted (tuser 12 and tdata 128 hex digits)
    S CLOCK INST COUNT              saturated values counted in that clock
    T CLOCK INST                    truncated packet counted
    D CLOCK INST                    sample dropped whole
    R CLOCK                         reset asserted from this clock on

CLOCK is the stimulus line in whose clock the event was seen. The clocks after
the last line continue the count while the testbench drains the unit with
tready high and no input.
"""

import sys
from pathlib import Path

import numpy as np

NUM_INST = 4
LANES = 4
SUM_BITS = 38
SUM_MASK = (1 << SUM_BITS) - 1
I_MAX = (1 << 32) - 1
CASE_GAP = 300


class Context:
    """One detector context: its configuration, stream and sample numbers."""

    def __init__(self, index):
        self.index = index
        self.nf = 1
        self.nt = 1
        self.channels = 256
        self.stream = 0
        self.sample = 0
        self.frame_in_sample = 0
        self.running = False
        self.shift = 0

    def start(self, nf, nt, channels):
        self.nf, self.nt, self.channels = nf, nt, channels
        self.stream = (self.stream + 1) & 0xFF
        self.sample = 0
        self.frame_in_sample = 0
        self.running = True


def channel_counts(nf, channels, frame_clocks):
    """Channels finished per clock of a sample's last frame, as the integrator passes them."""
    counts = [0] * frame_clocks
    for chan in range(channels):
        counts[(chan * nf + nf - 1) // LANES] += 1
    return counts


class Stimulus:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.cases = []
        self.contexts = [Context(k) for k in range(NUM_INST)]

    def noise(self, bits):
        return int(self.rng.integers(0, 1 << bits))

    def idle_context(self):
        return [0, 0, 0, 0, self.noise(32), self.noise(8), self.noise(5), self.noise(4)]

    def line(self, contexts, tready=1, rst=1):
        fields = [rst, tready]
        for entry in contexts:
            fields += entry[0]
            for chan in entry[1]:
                fields += chan
        self.lines.append(" ".join(f"{f & ((1 << 64) - 1):x}" for f in fields))

    def idle(self, clocks, tready=1):
        for _ in range(clocks):
            self.line([(self.idle_context(), []) for _ in range(NUM_INST)], tready)

    def sums(self, context, chan, mode):
        """Sums of one channel: a tag, random values at any scale, or extremes."""
        if mode == "tag":
            return [chan, 0, ((context.sample % 8192) << 2) | context.index, (-1 - chan) & SUM_MASK,
                    context.stream]
        if mode == "extreme":
            i = int(self.rng.choice([I_MAX, I_MAX - 1, 0, 1 << 31, (1 << 16) - 1]))
            clamp = int(i == I_MAX and self.rng.random() < 0.7)
            picks = [(1 << 37) - 1, -(1 << 37), (1 << 31), -(1 << 31), 32767, -32768, 32768, -32769,
                     (32767 << 5) + 16, -(32768 << 5) - 17, 0,
                     # Ties and their neighbours at shifts 5, 16 and 31, which
                     # round away from zero on both signs
                     (100 << 5) + 16, -(100 << 5) - 16, -(100 << 5) - 15, -(100 << 5) - 17,
                     -(1 << 15), -(3 << 16) - (1 << 15), -(3 << 16) - (1 << 15) - 1, (3 << 16) + (1 << 15),
                     -(1 << 30), -(1 << 30) - 1, (1 << 30), -(3 << 30)]
            q, u, v = (int(self.rng.choice(picks)) for _ in range(3))
            return [i, clamp, q & SUM_MASK, u & SUM_MASK, v & SUM_MASK]
        scale = int(self.rng.choice([12, 20, 28, 34, 37]))
        i = self.noise(min(32, scale + 1))
        clamp = 0
        if self.rng.random() < 0.02:
            i, clamp = I_MAX, 1
        q, u, v = (int(self.rng.integers(-(1 << scale), 1 << scale)) for _ in range(3))
        return [i, clamp, q & SUM_MASK, u & SUM_MASK, v & SUM_MASK]

    def run_frames(self, frames, frame_clocks, mode, tready=None, cuts=None, reset_at=None):
        """Play frames in which the running contexts finish samples.

        tready is a function of the clock index in the case, or None for high.
        cuts maps (frame, context) to the clock of that frame at which the
        context stops, after which it stays idle. reset_at names the frame and
        clock at which a reset of 3 clocks ends the frames.
        """
        cuts = cuts or {}
        clock = 0
        for frame in range(frames):
            plans = []
            for context in self.contexts:
                plan = None
                if context.running:
                    context.frame_in_sample += 1
                    if context.frame_in_sample == context.nt:
                        context.frame_in_sample = 0
                        plan = channel_counts(context.nf, context.channels, frame_clocks)
                        if mode == "tag":
                            context.shift = 0
                        else:
                            context.shift = int(self.rng.integers(0, 32)) if mode == "random" else \
                                int(self.rng.choice([0, 31, 5, 16]))
                plans.append(plan)
            next_chan = [0] * NUM_INST
            flags = [self.noise(4) if self.rng.random() < 0.3 else 0 for _ in range(NUM_INST)]
            for step in range(frame_clocks):
                if reset_at == (frame, step):
                    self.reset(3)
                    return
                entries = []
                for context, plan in zip(self.contexts, plans):
                    cut_at = cuts.get((frame, context.index))
                    if cut_at is not None and step == cut_at:
                        side = self.idle_context()
                        side[3] = 1
                        side[7] = flags[context.index]
                        entries.append((side, []))
                        context.running = False
                        plans[context.index] = None
                        continue
                    if plan is None or plan[step] == 0 or not context.running:
                        entries.append((self.idle_context(), []))
                        continue
                    count = plan[step]
                    first = next_chan[context.index] == 0
                    last = next_chan[context.index] + count == context.channels
                    side = self.idle_context()
                    side[0:4] = [count, int(first), int(last), 0]
                    if first:
                        side[4:7] = [context.sample, context.stream, context.shift]
                    if last:
                        side[7] = flags[context.index]
                    chans = [self.sums(context, next_chan[context.index] + lane, mode) for lane in range(count)]
                    next_chan[context.index] += count
                    if last:
                        context.sample += 1
                    entries.append((side, chans))
                self.line(entries, 1 if tready is None else tready(clock))
                clock += 1

    def case(self, name, nodrop, tagged, body, ready=None):
        first = len(self.lines)
        body()
        last = len(self.lines) - 1
        ready = nodrop if ready is None else ready
        self.cases.append(f"case {name} {first} {last} {int(nodrop)} {int(tagged)} {int(ready)}")
        self.idle(CASE_GAP)
        for context in self.contexts:
            context.running = False
        print(f"gen: case {name}, clocks {first} to {last}", flush=True)

    def start(self, configs):
        for context, config in zip(self.contexts, configs):
            if config is not None:
                context.start(*config)

    def random_counts(self, contexts, samples, channels, mode):
        """Present samples with counts of 0 to 4 per clock in any pattern."""
        remaining = {k: samples for k in contexts}
        next_chan = {k: 0 for k in contexts}
        for k in contexts:
            self.contexts[k].start(1, 1, channels)
        while any(remaining.values()):
            entries = []
            for context in self.contexts:
                k = context.index
                if k not in contexts or remaining[k] == 0:
                    entries.append((self.idle_context(), []))
                    continue
                count = int(self.rng.choice([0, 1, 2, 3, 4, 4, 3]))
                count = min(count, channels - next_chan[k])
                if count == 0:
                    entries.append((self.idle_context(), []))
                    continue
                first = next_chan[k] == 0
                last = next_chan[k] + count == channels
                side = self.idle_context()
                side[0:4] = [count, int(first), int(last), 0]
                if first:
                    side[4:7] = [context.sample, context.stream, 0]
                if last:
                    side[7] = self.noise(4)
                chans = [self.sums(context, next_chan[k] + lane, mode) for lane in range(count)]
                next_chan[k] += count
                if last:
                    next_chan[k] = 0
                    context.sample += 1
                    remaining[k] -= 1
                entries.append((side, chans))
            self.line(entries)

    def reset(self, clocks):
        for _ in range(clocks):
            self.line([(self.idle_context(), []) for _ in range(NUM_INST)], tready=int(self.rng.integers(0, 2)),
                      rst=0)
        for context in self.contexts:
            context.stream = 0
            context.running = False


def main():
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])
    rng = np.random.default_rng(seed)
    stim = Stimulus(rng)
    print(f"gen: seed {seed}", flush=True)
    stim.idle(20)

    # Rate limit: N_f = 1 beside three contexts at N_f = 3 (M = 768, 48 + 3 x 16)
    def rate_mixed():
        stim.start([(1, 1, 768), (3, 1, 256), (3, 1, 256), (3, 1, 256)])
        stim.run_frames(10, 192, "tag")
    stim.case("rate_nf1_nf3", True, True, rate_mixed)

    # Rate limit: four contexts at N_f = 2 (M = 256, 4 x 24)
    def rate_nf2():
        stim.start([(2, 1, 128), (2, 2, 128), (2, 1, 128), (2, 3, 128)])
        stim.run_frames(24, 64, "tag")
    stim.case("rate_nf2", True, True, rate_nf2)

    # Four contexts at N_f = 4 and M = 4,096 (4 x 12), packets of 128 beats
    def rate_4096():
        stim.start([(4, 1, 1024), (4, 1, 1024), (4, 2, 1024), (4, 1, 1024)])
        stim.run_frames(3, 1024, "tag")
    stim.case("rate_nf4_4096", True, True, rate_4096)

    # Mixed N_f under the limit (M = 768, 48 + 24 + 8 + 12)
    def rate_mix():
        stim.start([(1, 1, 768), (2, 2, 384), (6, 1, 128), (4, 1, 192)])
        stim.run_frames(8, 192, "tag")
    stim.case("rate_mix", True, True, rate_mix)

    # Full-scale and clamped sums at shifts 0, 5, 16 and 31, tready high
    def extremes():
        stim.start([(4, 1, 64), (4, 1, 64), (4, 1, 64), (4, 1, 64)])
        stim.run_frames(12, 64, "extreme")
    stim.case("extremes", True, False, extremes)

    # Long stalls at the rate limit, random sums and shifts
    def stall_long():
        stim.start([(1, 1, 256), (2, 1, 128), (4, 1, 64), (4, 2, 64)])
        stim.run_frames(60, 64, "random", tready=lambda clock: int(not (300 <= clock < 1900 or 2600 <= clock < 3400)))
    stim.case("stall_long", False, False, stall_long)

    # Random stalls, tready high about half the time in runs
    def stall_random():
        state = {"ready": 1}

        def ready(clock):
            if rng.random() < 0.15:
                state["ready"] = int(rng.random() < 0.55)
            return state["ready"]
        stim.start([(2, 1, 384), (3, 1, 256), (6, 2, 128), (12, 1, 64)])
        stim.run_frames(14, 192, "random", tready=ready)
    stim.case("stall_random", False, False, stall_random)

    # Cuts in mid-packet, before the first beat is formed, after the last
    # channel, and of a context that was idle, then restarts of the cut contexts
    def cuts():
        stim.start([(1, 1, 256), (2, 1, 128), (4, 1, 64), (4, 2, 64)])
        stim.run_frames(6, 64, "tag", cuts={(2, 0): 30, (3, 1): 1, (4, 2): 0, (4, 3): 40})
        stim.start([(1, 1, 256), (2, 1, 128), (4, 1, 64), None])
        stim.run_frames(4, 64, "tag", cuts={(1, 0): int(rng.integers(2, 63)), (2, 1): int(rng.integers(2, 63))})
        stim.run_frames(1, 64, "tag", cuts={(0, 3): 10})
    stim.case("cuts", False, True, cuts, ready=True)

    # Cuts at the rate limit while beats of the cut packet wait in the merge
    # buffer, so the closing beat must queue behind them
    def cut_buffer_full():
        stim.start([(1, 1, 256), (2, 1, 128), (4, 1, 64), (4, 1, 64)])
        stim.run_frames(4, 64, "tag", cuts={(2, 0): 50})
        stim.start([(1, 1, 256), (2, 1, 128), (4, 1, 64), (4, 1, 64)])
        stim.run_frames(4, 64, "tag", cuts={(1, 0): int(rng.integers(20, 63)), (2, 1): int(rng.integers(8, 63)),
                                             (3, 2): int(rng.integers(8, 63)), (3, 3): int(rng.integers(8, 63))})
    stim.case("cut_buffer_full", False, True, cut_buffer_full, ready=True)

    # A cut while the stream is stalled, so its packet is truncated or dropped whole
    def cut_stalled():
        stim.start([(1, 1, 256), (2, 1, 128), (4, 1, 64), (4, 1, 64)])
        stim.run_frames(10, 64, "tag", tready=lambda clock: int(clock < 100 or clock > 500),
                        cuts={(6, 0): 33, (7, 1): 20, (8, 2): 50})
    stim.case("cut_stalled", False, True, cut_stalled)

    # Any count pattern of 0 to 4 channels per clock, two contexts at a time
    def packer():
        stim.random_counts([0, 1], 6, 256, "tag")
        stim.random_counts([2, 3], 6, 128, "tag")
    stim.case("packer", False, True, packer)

    # Reset in mid-traffic, then the contexts start again from stream 0
    def reset_mid():
        stim.start([(1, 1, 256), (2, 1, 128), (4, 1, 64), (4, 1, 64)])
        stim.run_frames(6, 64, "random", tready=lambda clock: int(clock % 7 != 3),
                        reset_at=(5, int(rng.integers(10, 60))))
        stim.idle(2)
        stim.start([(1, 1, 256), (2, 1, 128), (4, 1, 64), (4, 1, 64)])
        stim.run_frames(6, 64, "tag")
    stim.case("reset_mid", False, False, reset_mid)

    (outdir / "stim.txt").write_text("\n".join(stim.lines) + "\n")
    (outdir / "cases.txt").write_text("\n".join(stim.cases) + "\n")
    print(f"gen: {len(stim.lines)} clocks, {len(stim.cases)} cases", flush=True)


if __name__ == "__main__":
    main()
