"""Tree mode instances, plan loading, ring and record dumps, and model runs."""

import os
import sys
from dataclasses import dataclass

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import search_stim as ss  # noqa: E402
from search_stim import channelizer, io, search  # noqa: E402
from cor_model import tree, tree_exec, tree_plan  # noqa: E402
from cor_model.fixed import saturate  # noqa: E402

# Tree registers of an instance
TREE_SAT_COUNT = 0xAC
TREE_MODE = 0xB0
TREE_ENTRIES = 0xB4
TREE_PLAN = 0xB8
TREE_STATE = 0xBC
TREE_FAULT = 0xC0

BEAT = search.BEAT_BYTES
RECORD_BEATS = search.RECORD_BYTES // BEAT
HISTORY_VALUES = 128

# The detector's squarers lie within one LSB of the nominal power, which moves a normalized
# sample by one code and, through the running statistics, rarely by two. The searches below
# read the ring itself, so these differences never reach their expected values.
SAMPLE_TOLERANCE = 2
RARE_FRACTION = 1e-3

# With the root rows taken exactly from the ring, only the reciprocal square root table and the
# width constant of the S/N scaling differ from the model's exact arithmetic
SNR_TOLERANCE = 0.02

# Clocks allowed for the last block's rows and records to settle after BLOCK_COUNT
SETTLE_CLOCKS = 4000


@dataclass
class TreeInstance:
    """A tree instance: its search settings, plan and placement in its window.

    Attributes:
        cfg: SearchConfig with the boxcar and sifter settings and N_DM = plan.ndm.
            DM0 and DMSTEP hold the grid that the plan's sweeps follow, which
            tree mode does not use.
        plan: tree.Plan from the reference builder.
        base: window base.
        size: window size in bytes.
        plan_offset: plan offset in the window.
        state_offset: state area offset in the window.
    """

    cfg: search.SearchConfig
    plan: tree.Plan
    base: int
    size: int
    plan_offset: int
    state_offset: int

    @property
    def channels(self):
        return self.plan.channels

    def load(self, M):
        return self.plan.load(self.cfg.nt, M)

    def plan_address(self):
        return self.base + self.plan_offset

    def state_address(self):
        return self.base + self.state_offset

    def ring_bytes(self, samples):
        """Bytes of the filterbank ring that hold samples 0 to samples - 1."""
        return 16 * self.channels * tree.ceil_div(samples, search.TILE)

    def record_address(self, d):
        return search.record_address(d, self.channels, self.base)


def plan_for(cfg, M, table, sweeps):
    """Reference plan for the instance channels of M and N_f and the trial sweeps."""
    return tree_plan.build_plan(search.table_entries(table, cfg.nf), list(sweeps))


def grid_sweeps(ndm, step):
    """Sweeps of trials d = 0 to N_DM - 1, one step of the grid apart."""
    return [step * d for d in range(ndm)]


def make_instance(index, cfg, M, table, sweeps):
    """Tree instance with the plan and state area where the builder's layout puts them."""
    plan = plan_for(cfg, M, table, sweeps)
    if plan.ndm != cfg.ndm:
        raise ValueError(f"plan of {plan.ndm} trials for N_DM {cfg.ndm}")
    place = plan.layout()
    return TreeInstance(cfg, plan, ss.window_of(index), place.window_bytes, place.plan_offset,
                        place.state_offset)


def tree_registers(inst):
    """(offset, value) of the four tree shadow registers."""
    values = tree.TreeConfig(inst.channels, inst.plan.count, inst.plan_offset,
                             inst.state_offset).registers()
    return [(TREE_MODE, values["TREE_MODE"]), (TREE_ENTRIES, values["TREE_ENTRIES"]),
            (TREE_PLAN, values["TREE_PLAN"]), (TREE_STATE, values["TREE_STATE"])]


