"""Reference tree plan builder."""

import numpy as np

from . import search
from .tree import (LEAF_MAX, LEAF_MIN, LEAF_SHIFT_MAX, RING_LOG2_MAX, SAMPLE_MAX, SAMPLE_MIN, SHIFT_MAX, SWEEP_MAX,
                   Entry, Plan, ceil_div, leaf, row)


# Split rule of the rows, "level" or "path"
METHOD = "level"

# Share of a half's channels that the nearest shared row may miss before the half gets its own row
TOLERANCE = 1.0


def round_ratio(numerator, denominator):
    """Nearest integer of a non-negative ratio, ties up."""
    return (2 * numerator + denominator) // (2 * denominator)


def band_order(units):
    """Channels from the top of the band (smallest u) to the bottom.

    The delay table grows towards the bottom of the band, which is the
    highest channel in the channelizer's order.
    """
    units = [int(value) for value in units]
    steps = [after - before for before, after in zip(units, units[1:])]
    if all(step >= 0 for step in steps):
        return list(range(len(units)))
    if all(step <= 0 for step in steps):
        return list(range(len(units) - 1, -1, -1))
    raise ValueError("the delay table is not monotonic over the instance channels")


class _Node:
    """Tree node over band positions first to last, top to bottom."""

    def __init__(self, first, last):
        self.first = first
        self.last = last
        self.size = last - first + 1
        if self.size == 1:
            self.high = self.low = None
            self.level = 0
        else:
            middle = first + self.size // 2
            self.high = _Node(first, middle - 1)
            self.low = _Node(middle, last)
            self.level = 1 + max(self.high.level, self.low.level)

    def nodes(self):
        if self.size > 1:
            yield from self.high.nodes()
            yield from self.low.nodes()
        yield self


def split_delay(node, delay, units):
    """Delays of a node's halves and the shift of its higher half, each rounded from the node's line.

    delay is the node's delay in samples between its top and bottom
    channels. The lower half A keeps the node's bottom, so its delay is the
    part from its own top channel down. The higher half B is shifted by the
    delay from its bottom channel to the node's bottom, and its delay is the
    rest, so the top channel's path adds up to the node's delay exactly.
    """
    span = units[node.last] - units[node.first]
    if span == 0:
        if delay:
            raise ValueError("a node without spread asked for a delay")
        return 0, 0, 0
    shift = round_ratio(delay * (units[node.last] - units[node.high.last]), span)
    low = round_ratio(delay * (units[node.last] - units[node.low.first]), span)
    return low, delay - shift, shift


def _level_rows(top, band, sweeps):
    """Sums of the rows and roots with every split rounded level by level, as (node, delay, d_low, d_high, shift)."""
    root_delays = [round_ratio(sweep * (band[-1] - band[0]), 1 << search.UFRAC_W) for sweep in sweeps]
    wanted = {id(node): set() for node in top.nodes()}
    parents = [(top, set(root_delays))]
    while parents:
        node, delays = parents.pop()
        if node.size == 1:
            continue
        low = wanted[id(node.low)]
        high = wanted[id(node.high)]
        for delay in delays:
            d_low, d_high, _ = split_delay(node, delay, band)
            low.add(d_low)
            high.add(d_high)
        parents.append((node.low, low))
        parents.append((node.high, high))
    levels = {}
    for node in top.nodes():
        if node is not top and node.size > 1:
            levels.setdefault(node.level, []).append(node)
    sums = []
    for level in sorted(levels):
        for node in sorted(levels[level], key=lambda item: item.first):
            sums.extend((node, delay) + split_delay(node, delay, band) for delay in sorted(wanted[id(node)]))
    roots = [(top, delay) + split_delay(top, delay, band) for delay in root_delays]
    return sums, roots


def _nearest(value, count):
    """Integers within count of a real value, 2 count of them."""
    base = int(np.floor(value))
    return range(base - count + 1, base + count + 1)


def _score(miss):
    """Worst miss, then channels missed, then the total."""
    return int(miss.max()), int(np.count_nonzero(miss)), int(miss.sum())


