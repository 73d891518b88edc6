"""Stokes output stream: scaling, packing, merge, FIFO and flow control."""

from collections import deque
from dataclasses import dataclass, field

import numpy as np

from . import stokes

NUM_INST = 4
LANES = 4
BEAT_CHANNELS = 8
MERGE_BEATS = 4
FIFO_BEATS = 32
RESERVED_PER_INST = 2
GENERAL_BEATS = FIFO_BEATS - NUM_INST * RESERVED_PER_INST
SUM_MASK = (1 << stokes.SUM_W) - 1
VALUE_MASK = (1 << stokes.OUT_W) - 1
I_MAX = stokes.I_SUM_CLAMP

# Side fields of one context in one clock
SIDE_FIELDS = ("count", "first", "last", "cut", "sample", "stream", "shift", "flags")
COUNT, FIRST, LAST, CUT, SAMPLE, STREAM, SHIFT, FLAGS = range(len(SIDE_FIELDS))

# Channel fields: I sum, its held-at-clamp bit, and the 38-bit Q, U and V sums
CHAN_FIELDS = ("i", "clamp", "q", "u", "v")

# tuser fields
SAMPLE_BITS = 32
STREAM_SHIFT = 32
FIRST_BIT = 40
INVALID_BIT = 41
GAP_BIT = 42
PFB_SAT_BIT = 43
FFT_SAT_BIT = 44
STOKES_SAT_BIT = 45
TRUNCATED_BIT = 46

# Frame flags as the detector gives them: {invalid, gap, filter saturation, FFT saturation}
FLAG_INVALID = 8
FLAG_GAP = 4
FLAG_PFB_SAT = 2
FLAG_FFT_SAT = 1


class StimulusError(ValueError):
    """The input breaks a promise of the detector, so the unit's behaviour is not defined."""


@dataclass
class Latency:
    """Pipeline latencies in clocks.

    These are the design's and not rules of the stream, which leaves them
    free. Only the port latency has a floor in the stream's rules, because
    a beat can be offered from the clock after its move at the earliest.

    form: from the clock whose input completes a beat (or carries a cut) to
        the first clock in which the merge can move the beat.
    port: from the clock in which the merge moves a beat to the first clock
        in which it can be on the port, 1 or more.
    saturation: from the clock of the input to its saturated-value count.
    event: from the clock in which the merge moves a beat to the truncation
        or drop count that the move causes.

    The defaults are measured on the unit's RTL, whose port is registered,
    against the unit test's output: every beat and count up to the case
    cut_at_limit matches at these values, and at no other with form 1 to 6,
    port 1 to 3, saturation 3 to 6 and event 0 to 4.
    """

    form: int = 4
    port: int = 1
    saturation: int = 4
    event: int = 1

    def __post_init__(self):
        if self.form < 1 or self.port < 1 or self.saturation < 0 or self.event < 0:
            raise ValueError(f"latencies out of range: {self}")


@dataclass
class Stimulus:
    """Input of the unit, one row per clock.

    rst_n, tready: (clocks,) arrays.
    side: (clocks, NUM_INST, 8) int64 of SIDE_FIELDS.
    chans: (lanes, 5) int64 of CHAN_FIELDS, every valid lane of every clock in
        order of clock, context and lane; Q, U and V as 38-bit fields.
    """

    rst_n: np.ndarray
    tready: np.ndarray
    side: np.ndarray
    chans: np.ndarray

    @property
    def clocks(self):
        return int(self.rst_n.shape[0])


class StimulusBuilder:
    """Collects the unit's input clock by clock."""

    def __init__(self):
        self.rst_n = []
        self.tready = []
        self.side = []
        self.chans = []

    def clock(self, contexts, tready=1, rst_n=1):
        """Add one clock; contexts is a list of NUM_INST (side, chans) pairs."""
        sides = []
        for side, chans in contexts:
            if side[COUNT] != len(chans):
                raise StimulusError(f"clock {len(self.rst_n)}: count {side[COUNT]} with {len(chans)} channels")
            sides.append(side)
            for chan in chans:
                self.chans.append([chan[0], chan[1], chan[2] & SUM_MASK, chan[3] & SUM_MASK, chan[4] & SUM_MASK])
        self.rst_n.append(rst_n)
        self.tready.append(tready)
        self.side.append(sides)

    def __len__(self):
        return len(self.rst_n)

    def build(self):
        return Stimulus(
            rst_n=np.asarray(self.rst_n, dtype=np.int64),
            tready=np.asarray(self.tready, dtype=np.int64),
            side=np.asarray(self.side, dtype=np.int64).reshape(-1, NUM_INST, len(SIDE_FIELDS)),
            chans=np.asarray(self.chans, dtype=np.int64).reshape(-1, len(CHAN_FIELDS)),
        )