def write_instance(script, index, inst):
    """Shadow registers of a tree instance, the tree fields last."""
    ss.write_instance(script, index, ss.Instance(inst.cfg, inst.base, inst.size))
    for offset, value in tree_registers(inst):
        script.write(ss.inst_reg(index, offset), value)


def describe(inst, M):
    plan = inst.plan
    sweeps = plan.root_sweeps()
    return (f"C {inst.channels}, N_DM {plan.ndm}, R {plan.count}, N_t {inst.cfg.nt}, N_f {inst.cfg.nf}, "
            f"bottom sweeps 0 to {max(sweeps)}, {len(tree.split_jobs(plan.count, plan.ndm))} jobs a block, "
            f"state area {plan.state_bytes} bytes, window {inst.size} bytes, load {inst.load(M)} "
            f"({100.0 * inst.load(M) / search.LOAD_LIMIT:.1f}% of the limit)")


# Memory preload

def beat_lines(address, data):
    """'address data' lines of bytes placed at a beat-aligned address, the last beat zero-filled."""
    if address % BEAT:
        raise ValueError(f"preload at {address:#x} is not beat aligned")
    data = bytes(data) + bytes(-len(data) % BEAT)
    return [f"{address + offset:x} {int.from_bytes(data[offset:offset + BEAT], 'little'):0128x}"
            for offset in range(0, len(data), BEAT)]


def garbage(seed, size):
    """Random bytes, to stand for whatever the memory held before the stream."""
    rng = np.random.default_rng(7700 + seed)
    return rng.integers(0, 256, size, dtype=np.uint8).tobytes()


def write_preload(path, pieces):
    """Preload file of (address, bytes) pieces."""
    lines = []
    for address, data in pieces:
        lines.extend(beat_lines(address, data))
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    return len(lines)


# Script steps

def commit(script, index, inst, M):
    ss.commit(script, index, ss.COMMIT_OK, ss.STATE_RUNNING)
    script.expect(ss.inst_reg(index, ss.LOAD), inst.load(M))


def read_counters(script, index, prefix):
    """Instance counters and the tree registers under tags PREFIX<name>."""
    for name, offset in (("STATE", ss.STATE), ("LOAD", ss.LOAD), ("START_FRAME", ss.START_FRAME),
                         ("CAND_LEVEL", ss.CAND_LEVEL), ("EXCISED_COUNT", ss.EXCISED_COUNT),
                         ("QUOTA_DROP_COUNT", ss.QUOTA_DROP_COUNT),
                         ("QUEUE_DROP_COUNT", ss.QUEUE_DROP_COUNT), ("BLOCK_COUNT", ss.BLOCK_COUNT),
                         ("TREE_SAT_COUNT", TREE_SAT_COUNT), ("TREE_FAULT", TREE_FAULT)):
        script.read(ss.inst_reg(index, offset), f"{prefix}{name}")


def read_candidates(script, index, prefix, count):
    """Read and pop count candidates under tags PREFIX_<k>_<word>."""
    script.log(f"reading {count} candidates of instance {index} as {prefix}")
    for k in range(count):
        for word in range(4):
            script.read(ss.inst_reg(index, ss.CAND_HEAD0 + 4 * word), f"{prefix}_{k}_{word}")
        script.write(ss.inst_reg(index, ss.CAND_POP), 1)


def parse_candidates(regs, prefix, count):
    """Candidates read by read_candidates, empty heads left out, or None when a tag is missing."""
    found = []
    for k in range(count):
        words = [regs.get(f"{prefix}_{k}_{word}") for word in range(4)]
        if None in words:
            return None
        if not any(words):
            continue
        found.append(ss.DesignCandidate(
            words[0] | ((words[1] & 0xFFFF) << 32), words[2] & 0x7FF, (words[2] >> 11) & 0x7,
            ((words[2] >> 16) & 0xFFFF) / (1 << search.SNR_FRAC_BITS), words[3] & 0xFFFF,
            (words[3] >> 16) & 0xFFFF, tuple(words)))
    return found


