"""Tree dedispersion plan format, checks, jobs and load."""

from dataclasses import dataclass, field

from . import search

ENTRY_BYTES = 16
ENTRY_BITS = 8 * ENTRY_BYTES
SOURCE_BITS = 24
CHANNEL_W = 13
ROW_OFFSET_W = 20
RING_LOG2_W = 3
RING_LOG2_MAX = 5
SHIFT_W = 12
SHIFT_MAX = (1 << SHIFT_W) - 1
SWEEP_W = 13
SWEEP_MAX = (1 << SWEEP_W) - 1
LEAF_SHIFT_MAX = 768
ENTRIES_W = 17
TREE_SAMPLE_W = 16
SAMPLE_MIN = -(1 << (TREE_SAMPLE_W - 1))
SAMPLE_MAX = (1 << (TREE_SAMPLE_W - 1)) - 1
LEAF_MIN = -(1 << (search.SAMPLE_W - 1))
LEAF_MAX = (1 << (search.SAMPLE_W - 1)) - 1
SLOT_BYTES = search.BLOCK * TREE_SAMPLE_W // 8
PLAN_ALIGN = 64
STATE_ALIGN = 4096

# Job split and nominal charges in engine clocks
JOB_ENTRIES = 256
JOB_ROOTS = 64
K_ROW = 32
K_ROOT = 56
K_BLOCK = 4096
TIME_LIMIT_FACTOR = 4

# Plan fault rules, as in cor_plan_rule_e
RULE_LEAF_CHANNEL = 1
RULE_LEAF_SHIFT = 2
RULE_ROW_SHIFT = 3
RULE_RING = 4
RULE_ROOT = 5
RULE_TIME = 6

# Commit code of cor_commit_e
COMMIT_PLAN = 11

# Bit positions of an entry
A_LSB = 0
B_LSB = 24
SHIFT_LSB = 48
HALVE_BIT = 60
ROOT_BIT = 61
ROW_LSB = 64
RING_LSB = 84
SWEEP_LSB = 64
USED_BITS = (1 << 87) - 1
RESERVED_LO = 3 << 62