def format_stimulus(stimulus):
    """The testbench's stimulus text: per clock rst_n, tready, then per context
    its side fields and its count of channel groups, in hexadecimal."""
    lines = []
    position = 0
    for clock in range(stimulus.clocks):
        fields = [int(stimulus.rst_n[clock]), int(stimulus.tready[clock])]
        for inst in range(NUM_INST):
            side = stimulus.side[clock, inst]
            fields += [int(value) for value in side]
            count = int(side[COUNT])
            for lane in stimulus.chans[position:position + count]:
                fields += [int(value) for value in lane]
            position += count
        lines.append(" ".join(f"{value & ((1 << 64) - 1):x}" for value in fields))
    return "\n".join(lines) + "\n"


def parse_stimulus(text):
    """Read the testbench's stimulus text back into a Stimulus."""
    rst_n, tready, sides, chans = [], [], [], []
    for number, line in enumerate(text.split("\n"), 1):
        if not line.strip():
            continue
        try:
            fields = [int(word, 16) for word in line.split()]
        except ValueError:
            raise StimulusError(f"stimulus line {number}: unparsed field") from None
        rst_n.append(fields[0] & 1)
        tready.append(fields[1] & 1)
        position = 2
        row = []
        for inst in range(NUM_INST):
            side = fields[position:position + len(SIDE_FIELDS)]
            if len(side) != len(SIDE_FIELDS):
                raise StimulusError(f"stimulus line {number}: context {inst} is short")
            position += len(SIDE_FIELDS)
            count = side[COUNT]
            if count > LANES:
                raise StimulusError(f"stimulus line {number}: count {count}")
            group = fields[position:position + len(CHAN_FIELDS) * count]
            if len(group) != len(CHAN_FIELDS) * count:
                raise StimulusError(f"stimulus line {number}: context {inst} has too few channel fields")
            position += len(CHAN_FIELDS) * count
            for lane in range(count):
                chans.append(group[len(CHAN_FIELDS) * lane:len(CHAN_FIELDS) * (lane + 1)])
            row.append(side)
        if position != len(fields):
            raise StimulusError(f"stimulus line {number}: {len(fields) - position} fields left over")
        sides.append(row)
    return Stimulus(
        rst_n=np.asarray(rst_n, dtype=np.int64),
        tready=np.asarray(tready, dtype=np.int64),
        side=np.asarray(sides, dtype=np.int64).reshape(-1, NUM_INST, len(SIDE_FIELDS)),
        chans=np.asarray(chans, dtype=np.int64).reshape(-1, len(CHAN_FIELDS)),
    )


def scale_channels(chans, shifts):
    """Scale every channel with its sample's shift.

    Arguments:
        chans: (lanes, 5) int64 of CHAN_FIELDS.
        shifts: (lanes,) Stokes shift of each lane's sample.

    Returns:
        (words, saturated): the 64-bit {V, U, Q, I} word of each channel as
        uint64, and a (lanes, 4) bool array of the saturated values in the
        order I, Q, U, V.
    """
    chans = np.asarray(chans, dtype=np.int64).reshape(-1, len(CHAN_FIELDS))
    shifts = np.asarray(shifts, dtype=np.int64)
    values = np.zeros((chans.shape[0], 4), dtype=np.int64)
    saturated = np.zeros((chans.shape[0], 4), dtype=bool)
    sums = np.stack([chans[:, 0],
                     stokes.signed(chans[:, 2], stokes.SUM_W),
                     stokes.signed(chans[:, 3], stokes.SUM_W),
                     stokes.signed(chans[:, 4], stokes.SUM_W)], axis=1)

    # Scale each group of lanes that shares a shift
    for shift in np.unique(shifts):
        rows = shifts == shift
        # The clamp bit says whether I was held, since a sum can also equal 2^32 - 1
        rounded = stokes.round_away(sums[rows, 0], int(shift))
        values[rows, 0] = np.minimum(rounded, VALUE_MASK)
        saturated[rows, 0] = (rounded > VALUE_MASK) | (chans[rows, 1] != 0)
        out, sat = stokes.scale_output(sums[rows, 1:], int(shift), signed_sum=True)
        values[rows, 1:] = out
        saturated[rows, 1:] = sat

    # Pack {V, U, Q, I}, I lowest
    fields = (values & VALUE_MASK).astype(np.uint64)
    words = fields[:, 0] | (fields[:, 1] << np.uint64(16)) | (fields[:, 2] << np.uint64(32)) | \
        (fields[:, 3] << np.uint64(48))
    return words, saturated