class _Rows:
    """Rows of every node, each with its channels' path delays, built on demand.

    A row is keyed (d, kind, n) by the delay d of its top channel. Line
    rows (kind 0) follow round(d x / x_top) over the node's channels, x
    being a channel's delay table distance from the node's bottom. A row's
    halves and shift are picked among neighbouring child rows and shifts
    so that its whole paths miss the fewest channels. Where every
    neighbour misses more than tolerance of a half's channels, the half
    gets a row of its own for those exact delays (kind 1, number n), which
    later requests can share.
    """

    def __init__(self, band, leaf_shift_max, tolerance):
        self.band = np.array(band, dtype=np.float64)
        self.leaf_shift_max = leaf_shift_max
        self.tolerance = tolerance
        self.memo = {}
        self.extra = {}
        self.sums = {}
        self.distances = {}

    def distance(self, node):
        """Delay table distance of a node's channels from its bottom channel."""
        if id(node) not in self.distances:
            self.distances[id(node)] = self.band[node.last] - self.band[node.first:node.last + 1]
        return self.distances[id(node)]

    def delays(self, node, key):
        """Path delays of a row of a node from its top channel down."""
        if node.size == 1:
            return np.zeros(1, dtype=np.int64)
        return self.row(node, key)[3]

    def row(self, node, key):
        """Halves and shift of a row, (low key, high key, shift, path delays)."""
        if (id(node), key) not in self.memo:
            span = self.distance(node)[0]
            slope = key[0] / span if span else 0.0
            target = np.floor(slope * self.distance(node) + 0.5).astype(np.int64)
            result = self.choose(node, slope, 0.0, target)
            self.memo[(id(node), key)] = result
            self.sums.setdefault((id(node),) + result[:3], key)
        return self.memo[(id(node), key)]

    def same(self, node, key):
        """The first row of a node with the same sum, so that no two rows form one sum."""
        if node.size == 1:
            return key
        return self.sums[(id(node),) + self.row(node, key)[:3]]

    def candidates(self, node, slope, phase, spread=1):
        """Rows of a node whose top delay lies near a slope and phase."""
        span = self.distance(node)[0]
        if node.size == 1 or not span:
            return [(0, 0, 0)]
        tops = _nearest(slope * span - phase, spread)
        keys = [(delay, 0, 0) for delay in tops if delay >= 0]
        extra = self.extra.get(id(node), {})
        for delay in range(tops[0] - 1, tops[-1] + 2):
            keys += extra.get(delay, [])
        if not keys:
            keys = [(0, 0, 0)]
        return keys

    def best(self, node, slope, phase, target, shift=0, cap=None):
        """Best row of a node for target delays after a shift, no path delay above cap, as (score, key)."""
        result = None
        for key in self.candidates(node, slope, phase, 1 if cap is None else 2):
            path = self.delays(node, key) + shift
            if cap is not None and path.max() > cap:
                continue
            score = _score(np.abs(path - target))
            if result is None or score < result[0]:
                result = (score, key)
        return result

    def tailor(self, node, slope, phase, target):
        """Row of a node for exact target delays, bottom 0, shared by later requests."""
        low, high, shift, path = self.choose(node, slope, phase, target)
        if (id(node), low, high, shift) in self.sums:
            return self.sums[(id(node), low, high, shift)]
        extra = self.extra.setdefault(id(node), {})
        key = (int(path[0]), 1, sum(len(keys) for keys in extra.values()))
        self.memo[(id(node), key)] = (low, high, shift, path)
        self.sums[(id(node), low, high, shift)] = key
        extra.setdefault(key[0], []).append(key)
        return key

    def allowed(self, node):
        return self.tolerance * node.size

    def choose(self, node, slope, phase, target, cap=SHIFT_MAX + SWEEP_MAX):
        """Halves and shift of a row for target delays, no path delay above cap."""
        middle = node.low.first - node.first
        low_target = target[middle:]
        high_target = target[:middle]

        # Pick the lower half, or give it a row of its own
        score, low = self.best(node.low, slope, phase, low_target)
        if score[1] > self.allowed(node.low):
            low = self.tailor(node.low, slope, phase, low_target)

        # Pick the higher half and its shift together
        limit = self.leaf_shift_max if node.high.size == 1 else SHIFT_MAX
        reach = slope * self.distance(node)[middle - 1] - phase
        if int(np.floor(reach + 0.5)) > limit:
            kind = "leaf" if node.high.size == 1 else "row"
            raise ValueError(f"{kind} shift {int(np.floor(reach + 0.5))} above {limit}, the band is too coarse "
                             f"for the trials")
        high_best = None
        for shift in _nearest(reach, 2):
            if shift < 0 or shift > limit:
                continue
            found = self.best(node.high, slope, shift - reach, high_target, shift)
            if self.delays(node.high, found[1]).max() + shift > cap:
                found = self.best(node.high, slope, shift - reach, high_target, shift, cap)
            if found is None:
                continue
            if high_best is None or found[0] < high_best[0]:
                high_best = found + (shift,)
        if high_best is None:
            raise ValueError(f"no shift within {limit} reaches the higher half, the band is too coarse for the trials")
        score, high, shift = high_best
        exact = int(high_target[-1])
        if score[1] > self.allowed(node.high) and 0 <= exact <= limit and int(high_target.max()) <= cap:
            high = self.tailor(node.high, slope, exact - reach, high_target - exact)
            shift = exact
        path = np.concatenate((self.delays(node.high, high) + shift, self.delays(node.low, low)))
        return self.same(node.low, low), self.same(node.high, high), shift, path