def ceil_div(numerator, denominator):
    """Integer ceiling of a non-negative ratio."""
    return -(-int(numerator) // int(denominator))


def field_bits(value, lsb, width):
    """Bits [lsb + width - 1:lsb] of an integer."""
    return (value >> lsb) & ((1 << width) - 1)


@dataclass(frozen=True)
class Source:
    """One source of an entry, a leaf channel or a state row.

    Attributes:
        is_row: False for a leaf, True for a state row.
        index: leaf channel c, or the row offset in 512-byte slots.
        ring: ring length log2 of a state row, 0 for a leaf.
        spare: source bits that its kind does not use, which must be 0.
    """

    is_row: bool
    index: int
    ring: int = 0
    spare: int = 0

    @property
    def slots(self):
        return 1 << self.ring


def leaf(channel):
    """Leaf source of instance channel c."""
    return Source(False, channel)


def row(offset, ring):
    """State row source at a slot offset with ring length 2^ring."""
    return Source(True, offset, ring)


def encode_source(source):
    """24-bit source field."""
    if source.is_row:
        value = 1 | field_bits(source.index, 0, ROW_OFFSET_W) << 1 | field_bits(source.ring, 0, RING_LOG2_W) << 21
    else:
        value = field_bits(source.index, 0, CHANNEL_W) << 1
    return value | source.spare


def decode_source(value):
    """Source from its 24-bit field."""
    if value & 1:
        return Source(True, field_bits(value, 1, ROW_OFFSET_W), field_bits(value, 21, RING_LOG2_W))
    channel = field_bits(value, 1, CHANNEL_W)
    return Source(False, channel, 0, value & ~((1 << (CHANNEL_W + 1)) - 1) & ((1 << SOURCE_BITS) - 1))


@dataclass(frozen=True)
class Entry:
    """One plan entry.

    A non-root entry writes the state row (row, ring). A root entry gives
    its trial's sweep instead. spare holds bits that must be written 0,
    kept so that a decoded entry encodes back to the same bytes.
    """

    a: Source
    b: Source
    shift: int
    halve: bool = False
    root: bool = False
    row: int = 0
    ring: int = 0
    sweep: int = 0
    spare: int = 0


def encode_entry(entry):
    """128-bit value of an entry, bit 0 first."""
    value = encode_source(entry.a) << A_LSB | encode_source(entry.b) << B_LSB
    value |= field_bits(entry.shift, 0, SHIFT_W) << SHIFT_LSB
    value |= int(bool(entry.halve)) << HALVE_BIT | int(bool(entry.root)) << ROOT_BIT
    if entry.root:
        value |= field_bits(entry.sweep, 0, SWEEP_W) << SWEEP_LSB
    else:
        value |= field_bits(entry.row, 0, ROW_OFFSET_W) << ROW_LSB | field_bits(entry.ring, 0, RING_LOG2_W) << RING_LSB
    return value | entry.spare


def decode_entry(value):
    """Entry from its 128-bit value."""
    root = bool(value >> ROOT_BIT & 1)
    spare = value & (RESERVED_LO | (((1 << ENTRY_BITS) - 1) & ~USED_BITS))
    if root:
        spare |= value & (((1 << 87) - 1) & ~((1 << (SWEEP_LSB + SWEEP_W)) - 1))
    return Entry(
        a=decode_source(field_bits(value, A_LSB, SOURCE_BITS)),
        b=decode_source(field_bits(value, B_LSB, SOURCE_BITS)),
        shift=field_bits(value, SHIFT_LSB, SHIFT_W),
        halve=bool(value >> HALVE_BIT & 1),
        root=root,
        row=0 if root else field_bits(value, ROW_LSB, ROW_OFFSET_W),
        ring=0 if root else field_bits(value, RING_LSB, RING_LOG2_W),
        sweep=field_bits(value, SWEEP_LSB, SWEEP_W) if root else 0,
        spare=spare,
    )


def encode_plan(entries):
    """Memory image of a plan, 16 bytes per entry, little-endian."""
    return b"".join(encode_entry(entry).to_bytes(ENTRY_BYTES, "little") for entry in entries)


def decode_plan(image):
    """Entries of a plan memory image."""
    image = bytes(image)
    if len(image) % ENTRY_BYTES:
        raise ValueError(f"plan image of {len(image)} bytes is not a whole number of entries")
    return [decode_entry(int.from_bytes(image[i:i + ENTRY_BYTES], "little"))
            for i in range(0, len(image), ENTRY_BYTES)]


# Plan faults

def entry_rule(entry, index, entries, ndm, channels):
    """Lowest plan fault rule that one entry breaks, or 0."""
    sources = (entry.a, entry.b)
    if any(not source.is_row and source.index >= channels for source in sources):
        return RULE_LEAF_CHANNEL
    if not entry.b.is_row and entry.shift > LEAF_SHIFT_MAX:
        return RULE_LEAF_SHIFT
    if entry.b.is_row and entry.b.ring <= RING_LOG2_MAX and entry.shift > search.BLOCK * (entry.b.slots - 1):
        return RULE_ROW_SHIFT
    rings = [source.ring for source in sources if source.is_row]
    if not entry.root:
        rings.append(entry.ring)
    if any(ring > RING_LOG2_MAX for ring in rings):
        return RULE_RING
    if entry.root != (index >= entries - ndm):
        return RULE_ROOT
    return 0


def check_plan(entries, ndm, channels):
    """First plan fault in plan order, as (entry index, rule), or None.

    Rules 1 to 5 of Plan faults. A leaf has no ring length, so rule 4
    looks only at state-row sources and a non-root destination. Rule 3
    with a ring length above 5 cannot fire, because the shift is at most
    4,095, so such an entry reports rule 4.
    """
    count = len(entries)
    if count < ndm:
        raise ValueError(f"R {count} below N_DM {ndm} is refused at the commit")
    for index, entry in enumerate(entries):
        rule = entry_rule(entry, index, count, ndm, channels)
        if rule:
            return index, rule
    return None


class PlanFault(Exception):
    """A plan fault, with the entry index and the rule."""

    def __init__(self, index, rule):
        super().__init__(f"plan fault at entry {index}, rule {rule}")
        self.index = index
        self.rule = rule


# Jobs and charges

@dataclass(frozen=True)
class Job:
    """Consecutive entries of one tree job."""

    first: int
    count: int
    roots: int
    first_of_block: bool

    @property
    def rows(self):
        return self.count - self.roots

    @property
    def nominal(self):
        """Nominal charge N in engine clocks."""
        return K_ROW * self.rows + K_ROOT * self.roots + (K_BLOCK if self.first_of_block else 0)

    @property
    def limit(self):
        """Clocks from the grant at which the job is stopped with rule 6, 4 max(N, K_block)."""
        return TIME_LIMIT_FACTOR * max(self.nominal, K_BLOCK)

    def trials(self, entries, ndm):
        """Trials of the job's root entries, in order."""
        first_root = entries - ndm
        start = max(self.first, first_root)
        return list(range(start - first_root, self.first + self.count - first_root))


def split_jobs(entries, ndm):
    """Jobs of a block: each ends at its 256th entry, its 64th root entry or entry R - 1."""
    first_root = entries - ndm
    jobs = []
    start = 0
    while start < entries:
        index = start
        roots = 0
        while True:
            if index >= first_root:
                roots += 1
            index += 1
            if index - start == JOB_ENTRIES or roots == JOB_ROOTS or index == entries:
                break
        jobs.append(Job(start, index - start, roots, start == 0))
        start = index
    return jobs


def block_clocks(entries, ndm):
    """Engine clocks that admission charges per block."""
    return (entries - ndm) * K_ROW + ndm * K_ROOT + K_BLOCK


def load(entries, ndm, nt, M):
    """Admission load of a tree instance, 2^24 for the whole engine."""
    return ceil_div((1 << 20) * block_clocks(entries, ndm), 4 * nt * M)


def late_payment(nominal, elapsed):
    """Clocks paid at a tree job's end, E - N when E exceeds N."""
    return max(0, elapsed - nominal)


@dataclass
class TreeConfig:
    """Tree registers of an instance.

    Attributes:
        channels: C_plan, TREE_MODE[28:16].
        entries: R, TREE_ENTRIES[16:0].
        plan_offset: TREE_PLAN, bytes from the window base.
        state_offset: TREE_STATE, bytes from the window base.
    """

    channels: int
    entries: int
    plan_offset: int = 0
    state_offset: int = 0

    def registers(self):
        """Register values of TREE_MODE, TREE_ENTRIES, TREE_PLAN and TREE_STATE."""
        return {
            "TREE_MODE": 1 | (self.channels & 0x1FFF) << 16,
            "TREE_ENTRIES": self.entries & ((1 << ENTRIES_W) - 1),
            "TREE_PLAN": self.plan_offset & ~(PLAN_ALIGN - 1) & 0xFFFFFFFF,
            "TREE_STATE": self.state_offset & ~(STATE_ALIGN - 1) & 0xFFFFFFFF,
        }


def commit_reason(cfg, tree, M, other_loads=(), window_size=None, pending_M=None):
    """First failing commit check of a tree instance.

    Covers the range, N_f, plan, window size and load rules. DM0 and DMSTEP
    are not used in tree mode, so the delay and step checks are skipped.
    The plan rule is taken right after the N_f rule, which needs M / N_f.
    """
    if not (1 <= cfg.ndm <= search.MAX_NDM and 1 <= cfg.nt <= search.MAX_NT and 1 <= cfg.nf <= search.MAX_NF):
        return search.COMMIT_RANGE
    if cfg.nsk not in search.SK_WINDOWS or tree.entries < cfg.ndm:
        return search.COMMIT_RANGE
    modes = [M] if pending_M is None else [M, pending_M]
    if any(mode % cfg.nf for mode in modes):
        return search.COMMIT_NF
    if any(tree.channels != mode // cfg.nf for mode in modes):
        return COMMIT_PLAN
    if window_size is not None and any(window_size < search.window_bytes(mode // cfg.nf, cfg.ndm) for mode in modes):
        return search.COMMIT_WINDOW_SIZE
    if load(tree.entries, cfg.ndm, cfg.nt, M) + sum(other_loads) > search.LOAD_LIMIT:
        return search.COMMIT_LOAD
    return search.COMMIT_OK


# Placement in the window

@dataclass(frozen=True)
class Layout:
    """Byte offsets of the plan and the state area from the window base."""

    plan_offset: int
    state_offset: int
    window_bytes: int


def layout(channels, ndm, entries, state_bytes):
    """Plan after the records, 64-byte aligned, and the state area after it, 4 KB aligned."""
    records_end = search.window_bytes(channels, ndm)
    plan_offset = ceil_div(records_end, PLAN_ALIGN) * PLAN_ALIGN
    state_offset = ceil_div(plan_offset + ENTRY_BYTES * entries, STATE_ALIGN) * STATE_ALIGN
    window = ceil_div(state_offset + state_bytes, STATE_ALIGN) * STATE_ALIGN
    return Layout(plan_offset, state_offset, window)


@dataclass
class Plan:
    """A built plan with what software needs to load it.

    Attributes:
        entries: plan entries, roots last.
        channels: C.
        sweeps: trial sweeps in samples, from the top to the bottom of the band.
        state_slots: 512-byte slots of the state area.
        halvings: halvings on every root's path, h.
        level_entries: non-root entries per tree level, from the leaves up.
    """

    entries: list
    channels: int
    sweeps: list
    state_slots: int
    halvings: int
    level_entries: list = field(default_factory=list)

    @property
    def ndm(self):
        return len(self.sweeps)

    @property
    def count(self):
        return len(self.entries)

    @property
    def state_bytes(self):
        return self.state_slots * SLOT_BYTES

    def image(self):
        return encode_plan(self.entries)

    def root_sweeps(self):
        return [entry.sweep for entry in self.entries[-self.ndm:]]

    def layout(self):
        return layout(self.channels, self.ndm, self.count, self.state_bytes)

    def load(self, nt, M):
        return load(self.count, self.ndm, nt, M)