def flag_bits(flags):
    """tuser bits 41 to 44 of the detector's frame flags."""
    bits = 0
    for mask, bit in ((FLAG_INVALID, INVALID_BIT), (FLAG_GAP, GAP_BIT), (FLAG_PFB_SAT, PFB_SAT_BIT),
                      (FLAG_FFT_SAT, FFT_SAT_BIT)):
        if flags & mask:
            bits |= 1 << bit
    return bits


@dataclass
class Beat:
    """A formed beat in its instance's merge buffer."""

    inst: int
    ready: int
    data: int
    user: int
    first: bool
    last: bool
    closing: bool = False
    sample: int = 0
    index: int = 0


@dataclass
class Placed:
    """A beat in the FIFO."""

    inst: int
    written: int
    data: int
    user: int
    last: bool
    sample: int
    index: int


@dataclass
class Result:
    """Everything the unit does in a run.

    beats: (clock, tid, tlast, tuser, tdata) of every accepted beat.
    events: ('S', clock, inst, count), ('T', clock, inst), ('D', clock, inst)
        and ('R', clock), sorted by clock.
    decisions: per instance, (sample, outcome) for every sample with a formed
        beat, outcome 'sent', 'truncated', 'cut' or 'dropped'.
    """

    beats: list = field(default_factory=list)
    events: list = field(default_factory=list)
    decisions: list = field(default_factory=lambda: [[] for _ in range(NUM_INST)])
    max_merge: int = 0
    max_merge_closing: int = 0
    deepest_closing: tuple = ()
    max_fifo: int = 0
    left: int = 0


class _Open:
    """A sample whose channels are being presented."""

    def __init__(self, sample, stream, shift):
        self.sample = sample
        self.stream = stream
        self.shift = shift
        self.words = []
        self.beats = 0
        self.saturated = False


def lane_shifts(stimulus):
    """Shift of the sample that each valid lane belongs to, and the lane offsets per clock."""
    counts = stimulus.side[:, :, COUNT]
    offsets = np.zeros(counts.size + 1, dtype=np.int64)
    np.cumsum(counts.reshape(-1), out=offsets[1:])
    if offsets[-1] != stimulus.chans.shape[0]:
        raise StimulusError(f"{offsets[-1]} lanes counted, {stimulus.chans.shape[0]} given")
    shifts = np.zeros(stimulus.chans.shape[0], dtype=np.int64)
    current = [0] * NUM_INST
    first_rows = np.argwhere(stimulus.side[:, :, FIRST] != 0)
    busy = np.argwhere(counts != 0)

    # Hold each context's shift from its first clock on
    marks = sorted([(int(c), int(k), 0) for c, k in first_rows] + [(int(c), int(k), 1) for c, k in busy])
    for clock, inst, kind in marks:
        if kind == 0:
            current[inst] = int(stimulus.side[clock, inst, SHIFT])
        else:
            start = offsets[clock * NUM_INST + inst]
            shifts[start:start + counts[clock, inst]] = current[inst]
    return shifts, offsets