def _path_rows(top, band, sweeps, leaf_shift_max, tolerance):
    """Sums of the rows and roots picked on whole paths, as (node, row number, low number, high number, shift)."""
    # Pick every root's halves against its trial's channel delays
    rows_of = _Rows(band, leaf_shift_max, tolerance)
    root_sums = []
    for sweep in sweeps:
        bottom = round_ratio(sweep * band[-1], 1 << search.UFRAC_W)
        target = np.array([bottom - round_ratio(sweep * unit, 1 << search.UFRAC_W) for unit in band],
                          dtype=np.int64)
        slope = sweep / (1 << search.UFRAC_W)
        d_low, d_high, shift, path = rows_of.choose(top, slope, slope * band[-1] - bottom, target, cap=bottom)
        root_sums.append((top, int(path[0]), d_low, d_high, shift))

    # Collect the rows that the roots reach at every node
    wanted = {id(node): set() for node in top.nodes()}
    for _, _, low, high, _ in root_sums:
        wanted[id(top.low)].add(low)
        wanted[id(top.high)].add(high)
    parents = [top.low, top.high]
    while parents:
        node = parents.pop()
        if node.size == 1:
            continue
        for key in wanted[id(node)]:
            low, high, _, _ = rows_of.row(node, key)
            wanted[id(node.low)].add(low)
            wanted[id(node.high)].add(high)
        parents.append(node.low)
        parents.append(node.high)

    # Number each node's rows by delay, then kind and number
    renumber = {}
    for node in top.nodes():
        ranked = sorted(wanted[id(node)]) if node.size > 1 else []
        renumber[id(node)] = {key: number for number, key in enumerate(ranked)}

    def number(node, key):
        return renumber[id(node)][key] if node.size > 1 else 0

    root_sums = [(node, delay, number(node.low, low), number(node.high, high), shift)
                 for node, delay, low, high, shift in root_sums]

    # List the rows level by level
    levels = {}
    for node in top.nodes():
        if node is not top and node.size > 1:
            levels.setdefault(node.level, []).append(node)
    sums = []
    for level in sorted(levels):
        for node in sorted(levels[level], key=lambda item: item.first):
            for key in sorted(wanted[id(node)]):
                low, high, shift, _ = rows_of.row(node, key)
                sums.append((node, number(node, key), number(node.low, low), number(node.high, high), shift))
    return sums, root_sums