def dump_ring(script, inst, samples, name):
    script.add("dump", f"{inst.base:x}", f"{inst.ring_bytes(samples):x}", name)


# Ring and records

def ring_samples(memory, base, channels, count, first_tile=0):
    """Samples s_c(t) for t below count from a ring dump, and which tiles were present."""
    tiles = count // search.TILE
    out = np.zeros((tiles * search.TILE, channels), dtype=np.int64)
    present = np.zeros(tiles, dtype=bool)
    tile_bytes = 16 * channels
    for tile in range(first_tile, tiles):
        start = base + tile_bytes * (tile % search.RING_TILES)
        chunk = [memory.get(start + offset) for offset in range(0, tile_bytes, BEAT)]
        if any(beat is None for beat in chunk):
            continue
        present[tile] = True
        raw = np.frombuffer(b"".join(chunk), dtype=np.int8).astype(np.int64)

        # Beat q holds channels 4q to 4q + 3, 16 samples each
        values = raw.reshape(channels // 4, 4, search.TILE)
        out[search.TILE * tile:search.TILE * (tile + 1)] = values.reshape(channels, search.TILE).T
    return out, present


def compare_ring(verdict, label, ring, present, model, first_tile=0):
    """Ring samples against the model's normalized samples over the present tiles."""
    tiles = np.flatnonzero(present)
    tiles = tiles[tiles >= first_tile]
    if not tiles.size:
        verdict.check(False, f"{label}: no whole ring tile in the dump")
        return
    rows = np.concatenate([np.arange(search.TILE * tile, search.TILE * (tile + 1)) for tile in tiles])
    rows = rows[rows < model.shape[0]]
    step = np.abs(ring[rows] - model[rows])
    far = int((step > SAMPLE_TOLERANCE).sum())
    off = int((step > 0).sum())
    verdict.check(far <= RARE_FRACTION * step.size,
                  f"{label}: {tiles.size} ring tiles, {off} of {step.size} samples differ from the model, "
                  f"{far} by more than {SAMPLE_TOLERANCE} (largest {int(step.max())})")


def read_write_log(path):
    """Write beats of the harness log as (clock, address, bytes), in store order."""
    beats = []
    if not os.path.exists(path):
        return None
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 3:
                continue
            beats.append((int(fields[0]), int(fields[1], 16), int(fields[2], 16).to_bytes(BEAT, "little")))
    return beats


def record_fields(beats):
    """(y values, mean, variance) of the five beats of one record."""
    values = np.frombuffer(b"".join(beats[:4]), dtype="<i2")
    stats = int.from_bytes(beats[4], "little")
    mean = stats & 0xFFFFFFFF
    mean -= (mean >> 31) << 32
    variance = (stats >> 32) & ((1 << 56) - 1)
    return tuple(int(v) for v in values), mean, variance


# Model runs

def stream_samples(frames, start, cfg, integer):
    """Normalized samples s_c(t) of an instance stream from frame start, integer or float."""
    chan, invalid = ss.channel_values(frames, start)
    power = search.stokes_i_int(chan) if integer else search.stokes_i_scaled(chan)
    samples, excise = search.integrate(power, invalid, cfg.nf, cfg.nt)
    out, _ = search.normalize(samples, excise, cfg.norm_log2, integer=integer)
    return out, int(excise.sum())


@dataclass
class TreeSearch:
    """A tree search of some blocks of one stream.

    Attributes:
        events: boxcar events in drain order, times at the top of the band.
        rows: per block (snr, sample, quiet) of tree_exec.boxcar_block.
        records: per block, per trial (y values, mean, variance) after the block.
        result: the Sifter result.
        saturated: sums clamped to 16 bits.
        blocks: blocks searched.
    """

    events: list
    rows: list
    records: list
    result: object
    saturated: int
    blocks: int


def tree_search(out, plan, cfg, blocks, integer=True):
    """Execute the plan and search blocks 0 to blocks - 1 as the boxcar stage does."""
    sweeps = plan.root_sweeps()
    need = search.BLOCK * blocks
    if out.shape[0] < need:
        out = np.concatenate([out, np.zeros((need - out.shape[0], out.shape[1]), dtype=out.dtype)])
    run = tree_exec.execute(plan.entries, plan.channels, plan.ndm, out[:need], blocks, integer=integer)
    if run.fault:
        raise tree.PlanFault(*run.fault)
    state = search.boxcar_state(plan.ndm, integer=integer)
    events = []
    rows = []
    records = []
    shift = cfg.box_shift
    for block in range(blocks):
        series = run.roots[block]
        mean = state.mean.copy()
        block_events, snr, place, quiet = tree_exec.boxcar_block(series, block, cfg, sweeps, state,
                                                                 integer=integer)
        events.extend(block_events)
        rows.append((snr, place, quiet))
        if integer:
            values = series.astype(np.int64)
            scaled = saturate(((values << 8) - mean[:, None] + (1 << (shift + 7))) >> (shift + 8),
                              search.BOX_W)[0]
            records.append([(tuple(int(v) for v in scaled[d, -HISTORY_VALUES:]), int(state.mean[d]),
                             int(state.var[d])) for d in range(plan.ndm)])
    result = search.Sifter(cfg, integer=integer).run(events)
    return TreeSearch(events, rows, records, result, run.saturated, blocks)


def direct_search(out, cfg, table, blocks, integer=True):
    """The model's direct search of the same samples, (events, rows, result)."""
    delay = search.delays(cfg, table)
    state = search.boxcar_state(cfg.ndm, integer=integer)
    events = []
    rows = []
    for block in range(blocks):
        series = search.dedisperse(out, delay, block)
        block_events, snr, place = search.boxcar_block(series, block, cfg, state, integer=integer)
        events.extend(block_events)
        rows.append((snr, place, np.full(cfg.ndm, block < cfg.warmup)))
    return events, rows, search.Sifter(cfg, integer=integer).run(events)


def best_near(rows, end, reach, integer):
    """Largest S/N of any searched trial, row and width whose sample lies within reach of end.

    Returns (snr, dm, sample, width_log2), or None. Samples are at the top of the band.
    """
    best = None
    for snr, place, quiet in rows:
        mask = (np.abs(place - end) <= reach) & ~np.asarray(quiet)[:, None, None]
        if not mask.any():
            continue
        values = np.where(mask, snr, -1.0)
        index = np.unravel_index(int(np.argmax(values)), values.shape)
        value = float(values[index])
        if integer:
            value /= 1 << search.SNR_FRAC_BITS
        if best is None or value > best[0]:
            best = (value, int(index[0]), int(place[index]), int(index[2]))
    return best


def warmup_of(inst):
    """Blocks of every trial without peaks, W + ceil(sweep_d / 256)."""
    return tree_exec.warmup_blocks(inst.cfg, inst.plan.root_sweeps())


# Candidate checks

def snr_close(got, want, tolerance=SNR_TOLERANCE):
    return abs(got - want) <= tolerance * want


def borderline_blocks(events, cfg):
    """Blocks holding a model peak within the S/N tolerance above the threshold."""
    level = cfg.snr_thresh * (1.0 + SNR_TOLERANCE)
    return {event.block for event in events if event.kind == search.PEAK and event.snr < level}


def match_exact(verdict, label, found, expected, cfg, events):
    """Design candidates against the integer model on the same ring samples.

    Time, DM and width must be equal and the S/N within SNR_TOLERANCE. The peak count and the
    DM extent must be equal unless the candidate's block holds a peak within the S/N tolerance
    of the threshold, which the design's S/N can put on either side. A candidate whose best
    peak lies within the tolerance of the threshold may be missing or extra.
    """
    threshold = cfg.snr_thresh / (1 << search.SNR_FRAC_BITS)
    margin = threshold * (1.0 + SNR_TOLERANCE)
    loose = borderline_blocks(events, cfg)
    left = list(found)
    exact = 0
    for want in expected:
        snr = want.snr / (1 << search.SNR_FRAC_BITS)
        hits = [got for got in left if (got.sample, got.dm, got.width_log2) == (want.sample, want.dm,
                                                                                  want.width_log2)
                and snr_close(got.snr, snr)]
        text = f"t {want.sample} DM {want.dm} w {1 << want.width_log2} S/N {snr:.2f} peaks {want.peaks} " \
               f"extent {want.dm_extent}"
        if not hits:
            if snr < margin:
                verdict.info(f"{label}: model {text} lies within the S/N tolerance of the threshold and "
                             f"was not found")
                continue
            near = [ss.describe(got) for got in left if abs(got.sample - want.sample) <= 64]
            verdict.check(False, f"{label}: model candidate {text} missing, design candidates near it: {near}")
            continue
        got = hits[0]
        left.remove(got)
        same = (got.peaks, got.dm_extent) == (want.peaks, want.dm_extent)
        if same:
            exact += 1
        elif want.block in loose:
            verdict.info(f"{label}: {ss.describe(got)} peaks {got.peaks} extent {got.dm_extent} against "
                         f"model {text}, in a block with a peak at the threshold")
        else:
            verdict.check(False, f"{label}: {ss.describe(got)} peaks {got.peaks} extent {got.dm_extent}, "
                          f"model {text}")
    # A peak at the threshold that only one side has can split a cluster, so an extra candidate
    # is allowed in such a block when its best peak is one of the model's peaks
    peaks = {(event.sample, event.dm, event.width_log2): event for event in events if event.kind == search.PEAK}
    for got in left:
        event = peaks.get((got.sample, got.dm, got.width_log2))
        if got.snr < margin:
            verdict.info(f"{label}: extra {ss.describe(got)} within the S/N tolerance of the threshold")
        elif event is not None and event.block in loose and \
                snr_close(got.snr, event.snr / (1 << search.SNR_FRAC_BITS)):
            verdict.info(f"{label}: extra {ss.describe(got)}, a model peak split from its cluster in a block "
                         f"with a peak at the threshold")
        else:
            verdict.check(False, f"{label}: extra candidate {ss.describe(got)} peaks {got.peaks} "
                          f"extent {got.dm_extent}")
    verdict.check(len(found) >= exact, f"{label}: {exact} of {len(expected)} model candidates equal in "
                  f"time, DM, width, peaks and extent, {len(found)} design candidates")
    return exact


def check_times(verdict, label, found, samples):
    """Every candidate time at the top of the band, not negative and inside the stream."""
    bad = [ss.describe(item) for item in found if not 0 <= item.sample < samples]
    verdict.check(not bad, f"{label}: every candidate time in 0 to {samples - 1}"
                  + (f", outside: {bad}" if bad else ""))


def check_instance_state(verdict, label, regs, prefix, saturated):
    """Running, no fault, no plan fault and the model's saturation count."""
    state = regs.get(f"{prefix}STATE")
    verdict.check(state is not None and state & (ss.STATE_MASK | ss.FAULT_MASK) == ss.STATE_RUNNING,
                  f"{label}: running with no fault (STATE {state if state is None else hex(state)})")
    fault = regs.get(f"{prefix}TREE_FAULT")
    verdict.check(fault == 0, f"{label}: TREE_FAULT {fault}")
    value = regs.get(f"{prefix}TREE_SAT_COUNT")
    verdict.check(value == saturated, f"{label}: TREE_SAT_COUNT {value}, model {saturated}")
    for name in ("QUEUE_DROP_COUNT", "QUOTA_DROP_COUNT"):
        verdict.check(regs.get(f"{prefix}{name}") == 0, f"{label}: {name} {regs.get(f'{prefix}{name}')}")


def model_stream(beats, config, later=()):
    """Channelizer frames of a run that starts with a commit of config before any sample."""
    return channelizer.run_stream(beats, io.reset_config(), io.startup_changes(config, later)).frames