def run(stimulus, latency=None, drain=0):
    """Play the stimulus and `drain` further clocks of tready high and no input.

    The room test counts every beat in the FIFO at the start of the clock,
    last beats included, against the 24 places below the reserved ones, so
    a beat accepted in a clock frees its place from the next clock. The
    reserved places that an instance holds are taken at the start of the
    clock as well: a packet holds one from its first beat's move, and its
    last or closing beat gives it back in the clock after it is accepted.

    Returns a Result. Raises StimulusError when the input breaks the
    detector's promises or overflows a merge buffer, which the rate rule
    rules out.
    """
    latency = latency or Latency()
    shifts, offsets = lane_shifts(stimulus)
    words, saturated = scale_channels(stimulus.chans, shifts)
    lane_sat = saturated.sum(axis=1)
    total = stimulus.clocks + drain
    result = Result()

    def reset_state():
        return {
            "open": [None] * NUM_INST,
            "merge": [deque() for _ in range(NUM_INST)],
            "packet": [None] * NUM_INST,
            "fifo": deque(),
            "held": [0] * NUM_INST,
            "last_moved": NUM_INST - 1,
            "events": [],
        }

    # The testbench holds reset before the first clock
    state = reset_state()
    in_reset = True
    for clock in range(total):
        inside = clock < stimulus.clocks
        rst_n = int(stimulus.rst_n[clock]) if inside else 1
        tready = int(stimulus.tready[clock]) if inside else 1

        # Clear every pipeline and buffer in reset
        if not rst_n:
            if not in_reset:
                result.events.append(("R", clock))
            in_reset = True
            state = reset_state()
            continue
        in_reset = False

        # Emit the counts that fall due in this clock
        due = [event for event in state["events"] if event[1] == clock]
        if due:
            state["events"] = [event for event in state["events"] if event[1] != clock]
            result.events.extend(due)

        # Check the merge buffers against their depth
        for inst in range(NUM_INST):
            present = [beat for beat in state["merge"][inst] if beat.ready <= clock]
            waiting = sum(1 for beat in present if not beat.closing)
            result.max_merge = max(result.max_merge, waiting)
            if len(present) > result.max_merge_closing:
                result.max_merge_closing = len(present)
                result.deepest_closing = (clock, inst)
            if waiting > MERGE_BEATS:
                raise StimulusError(f"clock {clock}: merge buffer of instance {inst} holds {waiting} beats, "
                                    f"so the rate rule is broken")

        # Take the FIFO's occupancy and the held reserved places at the start of the clock
        fifo = state["fifo"]
        occupancy, held = len(fifo), list(state["held"])

        # Send the FIFO's head once it has reached the port
        if fifo and tready and fifo[0].written + latency.port <= clock:
            head = fifo.popleft()
            if head.last:
                state["held"][head.inst] -= 1
            result.beats.append((clock, head.inst, int(head.last), head.user, head.data))

        # Move one beat in round-robin order from the instance after the last one moved
        for step in range(1, NUM_INST + 1):
            inst = (state["last_moved"] + step) % NUM_INST
            queue = state["merge"][inst]
            if queue and queue[0].ready <= clock:
                beat = queue.popleft()
                state["last_moved"] = inst
                _move(state, result, beat, clock, occupancy, held, latency)
                break
        result.max_fifo = max(result.max_fifo, len(fifo))
        if len(fifo) > FIFO_BEATS:
            raise AssertionError(f"clock {clock}: FIFO holds {len(fifo)} beats")

        # Take this clock's input
        if inside:
            _take_input(state, stimulus, clock, offsets, words, lane_sat, latency)

    # Count what was left
    result.left = len(state["fifo"]) + sum(len(queue) for queue in state["merge"])
    result.events.sort(key=lambda event: (event[1], event[0], event[2] if len(event) > 2 else 0))
    return result


def _move(state, result, beat, clock, occupancy, held, latency):
    """Test a beat for room and place it in the FIFO or drop it."""
    inst = beat.inst
    packet = state["packet"]
    decisions = result.decisions[inst]

    def place(user, last):
        state["fifo"].append(Placed(inst, clock, 0 if beat.closing else beat.data, user, last, beat.sample,
                                    beat.index))
        if last and not 1 <= state["held"][inst] <= RESERVED_PER_INST:
            raise AssertionError(f"clock {clock}: last beat of instance {inst} with {state['held'][inst]} "
                                 f"reserved places held")

    def event(kind):
        state["events"].append((kind, clock + latency.event, inst))

    # First beat: room below the reserved places and a free reserved place
    if beat.first:
        if occupancy < GENERAL_BEATS and held[inst] < RESERVED_PER_INST:
            packet[inst] = "sending"
            state["held"][inst] += 1
            place(beat.user, beat.last)
            if beat.last:
                packet[inst] = None
                decisions.append((beat.sample, "sent"))
        else:
            event("D")
            packet[inst] = "dropped"
            decisions.append((beat.sample, "dropped"))
            if beat.last:
                packet[inst] = None
        return

    mode = packet[inst]
    if mode is None:
        raise AssertionError(f"clock {clock}: beat of instance {inst} outside a packet")

    # Beats of a sample dropped whole
    if mode == "dropped":
        if beat.last:
            packet[inst] = None
        return

    # Last or closing beat: the reserved place
    if beat.last:
        truncated = mode == "truncated" or beat.closing
        user = beat.user | (1 << TRUNCATED_BIT if truncated else 0)
        place(user, True)
        if truncated:
            event("T")
        decisions.append((beat.sample, "cut" if beat.closing else ("truncated" if truncated else "sent")))
        packet[inst] = None
        return

    # Later beat: room below the reserved places, until truncation has begun
    if mode == "sending" and occupancy < GENERAL_BEATS:
        place(beat.user, False)
    else:
        packet[inst] = "truncated"