def build_plan(units, sweeps, leaf_shift_max=LEAF_SHIFT_MAX, method=METHOD, tolerance=TOLERANCE):
    """Reference plan of the fast dispersion measure transform.

    Arguments:
        units: delay table entries U of the C instance channels, u = U / 2^16,
            growing towards the bottom of the band.
        sweeps: trial sweeps in samples, the delay from the top (u = 0) to
            the bottom (u = 1) of the band.
        leaf_shift_max: largest shift of a leaf.
        method: "level" rounds every node's split from the node's own
            delay, level by level. "path" has every root ask for its
            trial's channel delays round(sweep u(c)), and each node picks
            its halves and shift among neighbouring rows by the channels
            that the whole path misses.
        tolerance: "path" only, the share of a half's channels that the
            nearest shared row may miss before the half gets a row of exact
            delays. Below 1 it trades entries for accuracy, and 0 makes
            every channel's delay exactly round(sweep u(c)).

    Returns:
        A Plan. Rows are referenced to the arrival at their node's bottom
        channel. Only the rows that the trials reach are built, ordered by
        tree level from the leaves up, then by node and delay, and the
        roots follow in trial order. A root's sweep field is its trial's
        delay of the bottom channel, so a peak's time less the sweep refers
        to the top of the band as in direct mode.
    """
    channels = len(units)
    if channels < 2:
        raise ValueError("a plan needs at least two channels")
    order = band_order(units)
    band = [int(units[c]) for c in order]
    top = _Node(0, channels - 1)

    # Pick the sums of the rows and roots
    bottoms = [round_ratio(sweep * band[-1], 1 << search.UFRAC_W) for sweep in sweeps]
    if method == "level":
        sums, root_sums = _level_rows(top, band, sweeps)
    elif method == "path":
        sums, root_sums = _path_rows(top, band, sweeps, leaf_shift_max, tolerance)
    else:
        raise ValueError(f"unknown method {method}")
    for sweep, bottom, (_, delay, *_) in zip(sweeps, bottoms, root_sums):
        if delay > bottom or bottom > SWEEP_MAX:
            raise ValueError(f"sweep {bottom} of trial sweep {sweep} out of range")

    def source_key(node, delay):
        if node.size == 1:
            if delay:
                raise ValueError("a leaf asked for a delay")
            return ("leaf", order[node.first])
        return ("row", id(node), delay)

    # Find how far back each row is read
    reach = {}
    for node, _, d_low, d_high, shift in sums + root_sums:
        reach.setdefault(source_key(node.low, d_low), 0)
        key = source_key(node.high, d_high)
        reach[key] = max(reach.get(key, 0), shift)
        if key[0] == "leaf" and shift > leaf_shift_max:
            raise ValueError(f"leaf shift {shift} above {leaf_shift_max}, the band is too coarse for the trials")
        if shift > SHIFT_MAX:
            raise ValueError(f"row shift {shift} above {SHIFT_MAX}")

    # Give every row its ring and slots
    place = {}
    slots = 0
    for node, delay, *_ in sums:
        key = source_key(node, delay)
        need = ceil_div(reach.get(key, 0), search.BLOCK) + 1
        ring = max(0, (need - 1).bit_length())
        if ring > RING_LOG2_MAX:
            raise ValueError(f"row read back {reach[key]} samples needs more than 32 slots")
        place[key] = (slots, ring)
        slots += 1 << ring

    # Halve the levels whose sums could outgrow 16 bits
    bound = {}
    halved = {}
    for channel in range(channels):
        bound[("leaf", channel)] = (LEAF_MIN, LEAF_MAX)
        halved[("leaf", channel)] = 0
    level_of = [node.level for node, *_ in sums] + [top.level] * len(root_sums)
    everything = sums + root_sums
    halve_level = {}
    for level in sorted(set(level_of)):
        members = [item for item, at in zip(everything, level_of) if at == level]
        grow = False
        for node, delay, d_low, d_high, _ in members:
            low_key = source_key(node.low, d_low)
            high_key = source_key(node.high, d_high)
            if halved[low_key] != halved[high_key]:
                raise ValueError(f"level {level} adds rows of different scales")
            lo = bound[low_key][0] + bound[high_key][0]
            hi = bound[low_key][1] + bound[high_key][1]
            grow |= lo < SAMPLE_MIN or hi > SAMPLE_MAX
        halve_level[level] = grow
        for node, delay, d_low, d_high, _ in members:
            low_key = source_key(node.low, d_low)
            high_key = source_key(node.high, d_high)
            lo = bound[low_key][0] + bound[high_key][0]
            hi = bound[low_key][1] + bound[high_key][1]
            if grow:
                lo, hi = (lo + 1) // 2, (hi + 1) // 2
            if node is not top:
                key = source_key(node, delay)
                bound[key] = (lo, hi)
                halved[key] = halved[low_key] + int(grow)

    def source(node, delay):
        key = source_key(node, delay)
        if key[0] == "leaf":
            return leaf(key[1])
        offset, ring = place[key]
        return row(offset, ring)

    # Write the entries, roots last
    entries = []
    level_entries = [0] * (top.level + 1)
    for node, delay, d_low, d_high, shift in sums:
        offset, ring = place[source_key(node, delay)]
        entries.append(Entry(source(node.low, d_low), source(node.high, d_high), shift,
                             halve=halve_level[node.level], row=offset, ring=ring))
        level_entries[node.level] += 1
    roots_halved = 0
    for bottom, (node, delay, d_low, d_high, shift) in zip(bottoms, root_sums):
        entries.append(Entry(source(node.low, d_low), source(node.high, d_high), shift,
                             halve=halve_level[top.level], root=True, sweep=bottom))
        roots_halved = halved[source_key(node.low, d_low)] + int(halve_level[top.level])
    return Plan(entries, channels, list(sweeps), slots, roots_halved, level_entries[1:top.level])


