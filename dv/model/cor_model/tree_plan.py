"""Reference tree plan builder."""

from . import search
from .tree import (LEAF_MAX, LEAF_MIN, LEAF_SHIFT_MAX, RING_LOG2_MAX, SAMPLE_MAX, SAMPLE_MIN, SHIFT_MAX, SWEEP_MAX,
                   Entry, Plan, ceil_div, leaf, row)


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
    """Delays of a node's halves and the shift of its higher half.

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


def build_plan(units, sweeps, leaf_shift_max=LEAF_SHIFT_MAX):
    """Reference plan of the fast dispersion measure transform.

    Arguments:
        units: delay table entries U of the C instance channels, u = U / 2^16,
            growing towards the bottom of the band.
        sweeps: trial sweeps in samples, the delay from the top (u = 0) to
            the bottom (u = 1) of the band.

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

    # Collect the delays that the trials reach at every node
    wanted = {id(node): set() for node in top.nodes()}
    root_delays = []
    for sweep in sweeps:
        delay = round_ratio(sweep * (band[-1] - band[0]), 1 << search.UFRAC_W)
        root_delays.append(delay)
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

    # List the rows level by level
    levels = {}
    for node in top.nodes():
        if node is not top and node.size > 1:
            levels.setdefault(node.level, []).append(node)
    rows = []
    for level in sorted(levels):
        for node in sorted(levels[level], key=lambda item: item.first):
            rows.extend((node, delay) for delay in sorted(wanted[id(node)]))

    def source_key(node, delay):
        if node.size == 1:
            if delay:
                raise ValueError("a leaf asked for a delay")
            return ("leaf", order[node.first])
        return ("row", id(node), delay)

    # Form every sum, and find how far back each row is read
    sums = []
    for node, delay in rows:
        sums.append((node, delay) + split_delay(node, delay, band))
    root_sums = [(top, delay) + split_delay(top, delay, band) for delay in root_delays]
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
    for node, delay in rows:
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
    for sweep, (node, delay, d_low, d_high, shift) in zip(sweeps, root_sums):
        bottom = round_ratio(sweep * band[-1], 1 << search.UFRAC_W)
        if delay > bottom or bottom > SWEEP_MAX:
            raise ValueError(f"sweep {bottom} of trial sweep {sweep} out of range")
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