def _take_input(state, stimulus, clock, offsets, words, lane_sat, latency):
    """Scale and pack one clock's channels, form beats and closing beats."""
    for inst in range(NUM_INST):
        side = stimulus.side[clock, inst]
        count = int(side[COUNT])
        first, last, cut = bool(side[FIRST]), bool(side[LAST]), bool(side[CUT])
        opened = state["open"][inst]

        if cut:
            if count or first or last:
                raise StimulusError(f"clock {clock}: context {inst} cut with channels")

            # Close a started packet whose last beat has not been formed
            if opened is not None and opened.beats:
                flags = flag_bits(int(side[FLAGS])) | (1 << STOKES_SAT_BIT if opened.saturated else 0)
                state["merge"][inst].append(Beat(inst, clock + latency.form, 0, flags, False, True, True,
                                                 opened.sample, opened.beats))
            state["open"][inst] = None
            continue
        if not count:
            if first or last:
                raise StimulusError(f"clock {clock}: context {inst} marks first or last without channels")
            continue

        if first:
            if opened is not None:
                raise StimulusError(f"clock {clock}: context {inst} starts a sample inside sample {opened.sample}")
            opened = _Open(int(side[SAMPLE]), int(side[STREAM]) & 0xFF, int(side[SHIFT]))
            state["open"][inst] = opened
        elif opened is None:
            raise StimulusError(f"clock {clock}: context {inst} presents channels outside a sample")

        # Scale, count saturated values and pack
        start = offsets[clock * NUM_INST + inst]
        count_sat = int(lane_sat[start:start + count].sum())
        if count_sat:
            state["events"].append(("S", clock + latency.saturation, inst, count_sat))
            opened.saturated = True
        for lane in range(count):
            opened.words.append(int(words[start + lane]))
            if len(opened.words) == BEAT_CHANNELS:
                beat_last = last and lane == count - 1
                _form(state, inst, opened, clock, latency, beat_last, int(side[FLAGS]))
        if last:
            if opened.words:
                raise StimulusError(f"clock {clock}: context {inst} sample {opened.sample} ends inside a beat")
            state["open"][inst] = None


def _form(state, inst, opened, clock, latency, last, flags):
    """Form a beat of 8 channels and put it in the merge buffer."""
    data = 0
    for slot, word in enumerate(opened.words):
        data |= word << (64 * slot)
    opened.words = []
    first = opened.beats == 0
    if first and last:
        raise StimulusError(f"clock {clock}: context {inst} sample {opened.sample} has 8 channels, "
                            f"and C = M / N_f is at least 16")
    user = 0
    if first:
        user |= (opened.sample & ((1 << SAMPLE_BITS) - 1)) | (opened.stream << STREAM_SHIFT) | (1 << FIRST_BIT)
    if last:
        user |= flag_bits(flags) | (1 << STOKES_SAT_BIT if opened.saturated else 0)
    state["merge"][inst].append(Beat(inst, clock + latency.form, data, user, first, last, False, opened.sample,
                                     opened.beats))
    opened.beats += 1