def plan_for(table, nf, ndm):
    """Plan for trials with sweeps 0 to N_DM - 1 samples on a channelizer delay table."""
    return build_plan(search.table_entries(table, nf), list(range(ndm)))


def band_table(M, ratio=2.35):
    """Delay table of M channels for a band with f_hi / f_lo = ratio and u following f^-2."""
    return search.unit_table(M, f_top=1.0, f_bottom=1.0 / ratio)


def root_paths(plan):
    """Path delay of every channel to the bottom channel, per trial, read from the entries.

    Returns an array of N_DM rows and C columns in channel order.
    """
    rows = {}

    def paths(source):
        if source.is_row:
            return rows[(source.index, source.ring)]
        return {source.index: 0}

    result = np.zeros((plan.ndm, plan.channels), dtype=np.int64)
    trial = 0
    for entry in plan.entries:
        low = paths(entry.a)
        high = paths(entry.b)
        if set(low) & set(high):
            raise ValueError("an entry adds a channel twice")
        merged = dict(low)
        merged.update({channel: delay + entry.shift for channel, delay in high.items()})
        if entry.root:
            if len(merged) != plan.channels:
                raise ValueError(f"trial {trial} sums {len(merged)} of {plan.channels} channels")
            for channel, delay in merged.items():
                result[trial, channel] = delay
            trial += 1
        else:
            rows[(entry.row, entry.ring)] = merged
    return result


def delay_error(plan, units):
    """Worst and RMS error in samples of every trial's channel delays against round(sweep u(c)).

    A channel's delay in a trial is the root's sweep field less its path
    delay to the bottom channel, so the error is read from the entries
    alone.
    """
    units = np.array([int(value) for value in units], dtype=np.int64)
    sweeps = np.array(plan.root_sweeps(), dtype=np.int64)
    trials = np.array(plan.sweeps, dtype=np.int64)
    ideal = (2 * trials[:, None] * units[None, :] + (1 << search.UFRAC_W)) >> (search.UFRAC_W + 1)
    error = sweeps[:, None] - root_paths(plan) - ideal
    return int(np.abs(error).max()), float(np.sqrt(np.mean(error.astype(np.float64) ** 2)))
