"""Tree dedispersion executor and search."""

import copy
from dataclasses import dataclass, field

import numpy as np

from . import search, tree
from .search_pulse import Recovery

BLOCK = search.BLOCK


class UndefinedRead(Exception):
    """A plan read a row sample whose value the specification leaves free."""


@dataclass
class TreeRun:
    """Outcome of executing a plan over some blocks.

    Attributes:
        roots: (blocks, N_DM, 256) x_d(t) of every executed block.
        saturated: TREE_SAT_COUNT after the run.
        image: state area bytes after the block asked for, or None.
        fault: (entry index, rule) of a plan fault, or None.
    """

    roots: np.ndarray
    saturated: int = 0
    image: bytes = None
    fault: tuple = None


@dataclass
class TreeExecutor:
    """State memory and arithmetic of one tree instance's stream.

    The state area is kept as 512-byte slots of 256 samples. Every slot
    remembers the row (offset and ring length) and the block of its last
    write, so that a read can be checked against the definition of a row's
    value. With strict set, a read that the specification leaves free
    (a sample of the current block before its row is written, a slot last
    written for another block or by another row, a slot written twice in a
    block) raises UndefinedRead. Without it, the memory is read as it
    stands.

    The integer pipeline forms sat16 of the sum, halved as
    floor((sum + 1) / 2) when the entry says so. The float pipeline adds
    exactly and halves by dividing by 2, with no rounding or saturation,
    so its roots carry the same 2^-h scale.
    """

    entries: list
    channels: int
    ndm: int
    integer: bool = True
    strict: bool = True
    initial: bytes = None
    memory: np.ndarray = field(init=False)
    owner: list = field(init=False)
    saturated: int = field(init=False, default=0)

    def __post_init__(self):
        fault = tree.check_plan(self.entries, self.ndm, self.channels)
        if fault:
            raise tree.PlanFault(*fault)
        slots = state_slots(self.entries)
        dtype = np.int64 if self.integer else np.float64
        self.memory = np.zeros((slots, BLOCK), dtype=dtype)
        if self.initial is not None:
            raw = np.frombuffer(bytes(self.initial)[:slots * tree.SLOT_BYTES], dtype="<i2")
            self.memory.reshape(-1)[:raw.size] = raw
        self.owner = [None] * slots

    def read_row(self, source, first, block):
        """256 samples of a state row from sample first on."""
        values = []
        start = first // BLOCK
        offset = first - start * BLOCK
        for k in range(start, (first + BLOCK - 1) // BLOCK + 1):
            if k < 0:
                values.append(np.zeros(BLOCK, dtype=self.memory.dtype))
                continue
            slot = source.index + k % source.slots
            if self.strict and self.owner[slot] != (source.index, source.ring, k):
                what = "was never written" if self.owner[slot] is None else f"holds {self.owner[slot]}"
                raise UndefinedRead(f"block {block} reads row {source.index} ring {source.ring} for block {k}, "
                                    f"but slot {slot} {what}")
            values.append(self.memory[slot])
        joined = np.concatenate(values)
        return joined[offset:offset + BLOCK]

    def read_leaf(self, samples, source, first):
        """256 leaf samples s_c(u) from u = first on, 0 before the stream."""
        values = np.zeros(BLOCK, dtype=self.memory.dtype)
        if first + BLOCK > samples.shape[0]:
            raise ValueError(f"samples up to {first + BLOCK - 1} are needed")
        if first + BLOCK > 0:
            begin = max(first, 0)
            values[begin - first:] = samples[begin:first + BLOCK, source.index]
        return values

    def read(self, samples, source, first, block):
        if source.is_row:
            return self.read_row(source, first, block)
        return self.read_leaf(samples, source, first)

    def run_block(self, samples, block):
        """Execute every entry for block b and return the (N_DM, 256) roots.

        samples: (T, C) leaf values from t = 0, with SK-flagged samples
        already zeroed.
        """
        start = BLOCK * block
        written = set()
        roots = np.zeros((self.ndm, BLOCK), dtype=self.memory.dtype)
        first_root = len(self.entries) - self.ndm
        for index, entry in enumerate(self.entries):
            total = self.read(samples, entry.a, start, block) + self.read(samples, entry.b, start - entry.shift, block)
            if self.integer:
                if entry.halve:
                    total = (total + 1) >> 1
                clamped = (total < tree.SAMPLE_MIN) | (total > tree.SAMPLE_MAX)
                self.saturated += int(clamped.sum())
                total = np.clip(total, tree.SAMPLE_MIN, tree.SAMPLE_MAX)
            elif entry.halve:
                total = total / 2.0
            if entry.root:
                roots[index - first_root] = total
                continue
            slot = entry.row + block % (1 << entry.ring)
            if self.strict and slot in written:
                raise UndefinedRead(f"block {block} writes slot {slot} twice (entry {index})")
            written.add(slot)
            self.memory[slot] = total
            self.owner[slot] = (entry.row, entry.ring, block)
        return roots

    def image(self):
        """State area bytes, 16-bit samples little-endian."""
        if not self.integer:
            raise ValueError("the float pipeline has no memory image")
        return self.memory.astype("<i2").tobytes()


def state_slots(entries):
    """Slots that the plan's rows span from offset 0."""
    ends = [entry.row + (1 << entry.ring) for entry in entries if not entry.root]
    ends += [source.index + source.slots for entry in entries for source in (entry.a, entry.b) if source.is_row]
    return max(ends, default=0)


def leaf_samples(out, sk_zero=None):
    """Leaf values s_c(t), 0 where an SK window is flagged."""
    out = np.asarray(out)
    if sk_zero is not None:
        out = np.where(sk_zero, 0, out)
    return out


def execute(entries, channels, ndm, out, blocks, sk_zero=None, integer=True, image_block=None, strict=True,
            initial=None):
    """Run a plan over blocks 0 to blocks - 1 of a stream.

    Arguments:
        entries: plan entries.
        out: (T, C) normalized samples s_c(t) from t = 0, 8-bit integers for
            the integer pipeline or floats.
        sk_zero: optional (T, C) booleans of samples read as 0.
        image_block: block after which the state area image is taken.
        initial: state area bytes before the stream, which no defined read
            returns.

    Returns:
        TreeRun. A plan that breaks a rule of Plan faults returns its fault
        and no roots, because the first block stops at the faulting entry.
    """
    fault = tree.check_plan(entries, ndm, channels)
    if fault:
        return TreeRun(np.zeros((0, ndm, BLOCK)), 0, None, fault)
    engine = TreeExecutor(entries, channels, ndm, integer=integer, strict=strict, initial=initial)
    samples = leaf_samples(out, sk_zero)
    if integer and samples.size and (samples.min() < tree.LEAF_MIN or samples.max() > tree.LEAF_MAX):
        raise ValueError("integer leaves must be signed 8-bit samples")
    roots = []
    image = None
    for block in range(blocks):
        roots.append(engine.run_block(samples, block))
        if block == image_block:
            image = engine.image()
    return TreeRun(np.array(roots), engine.saturated, image)


# Boxcar stage on tree roots

def warmup_blocks(cfg, sweeps):
    """Blocks of every trial without peaks, W + ceil(sweep_d / 256)."""
    return np.array([cfg.warmup + tree.ceil_div(sweep, BLOCK) for sweep in sweeps], dtype=np.int64)


def boxcar_block(series, block, cfg, sweeps, state, integer=True):
    """Boxcar search of one block of tree roots.

    As search.boxcar_block, with trial d in warm-up for W + ceil(sweep_d / 256)
    blocks, seeding its statistics again in every block
    n < max(W, 1) + ceil(sweep_d / 256), and with the sweep subtracted from
    every peak's sample.
    """
    series = np.asarray(series)
    sweeps = np.asarray(sweeps, dtype=np.int64)
    extra = warmup_blocks(cfg, sweeps) - cfg.warmup
    count = state.blocks
    events, snr, sample = search.boxcar_block(series, block, cfg, state, integer=integer)

    # Drop the peaks of trials still in warm-up
    quiet = count < cfg.warmup + extra
    kept = []
    for event in events:
        if event.kind == search.PEAK:
            if quiet[event.dm]:
                continue
            event = copy.copy(event)
            event.sample -= int(sweeps[event.dm])
        kept.append(event)

    # Seed the statistics of trials still in warm-up
    seed = count < max(cfg.warmup, 1) + extra
    if seed.any():
        if integer:
            values = series.astype(np.int64)
            sum1 = values.sum(axis=1)
            block_mean = sum1
            block_var = BLOCK * (values * values).sum(axis=1) - sum1 * sum1
        else:
            block_mean = series.mean(axis=1).astype(np.float64)
            block_var = series.astype(np.float64).var(axis=1)
        state.mean = np.where(seed, block_mean, state.mean)
        state.var = np.where(seed, block_var, state.var)
    return kept, snr, sample - sweeps[:, None, None], quiet


def search_tree(out, plan, cfg, blocks, sk_zero=None, integer=True):
    """Tree dedispersion and boxcar search over blocks 0 to blocks - 1.

    Arguments:
        out: (T, C) normalized samples, integer or float pipeline.
        plan: tree.Plan.
        cfg: SearchConfig with the boxcar settings, N_DM = plan.ndm.

    Returns:
        (events, best, run): boxcar events with times referred to the top of
        the band, the Recovery of the largest S/N over every trial out of
        warm-up, and the TreeRun.
    """
    sweeps = plan.root_sweeps()
    run = execute(plan.entries, plan.channels, plan.ndm, out, blocks, sk_zero=sk_zero, integer=integer)
    if run.fault:
        raise tree.PlanFault(*run.fault)
    state = search.boxcar_state(plan.ndm, integer=integer)
    events = []
    best = None
    for block in range(blocks):
        block_events, snr, place, quiet = boxcar_block(run.roots[block], block, cfg, sweeps, state, integer=integer)
        events.extend(block_events)
        snr = np.where(quiet[:, None, None], -1.0, snr)
        if (snr < 0).all():
            continue
        index = np.unravel_index(int(np.argmax(snr)), snr.shape)
        value = float(snr[index])
        if integer:
            value /= 1 << search.SNR_FRAC_BITS
        if best is None or value > best.snr:
            best = Recovery(int(index[0]), int(place[index]), int(index[2]), value, block)
    return events, best, run