def last_frame_counts(nf, channels):
    """Channels finished in each clock of a sample's last frame, 4/N_f per clock."""
    frame_clocks = channels * nf // LANES
    counts = [0] * frame_clocks
    for chan in range(channels):
        counts[(chan * nf + nf - 1) // LANES] += 1
    return counts


@dataclass
class Context:
    """A detector context in full Stokes as the unit sees it."""

    nf: int
    nt: int
    channels: int
    phase: int = 0
    stream: object = None
    sample: int = 0
    shift: object = 0
    current_shift: int = 0


class Detector:
    """Presents the contexts' finished samples frame by frame, as the integrator passes them."""

    def __init__(self, builder, rng):
        self.builder = builder
        self.rng = rng
        self.contexts = [None] * NUM_INST
        self.streams = [0] * NUM_INST
        self.frame = 0

    def noise_side(self):
        # Fields that count only with first, last or cut carry noise elsewhere
        return [0, 0, 0, 0, int(self.rng.integers(0, 1 << 32)), int(self.rng.integers(0, 256)),
                int(self.rng.integers(0, 32)), int(self.rng.integers(0, 16))]

    def idle(self, clocks, tready=1):
        for _ in range(clocks):
            self.builder.clock([(self.noise_side(), []) for _ in range(NUM_INST)], tready=tready)

    def reset(self, clocks):
        for _ in range(clocks):
            self.builder.clock([(self.noise_side(), []) for _ in range(NUM_INST)],
                               tready=int(self.rng.integers(0, 2)), rst_n=0)
        self.contexts = [None] * NUM_INST
        self.streams = [0] * NUM_INST

    def start(self, inst, context):
        """Start or restart a context's stream, which steps its stream count unless the context gives one."""
        if context.stream is None:
            self.streams[inst] = (self.streams[inst] + 1) & 0xFF
        else:
            self.streams[inst] = context.stream & 0xFF
        context.stream = self.streams[inst]
        self.contexts[inst] = context

    def stop(self, inst):
        self.contexts[inst] = None

    def pick_shift(self, context):
        if context is None:
            return 0
        return int(context.shift(self.rng)) if callable(context.shift) else int(context.shift)

    def frames(self, count, values, tready=None, flags=None, cuts=None):
        """Play `count` frames of M/4 clocks.

        values(inst, context, chan) gives (i, clamp, q, u, v) of a channel.
        tready(clock) is the ready pattern by clock of the call, high if None.
        flags(inst, context) gives a sample's frame flags, 0 if None.
        cuts maps (frame of the call, inst) to the clock of the frame at which
        the context stops or faults, after which it is idle.
        """
        cuts = cuts or {}
        active = [context for context in self.contexts if context is not None]
        if not active:
            raise ValueError("no context is running")
        frame_clocks = {context.nf * context.channels // LANES for context in active}
        if len(frame_clocks) != 1:
            raise ValueError(f"contexts disagree on M: frames of {sorted(frame_clocks)} clocks")
        frame_clocks = frame_clocks.pop()
        clock = 0
        for frame in range(count):
            plans = [None] * NUM_INST
            for inst, context in enumerate(self.contexts):
                if context is not None and (self.frame + context.phase) % context.nt == context.nt - 1:
                    plans[inst] = last_frame_counts(context.nf, context.channels)
            sample_flags = [flags(inst, self.contexts[inst]) if flags and self.contexts[inst] else 0
                            for inst in range(NUM_INST)]
            shifts = [self.pick_shift(context) for context in self.contexts]
            for context, shift in zip(self.contexts, shifts):
                if context is not None:
                    context.current_shift = shift
            presented = [0] * NUM_INST
            for step in range(frame_clocks):
                entries = []
                for inst in range(NUM_INST):
                    context = self.contexts[inst]
                    side = self.noise_side()
                    if context is not None and cuts.get((frame, inst)) == step:
                        side[CUT] = 1
                        side[FLAGS] = sample_flags[inst]
                        entries.append((side, []))
                        self.contexts[inst] = None
                        plans[inst] = None
                        continue
                    plan = plans[inst]
                    if plan is None or plan[step] == 0:
                        entries.append((side, []))
                        continue
                    chans = [values(inst, context, presented[inst] + lane) for lane in range(plan[step])]
                    side[COUNT] = plan[step]
                    side[FIRST] = int(presented[inst] == 0)
                    side[LAST] = int(presented[inst] + plan[step] == context.channels)
                    side[CUT] = 0
                    if side[FIRST]:
                        side[SAMPLE] = context.sample
                        side[STREAM] = context.stream
                        side[SHIFT] = shifts[inst]
                    if side[LAST]:
                        side[FLAGS] = sample_flags[inst]
                        context.sample += 1
                    presented[inst] += plan[step]
                    entries.append((side, chans))
                self.builder.clock(entries, tready=1 if tready is None else int(tready(clock)))
                clock += 1
            self.frame += 1
        return clock
