"""Tree test stimulus, plans, their loading, block rate, traffic and model runs."""

import json
import os
import sys
from dataclasses import dataclass, field

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))

import search_stim as ss  # noqa: E402
from search_stim import channelizer, io, search  # noqa: E402
from cor_model import search_sched, tree, tree_exec, tree_plan  # noqa: E402
from cor_model.fixed import saturate  # noqa: E402

# Tree registers of an instance and their fields
TREE_SAT_COUNT = 0xAC
TREE_MODE = 0xB0
TREE_ENTRIES = 0xB4
TREE_PLAN = 0xB8
TREE_STATE = 0xBC
TREE_FAULT = 0xC0
TREE_FAULT_ENTRY_MASK = 0x1FFFF
TREE_FAULT_RULE_SHIFT = 24
TREE_FAULT_RULE_MASK = 0x7
TRIG_STATUS = 0x98
TOKEN_LEVEL = 0x9C
TRIG_HELD = 1 << 4

# Fault causes of STATE
FAULT_SHIFT = 4
FAULT_WINDOW = 1
FAULT_OVERRUN = 3
FAULT_PLAN = 4

BEAT = search.BEAT_BYTES
RECORD_BEATS = search.RECORD_BYTES // BEAT
HISTORY_VALUES = 128

# Windows far apart, each large enough for a ring of 4,096 channels, for runs at any M
WIDE_BASE = 0x10_0000_0000
WIDE_STRIDE = 0x1000_0000

MEMORY_LATENCY = 100
RING_CLEAR_CLOCKS = 1200

# Clocks allowed beyond the scheduler model's longest wait, as in the mixed test: the
# pipeline from a tile's last input beat to its ring write, the drain of a job behind its
# record reads, and the counter's two clocks, with 1,000 more for the two memory round trips
# (an entry read and a source read) that start every tree job
MARGIN_CLOCKS = 3500
READ_CLOCKS = 400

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


# Loads from the interface's formulas, written apart from the model's

def ceil_div(numerator, denominator):
    return -(-int(numerator) // int(denominator))


def direct_load(cfg):
    """Admission load of a direct instance (Admission), with each job's first-window term E."""
    d_max = ceil_div(cfg.dm0 + (cfg.ndm - 1) * cfg.dm_step, 256)
    tiles = ceil_div(d_max + 256, 16) + 1
    jobs = ceil_div(cfg.ndm, 64)
    sizes = [cfg.ndm // jobs + (1 if j < cfg.ndm % jobs else 0) for j in range(jobs)]
    work = sum(max(128 * size, 9 * tiles) for size in sizes)
    first = sum(max(0, min(128 * size, 9 * tiles) - 64) for size in sizes)
    return ceil_div((8 * work + cfg.nf * first) << 10, cfg.nf * cfg.nt)


def tree_block_clocks(entries, ndm):
    """Nominal engine clocks of a tree block (Sharing the engine)."""
    return (entries - ndm) * 32 + ndm * 56 + 4096


def tree_load(entries, ndm, nt, m):
    """Admission load of a tree instance (Sharing the engine)."""
    return ceil_div((1 << 20) * tree_block_clocks(entries, ndm), 4 * nt * m)


# Plans

def tree_config(ndm, nt, nf, **settings):
    """SearchConfig of a tree instance: DM0 and DMSTEP are unused, so no delay wait is modelled."""
    return search.SearchConfig(ndm=ndm, dm0=0, dm_step=0, nt=nt, nf=nf, **settings)


def grid_sweeps(ndm, step):
    """Sweeps of trials d = 0 to N_DM - 1, one step of the grid apart."""
    return [step * d for d in range(ndm)]


def reference_plan(table, nf, sweeps, leaf_shift_max=tree.LEAF_SHIFT_MAX):
    """The reference builder's plan for the channels of the delay table at N_f and the trial sweeps."""
    return tree_plan.build_plan(search.table_entries(table, nf), list(sweeps), leaf_shift_max=leaf_shift_max)


# Instances

@dataclass
class TreeInstance(ss.Instance):
    """A tree instance: its search settings, plan and their place in its window.

    Attributes:
        plan: tree.Plan, from the reference builder or written by a test.
        plan_offset: plan offset in the window.
        state_offset: state area offset in the window.
        name: how the plan was built.

    cfg holds the boxcar and sifter settings with N_DM = plan.ndm. A plan that follows a grid
    may leave that grid in DM0 and DMSTEP, which tree mode does not use.
    """

    plan: tree.Plan = None
    plan_offset: int = 0
    state_offset: int = 0
    name: str = "reference"

    @property
    def base(self):
        return self.window_base

    @property
    def size(self):
        return self.window_size

    @size.setter
    def size(self, value):
        self.window_size = value

    @property
    def channels(self):
        return self.plan.channels

    def load(self, m=ss.M):
        return self.plan.load(self.cfg.nt, m)

    def plan_address(self):
        return self.window_base + self.plan_offset

    def state_address(self):
        return self.window_base + self.state_offset

    def state_last(self):
        """Last byte of the state area."""
        return self.state_address() + self.plan.state_bytes - 1

    def ring_bytes(self, samples):
        """Bytes of the filterbank ring that hold samples 0 to samples - 1."""
        return 16 * self.channels * tree.ceil_div(samples, search.TILE)

    def record_address(self, d):
        return search.record_address(d, self.channels, self.window_base)

    def registers(self):
        """(offset, value) of the four tree shadow registers."""
        values = tree.TreeConfig(self.channels, self.plan.count, self.plan_offset,
                                 self.state_offset).registers()
        return [(TREE_MODE, values["TREE_MODE"]), (TREE_ENTRIES, values["TREE_ENTRIES"]),
                (TREE_PLAN, values["TREE_PLAN"]), (TREE_STATE, values["TREE_STATE"])]


def is_tree(inst):
    return isinstance(inst, TreeInstance)


def wide_window(index):
    return WIDE_BASE + WIDE_STRIDE * index


def window_size(cfg, m):
    """Whole pages for the ring and the records of a direct instance."""
    return ceil_div(search.window_bytes(cfg.channels(m), cfg.ndm), search.PAGE_BYTES) * search.PAGE_BYTES


def make_instance(index, cfg, m, plan=None, name="reference", base=None):
    """Instance with the plan and state area where the builder's layout puts them.

    Without a plan the instance is a direct one. The window starts at base, ss.window_of(index)
    unless given, and ends at the layout's end, which lies past the ring and the records.
    """
    base = ss.window_of(index) if base is None else base
    if plan is None:
        return ss.Instance(cfg, base, window_size(cfg, m))
    if plan.ndm != cfg.ndm or plan.channels != cfg.channels(m):
        raise ValueError(f"instance {index}: plan of {plan.channels} channels and {plan.ndm} roots "
                         f"does not suit C {cfg.channels(m)}, N_DM {cfg.ndm}")
    place = plan.layout()
    return TreeInstance(cfg, base, place.window_bytes, plan=plan, plan_offset=place.plan_offset,
                        state_offset=place.state_offset, name=name)


def describe(inst, m=ss.M):
    plan = inst.plan
    sweeps = plan.root_sweeps()
    return (f"C {inst.channels}, N_DM {plan.ndm}, R {plan.count}, N_t {inst.cfg.nt}, N_f {inst.cfg.nf}, "
            f"bottom sweeps 0 to {max(sweeps)}, {len(tree.split_jobs(plan.count, plan.ndm))} jobs a block, "
            f"state area {plan.state_bytes} bytes, window {inst.size} bytes, load {inst.load(m)} "
            f"({100.0 * inst.load(m) / search.LOAD_LIMIT:.1f}% of the limit)")


def load_of(inst, m):
    if not is_tree(inst):
        return direct_load(inst.cfg)
    return tree_load(inst.plan.count, inst.cfg.ndm, inst.cfg.nt, m)


def model_load(inst, m):
    if not is_tree(inst):
        return search.load(inst.cfg)
    return inst.load(m)


def checked_loads(insts, m, fill=True):
    """Loads from the test's formulas, which must equal the model's, and their sum.

    With fill set the sum must lie within 1% below LOAD_LIMIT.
    """
    loads = [load_of(inst, m) for inst in insts]
    for index, inst in enumerate(insts):
        if loads[index] != model_load(inst, m):
            raise SystemExit(f"gen: instance {index} load {loads[index]} differs from the model's "
                             f"{model_load(inst, m)}")
    total = sum(loads)
    if total > search.LOAD_LIMIT or (fill and total < 0.99 * search.LOAD_LIMIT):
        raise SystemExit(f"gen: load sum {total} not within 1% below {search.LOAD_LIMIT}")
    return loads, total


# Registers

def write_instance(script, index, inst):
    """Shadow registers of a tree instance, the tree fields last."""
    ss.write_instance(script, index, inst)
    for offset, value in inst.registers():
        script.write(ss.inst_reg(index, offset), value)


def write_tree(script, index, inst):
    """Tree registers after the other shadow registers; a direct instance writes TREE_MODE 0."""
    if not is_tree(inst):
        script.write(ss.inst_reg(index, TREE_MODE), 0)
        return
    script.log(f"instance {index} tree plan of {inst.plan.count} entries ({inst.name})")
    for offset, value in inst.registers():
        script.write(ss.inst_reg(index, offset), value)


def commit(script, index, inst, m):
    ss.commit(script, index, ss.COMMIT_OK, ss.STATE_RUNNING)
    script.expect(ss.inst_reg(index, ss.LOAD), inst.load(m))


# Memory preload

def beat_lines(address, data, digits=0):
    """'address data' lines of bytes placed at a beat-aligned address, the last beat zero-filled.

    The address has at least digits hexadecimal digits.
    """
    if address % BEAT:
        raise ValueError(f"preload at {address:#x} is not beat aligned")
    data = bytes(data) + bytes(-len(data) % BEAT)
    return [f"{address + offset:0{digits}x} {int.from_bytes(data[offset:offset + BEAT], 'little'):0128x}"
            for offset in range(0, len(data), BEAT)]


def garbage(seed, size, stream=7700):
    """Random bytes, to stand for whatever the memory held before the stream."""
    rng = np.random.default_rng(stream + seed)
    return rng.integers(0, 256, size, dtype=np.uint8).tobytes()


def write_preload(path, pieces, digits=0):
    """Preload file of (address, bytes) pieces, returned as its beat count."""
    lines = []
    for address, data in pieces:
        lines.extend(beat_lines(address, data, digits))
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    return len(lines)


def plan_pieces(inst, seed, entries=None, stream=7700):
    """The plan image, of the plan's entries unless given, and a state area of random bytes."""
    image = tree.encode_plan(inst.plan.entries if entries is None else entries)
    return [(inst.plan_address(), image),
            (inst.state_address(), garbage(seed, inst.plan.state_bytes, stream))]


def write_plans(outdir, insts, name="plans.txt"):
    """The memory file of every tree instance's plan image, at its window base plus the plan offset."""
    pieces = [(inst.plan_address(), inst.plan.image()) for inst in insts if is_tree(inst)]
    return write_preload(os.path.join(outdir, name), pieces, digits=10)


# Script steps

def read_counters(script, index, prefix):
    """Instance counters and the tree registers under tags PREFIX<name>."""
    for name, offset in (("STATE", ss.STATE), ("LOAD", ss.LOAD), ("START_FRAME", ss.START_FRAME),
                         ("CAND_LEVEL", ss.CAND_LEVEL), ("EXCISED_COUNT", ss.EXCISED_COUNT),
                         ("QUOTA_DROP_COUNT", ss.QUOTA_DROP_COUNT),
                         ("QUEUE_DROP_COUNT", ss.QUEUE_DROP_COUNT), ("BLOCK_COUNT", ss.BLOCK_COUNT),
                         ("TREE_SAT_COUNT", TREE_SAT_COUNT), ("TREE_FAULT", TREE_FAULT)):
        script.read(ss.inst_reg(index, offset), f"{prefix}{name}")


def read_tree_state(script, index, tag=None):
    """TREE_FAULT and TREE_SAT_COUNT under tags TAG_<name>, inst<index> unless given."""
    tag = tag or f"inst{index}"
    script.read(ss.inst_reg(index, TREE_FAULT), f"{tag}_TREE_FAULT")
    script.read(ss.inst_reg(index, TREE_SAT_COUNT), f"{tag}_TREE_SAT_COUNT")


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
    """Write beats of the harness log as (clock, address, bytes), in store order, or None."""
    if not os.path.exists(path):
        return None
    beats = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 3:
                continue
            beats.append((int(fields[0]), int(fields[1], 16), int(fields[2], 16).to_bytes(BEAT, "little")))
    return beats


def check_start(verdict, regs, inst, m, frames, nt):
    """Instance 0's F0, plan load and block count, returned as (F0, samples, blocks)."""
    start = regs.get("inst0_START_FRAME")
    verdict.check(start is not None, f"START_FRAME read ({start})")
    if start is None:
        verdict.finish()
    verdict.check(regs.get("inst0_LOAD") == inst.load(m),
                  f"LOAD {regs.get('inst0_LOAD')}, plan load {inst.load(m)}")
    samples = (frames - start) // nt
    blocks = samples // search.BLOCK
    verdict.check(regs.get("inst0_BLOCK_COUNT") == blocks,
                  f"BLOCK_COUNT {regs.get('inst0_BLOCK_COUNT')}, expected {blocks} from F0 {start}")
    return start, samples, blocks


def check_ring(verdict, outdir, regs, inst, frames, start, count, blocks):
    """Instance 0's excised samples and ring tiles against the model, returned as (ring, integer, float samples)."""
    cfg = inst.cfg
    model_int, _ = stream_samples(frames, start, cfg, integer=True)
    model_float, _ = stream_samples(frames, start, cfg, integer=False)
    verdict.check(regs.get("inst0_EXCISED_COUNT") == ss.model_excised(frames[:count], start, cfg),
                  f"EXCISED_COUNT {regs.get('inst0_EXCISED_COUNT')}")
    memory = io.read_memory(os.path.join(outdir, "ring.txt"), search.BEAT_BYTES)
    ring, present = ring_samples(memory, inst.base, inst.channels, search.BLOCK * blocks)
    verdict.check(present.all(), f"every ring tile of the {blocks} blocks present "
                  f"({int(present.sum())} of {present.size})")
    compare_ring(verdict, "ring", ring, present, model_int)
    return ring, model_int, model_float


def check_candidates(verdict, regs, exact, cfg, reads, samples):
    """Instance 0's candidates against the integer model on its own ring, returned as read."""
    found = parse_candidates(regs, "cand0", reads)
    if found is None:
        verdict.check(False, "candidate reads missing from the log")
        verdict.finish()
    for item in found:
        verdict.info(f"design candidate {ss.describe(item)} peaks {item.peaks} extent {item.dm_extent}")
    verdict.check(len(exact.result.queued) < reads, f"{len(exact.result.queued)} model candidates, "
                  f"fewer than the {reads} read")
    match_exact(verdict, "candidates", found, exact.result.queued, cfg, exact.events)
    check_times(verdict, "candidates", found, samples)
    return found


def check_record_log(verdict, outdir, inst, records):
    """Instance 0's record write log against the model's records of every block."""
    log = read_write_log(os.path.join(outdir, "records.txt"))
    if log is None:
        verdict.check(False, "no record write log")
        verdict.finish()
    verdict.info(f"{len(log)} record beats written")
    check_records(verdict, record_writes(log, inst), records, inst)


def record_range(inst):
    """First and last byte of a tree instance's boxcar records."""
    return inst.record_address(0), inst.record_address(inst.plan.ndm) - 1


def record_writes(log, inst):
    """Values written to each beat of each trial's record, in store order."""
    writes = {}
    for _, address, data in log:
        offset = address - inst.record_address(0)
        d, beat = divmod(offset // search.BEAT_BYTES, RECORD_BEATS)
        writes.setdefault((d, beat), []).append(data)
    return writes


def check_records(verdict, writes, records, inst, shown=40):
    """Every trial's record once per block, each equal to the model's record of its own trial."""
    ndm = inst.plan.ndm
    blocks = len(records)
    counts = {}
    wrong = []
    for d in range(ndm):
        seen = [len(writes.get((d, beat), [])) for beat in range(RECORD_BEATS)]
        counts[tuple(seen)] = counts.get(tuple(seen), 0) + 1
        if seen != [blocks] * RECORD_BEATS:
            wrong.append(f"trial {d}: {seen} writes of its five beats")
            continue
        for block in range(blocks):
            got = record_fields([writes[(d, beat)][block] for beat in range(RECORD_BEATS)])
            want = records[block][d]
            if got == want:
                continue
            parts = []
            if got[0] != want[0]:
                first = next(k for k in range(len(want[0])) if got[0][k] != want[0][k])
                parts.append(f"y differs from value {first} ({got[0][first]}, model {want[0][first]})")
            if got[1] != want[1]:
                parts.append(f"mean {got[1]}, model {want[1]}")
            if got[2] != want[2]:
                parts.append(f"variance {got[2]}, model {want[2]}")
            held = [(k, e) for k in range(blocks) for e in range(ndm) if records[k][e] == got]
            wrong.append(f"trial {d} block {block}: {', '.join(parts)}; the written record is the model's "
                         f"record of (block, trial) {held[:3]}")
    verdict.info(f"record beat write counts over the trials: {counts}")
    verdict.extend(wrong[:shown])
    verdict.check(not wrong, f"{ndm} trials: each record written once per block for {blocks} blocks and equal "
                  f"to the model's record of its own trial ({len(wrong)} wrong)")


def record_fields(beats):
    """(y values, mean, variance) of the five beats of one record."""
    values = np.frombuffer(b"".join(beats[:4]), dtype="<i2")
    stats = int.from_bytes(beats[4], "little")
    mean = stats & 0xFFFFFFFF
    mean -= (mean >> 31) << 32
    variance = (stats >> 32) & ((1 << 56) - 1)
    return tuple(int(v) for v in values), mean, variance


# Stream timing at any M

def samples_for_frames(frames, m):
    return ss.samples_for_frames(frames, m)


def total_beats(frames, m):
    return ceil_div(samples_for_frames(frames, m), channelizer.BEAT_SAMPLES)


def ready_beats(cfg, start_frame, blocks, m, tile=True):
    """Beat at which each block's last needed sample has entered, at its row tile's end."""
    return ss.ready_beats(cfg, start_frame, blocks, m, tile)


def stream_of(inst, tree_clocks=None):
    """search_sched.Stream of an instance, tree jobs at their nominal charge unless given."""
    jobs = None
    if is_tree(inst):
        jobs = search_sched.TreeJobs(inst.plan.count, clocks=tree_clocks)
    return search_sched.Stream(inst.cfg, start=0, sk=False, tree=jobs)


def longest_job(inst, m):
    """Engine clocks of the instance's longest job at its charge."""
    if is_tree(inst):
        return max(job.nominal for job in tree.split_jobs(inst.plan.count, inst.cfg.ndm))
    cfg = inst.cfg
    return max(search.job_clocks(cfg, size) for size in search.job_sizes(cfg.ndm)) \
        * cfg.channels(m) / search.CHANNEL_BLOCK


def allowed_clocks(insts, frames, m, tree_clocks=None):
    """Clocks from a block's readiness by which it must be counted, for each instance.

    The scheduler model's longest wait for the instance with tree jobs, one job of every
    other instance for a grant order that differs from the model's, and the margin.
    tree_clocks maps an instance index to a function of (block, job) giving a tree job's
    clocks, for a plan that runs slower than its charge.
    """
    tree_clocks = tree_clocks or {}
    clocks = total_beats(frames, m) + 200000
    streams = [stream_of(inst, tree_clocks.get(index)) for index, inst in enumerate(insts)]
    result = search_sched.simulate(streams, m, clocks)
    waits = []
    for index in range(len(insts)):
        records = [record for record in result.blocks if record.inst == index]
        waits.append(max((record.finish - record.ready for record in records), default=0.0))
    jobs = [longest_job(inst, m) for inst in insts]
    allowed = []
    for index, wait in enumerate(waits):
        others = sum(job for other, job in enumerate(jobs) if other != index)
        allowed.append(int(wait + others + MARGIN_CLOCKS))
    return allowed, waits, jobs, result


def expected_blocks(frames, cfg, start_frame):
    return ss.expected_blocks(frames, cfg, start_frame)


def check_block_rate(verdict, regs, insts, frames, m, points, allowed, waits, skip=()):
    """BLOCK_COUNT at every checkpoint against the blocks ready, and the final count."""
    ss.check_block_rate(verdict, regs, insts, frames, m, points, allowed, waits, READ_CLOCKS, skip)


# Model runs

def normalize_power(power, invalid, cfg, integer=True):
    """Normalized samples s_c(t) of Stokes I frames and the excised sample count."""
    samples, excise = search.integrate(power, invalid, cfg.nf, cfg.nt)
    out, _ = search.normalize(samples, excise, cfg.norm_log2, integer=integer, zero_dm=cfg.zero_dm)
    return out, int(excise.sum())


def stream_samples(frames, start, cfg, integer=True):
    """Normalized samples s_c(t) of an instance stream from frame start, integer or float."""
    chan, invalid = ss.channel_values(frames, start)
    power = search.stokes_i_int(chan) if integer else search.stokes_i_scaled(chan)
    return normalize_power(power, invalid, cfg, integer)


def model_stream(beats, config, later=()):
    """Channelizer frames of a run that starts with a commit of config before any sample."""
    return channelizer.run_stream(beats, io.reset_config(), io.startup_changes(config, later)).frames


def save_power(outdir, frames):
    """Stokes I and the excision flags of every frame, for a check that needs the model from a
    start frame known only after the run."""
    chan, invalid = ss.channel_values(frames, 0)
    np.savez_compressed(os.path.join(outdir, "power.npz"), power=search.stokes_i_int(chan), invalid=invalid)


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
        run: the TreeRun of the plan's execution.
    """

    events: list
    rows: list
    records: list
    result: object
    saturated: int
    blocks: int
    run: object = None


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
    return TreeSearch(events, rows, records, result, run.saturated, blocks, run)


def whole_blocks(out, blocks=None):
    """Blocks that the samples hold in full, at most blocks."""
    count = out.shape[0] // search.BLOCK
    return count if blocks is None else min(count, blocks)


def model_search_saved(outdir, start_frame, cfg, plan, blocks):
    """Queued model candidates of a tree instance from the saved Stokes I, from start_frame on."""
    saved = np.load(os.path.join(outdir, "power.npz"))
    out, _ = normalize_power(saved["power"][start_frame:], saved["invalid"][start_frame:], cfg)
    return tree_search(out, plan, cfg, whole_blocks(out, blocks)).result.queued


def model_search_tree(frames, start_frame, cfg, plan, blocks=None):
    """Tree search of one instance stream in the integer model.

    Returns (events, result, count, run): the boxcar events with times referred to the
    top of the band, the Sifter result, the blocks searched and the TreeRun.
    """
    out, _ = stream_samples(frames, start_frame, cfg)
    count = whole_blocks(out, blocks)
    found = tree_search(out, plan, cfg, count)
    return found.events, found.result, count, found.run


def model_candidates(frames, inst, start_frame, blocks, table):
    """Queued model candidates of an instance, tree or direct."""
    if is_tree(inst):
        _, result, _, _ = model_search_tree(frames, start_frame, inst.cfg, inst.plan, blocks)
    else:
        _, _, result, _ = ss.model_search(frames, start_frame, inst.cfg, table, integer=True, blocks=blocks)
    return result.queued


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


# Candidate and state checks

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


def check_instance_state(verdict, label, regs, prefix, saturated=None, tree_mode=True):
    """Running with no fault and no candidate dropped, and for a tree instance no plan fault.

    With saturated given, TREE_SAT_COUNT must equal the model's count.
    """
    state = regs.get(f"{prefix}STATE")
    verdict.check(state is not None and state & (ss.STATE_MASK | ss.FAULT_MASK) == ss.STATE_RUNNING,
                  f"{label}: running with no fault (STATE {state if state is None else hex(state)})")
    if tree_mode:
        fault = regs.get(f"{prefix}TREE_FAULT")
        verdict.check(fault == 0, f"{label}: TREE_FAULT {fault}")
    if saturated is not None:
        value = regs.get(f"{prefix}TREE_SAT_COUNT")
        verdict.check(value == saturated, f"{label}: TREE_SAT_COUNT {value}, model {saturated}")
    for name in ("QUEUE_DROP_COUNT", "QUOTA_DROP_COUNT"):
        verdict.check(regs.get(f"{prefix}{name}") == 0, f"{label}: {name} {regs.get(f'{prefix}{name}')}")


def check_running(verdict, regs, index, inst):
    """check_instance_state of an instance read by run_script."""
    check_instance_state(verdict, f"instance {index}", regs, f"inst{index}_", tree_mode=is_tree(inst))


# Memory port traffic of tree instances

@dataclass
class Burst:
    """One burst of a watched range, with the clocks of its address and its last response."""

    area: int
    ident: int
    addr: int
    beats: int
    write: bool
    issued: int
    answered: int = None


def read_traffic(verdict, outdir):
    """Bursts of traffic.txt, in address order, each with its response clock."""
    path = os.path.join(outdir, "traffic.txt")
    if not os.path.exists(path):
        verdict.check(False, "traffic.txt is missing")
        return []
    bursts = []
    open_reads = {}
    open_writes = {}
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            try:
                clock, kind, area, ident = int(fields[0]), fields[1], int(fields[2]), int(fields[3])
                addr, length = int(fields[4], 16), int(fields[5])
            except (IndexError, ValueError):
                verdict.check(False, f"traffic.txt line {number} unreadable: {line.strip()}")
                return []
            if kind in ("ar", "aw"):
                burst = Burst(area, ident, addr, length + 1, kind == "aw", clock)
                bursts.append(burst)
                queue = open_writes if burst.write else open_reads
                queue.setdefault(ident, []).append(burst)
            elif kind in ("r", "b"):
                queue = (open_writes if kind == "b" else open_reads).get(ident, [])
                if not queue or queue[0].addr != addr:
                    verdict.check(False, f"traffic.txt line {number}: response of an unknown burst")
                    return []
                queue.pop(0).answered = clock
            else:
                verdict.check(False, f"traffic.txt line {number}: unknown kind {kind}")
                return []
    return bursts


@dataclass
class JobTiming:
    """Port-visible timing of one tree job."""

    block: int
    job: tree.Job
    start: int
    end: int = None
    row_writes: list = field(default_factory=list)
    source_reads: list = field(default_factory=list)

    @property
    def clocks(self):
        return None if self.end is None else self.end - self.start


# Clocks in which the adder forms one row from its sources (Tree executor in the
# architecture), added to the last read data of a job whose last entries are roots
ADDER_CLOCKS = 10


def slot_owner(plan):
    """State slot index to (entry, ring length) of the non-root entry that writes it."""
    owner = {}
    for index, entry in enumerate(plan.entries):
        if not entry.root:
            for slot in range(entry.row, entry.row + (1 << entry.ring)):
                owner[slot] = index
    return owner


def tree_job_timing(bursts, inst, area):
    """Timing of every tree job of one instance from its plan reads, state reads and row writes.

    A job starts at the first plan read of its first entry once the job before it has read
    all of its entries, because the engine reads no entry of a job before its start. It ends
    at its last row write, or, where its last entries are roots, at the last read data of
    its sources plus the adder's clocks, whichever is later, but no later than the next job
    of the instance starts, because a job starts only once the one before it has ended.
    """
    plan = inst.plan
    plan_low = inst.plan_address()
    plan_high = plan_low + tree.ENTRY_BYTES * plan.count - 1
    state_low = inst.state_address()
    state_high = state_low + plan.state_bytes - 1
    jobs = tree.split_jobs(plan.count, plan.ndm)
    owner = slot_owner(plan)
    entry_job = np.zeros(plan.count, dtype=np.int64)
    for number, job in enumerate(jobs):
        entry_job[job.first:job.first + job.count] = number
    ours = [burst for burst in bursts if burst.area == area]
    ours.sort(key=lambda burst: burst.issued)

    timings = []
    current = None
    covered = 0
    block = -1
    problems = []
    for burst in ours:
        if plan_low <= burst.addr <= plan_high and not burst.write:
            first = (burst.addr - plan_low) // tree.ENTRY_BYTES
            last = min(first + burst.beats * (BEAT // tree.ENTRY_BYTES), plan.count) - 1
            done = current is None or covered > current.job.first + current.job.count - 1
            if done:
                number = 0 if current is None else (jobs.index(current.job) + 1) % len(jobs)
                job = jobs[number]
                if number == 0:
                    block += 1
                if not first <= job.first <= last:
                    problems.append(f"plan read of entries {first} to {last} at clock {burst.issued}, "
                                    f"expected job entry {job.first} next")
                    return timings, problems
                current = JobTiming(block, job, burst.issued)
                timings.append(current)
                covered = first
            covered = max(covered, last + 1)
        elif current is not None and state_low <= burst.addr <= state_high:
            if burst.write:
                slot = (burst.addr - state_low) // tree.SLOT_BYTES
                entry = owner.get(slot)
                if entry is None:
                    problems.append(f"row write at {burst.addr:#x} to no row's slot")
                    continue

                # A row write may leave after the next job has started, so it goes to the
                # latest job that holds its entry
                mine = [timing for timing in timings if entry_job[entry] == jobs.index(timing.job)]
                if not mine:
                    problems.append(f"row write of entry {entry} at clock {burst.issued} before its job")
                    continue
                mine[-1].row_writes.append(burst)
            else:
                current.source_reads.append(burst)

    # A job ends no later than the next job of the instance starts
    for number, timing in enumerate(timings):
        ends = [burst.issued for burst in timing.row_writes]
        last_entry = plan.entries[timing.job.first + timing.job.count - 1]
        if last_entry.root:
            answered = [burst.answered for burst in timing.source_reads if burst.answered is not None]
            if answered:
                ends.append(max(answered) + ADDER_CLOCKS)
        timing.end = max(ends) if ends else None
        if timing.end is not None and number + 1 < len(timings):
            timing.end = min(timing.end, timings[number + 1].start)
    return timings, problems


# Direct instances that fill the load

def fill_direct(others, settings, nfs=(1,), nts=range(1, 65), ndms=(1,), step=256):
    """A direct configuration whose load brings the sum within 1% below LOAD_LIMIT.

    The delay DM0 grows the window fetch, and so the load, in steps of one row tile. Of the
    configurations that fit, the one with the smallest N_t and then the smallest D_max is
    taken, so that its blocks are many and ready early in the run, and the first in the order
    N_f, N_t, N_DM on a tie.
    """
    low = 0.99 * search.LOAD_LIMIT - others
    high = search.LOAD_LIMIT - others
    best = None
    for nf in nfs:
        for nt in nts:
            for ndm in ndms:
                for dm0 in range(0, 4096, 16):
                    cfg = search.SearchConfig(ndm=ndm, dm0=dm0 << 8, dm_step=step if ndm > 1 else 0,
                                              nt=nt, nf=nf, **settings)
                    if search.delay_max(cfg) > 4095:
                        break
                    load = direct_load(cfg)
                    if load > high:
                        break
                    if load >= low and (best is None or (nt, search.delay_max(cfg))
                                         < (best.nt, search.delay_max(best))):
                        best = cfg
    if best is None:
        raise SystemExit(f"gen: no direct configuration fills {low:.0f} to {high:.0f}")
    return best


# Run script of several instances

@dataclass
class Run:
    """A top-level tree run: instances, channelizer, stimulus and ring settings."""

    insts: list
    config: object
    table: object
    m: int
    frames: int
    nseg: int
    seg_log2: int
    checkpoints: tuple = ()
    dump_index: int = None


def tree_areas(insts):
    """Traffic area index of every tree instance, in instance order."""
    areas = {}
    for index, inst in enumerate(insts):
        if is_tree(inst):
            areas[index] = len(areas)
    return areas


def checkpoint_beats(run, total):
    return [int(total * fraction) for fraction in run.checkpoints]


def run_script(run, loads, total_beat_count, block_poll_clocks, dump_poll_clocks=0, candidates=None,
               stop_reads=(), settle_clocks=0, late=()):
    """The harness script of a run up to the end of the input and the final reads.

    candidates gives the number of candidates to read of each instance. The block counts of
    the instances in stop_reads are not polled, and settle_clocks more clocks pass before the
    final reads instead.
    """
    script = ss.channel_setup(run.config, run.table)
    script.add("mem_latency", MEMORY_LATENCY, MEMORY_LATENCY, 0)
    script.add("chan_ready", 100, 0)
    script.add("dump_ready", 100, 0)
    script.add("mem_load", "plans.txt")
    for index in tree_areas(run.insts):
        inst = run.insts[index]
        script.add("traffic_watch", f"{inst.window_base:x}", f"{inst.window_base + inst.window_size - 1:x}")
    ss.ring_setup(script, run.nseg, run.seg_log2)
    script.add("wait_clocks", RING_CLEAR_CLOCKS)

    def start(index, inst):
        ss.write_instance(script, index, inst)
        write_tree(script, index, inst)
        ss.commit(script, index, ss.COMMIT_OK, ss.STATE_RUNNING)
        script.expect(ss.inst_reg(index, ss.LOAD), loads[index])

    for index, inst in enumerate(run.insts):
        if index not in late:
            start(index, inst)
    script.add("adc", "beats.txt")
    script.add("mark", "adc")
    if late:
        script.poll(io.CHAN_ACTIVE, channelizer.size_code(run.m), 0x7, 40000)
        for index in late:
            start(index, run.insts[index])

    # Block counts while the input runs
    for point, beat in enumerate(checkpoint_beats(run, total_beat_count)):
        script.add("wait_beats", beat)
        script.add("mark", f"point{point}")
        for index in range(len(run.insts)):
            script.read(ss.inst_reg(index, ss.BLOCK_COUNT), f"point{point}_inst{index}")
        script.read(io.RING_DROP_COUNT, f"point{point}_RING_DROP_COUNT")
    script.add("wait_adc")
    script.add("mark", "end")
    for index in range(len(run.insts)):
        script.read(ss.inst_reg(index, ss.BLOCK_COUNT), f"end_inst{index}")

    # Every block searched, every span dumped
    for index, inst in enumerate(run.insts):
        if index in stop_reads:
            continue
        blocks = expected_blocks(run.frames, inst.cfg, 0)
        script.poll(ss.inst_reg(index, ss.BLOCK_COUNT), blocks, 0xFFFFFFFF, block_poll_clocks)
    script.add("wait_clocks", 3000 + settle_clocks)
    if run.dump_index is not None and dump_poll_clocks:
        script.poll(ss.inst_reg(run.dump_index, TRIG_STATUS), 0, TRIG_HELD, dump_poll_clocks)
    script.add("mark", "done")
    for index, inst in enumerate(run.insts):
        ss.read_counters(script, index)
        script.read(ss.inst_reg(index, TRIG_STATUS), f"inst{index}_TRIG_STATUS")
        read_tree_state(script, index)
        if candidates is not None:
            ss.read_candidates(script, index, min(candidates[index], search.QUEUE_DEPTH))
    for name in ("RING_STATUS", "RING_DROP_COUNT", "FRAME_DROP_COUNT", "FRAME_COUNT", "IRQ_STATUS"):
        script.read(getattr(io, name), name)
    script.add("mark", "final")
    script.add("stats")
    return script


# Global and dump checks

IRQ_FRAME_DROP = 1 << 3
IRQ_RING_FAULT = 1 << 4
IRQ_RING_DROP = 1 << 7


def check_globals(verdict, regs, run):
    """No frame dropped at the output or from the ring, the ring running with no fault."""
    for name in ("RING_DROP_COUNT", "FRAME_DROP_COUNT"):
        verdict.check(regs.get(name) == 0, f"{name} {regs.get(name)}")
    status = regs.get("RING_STATUS", 0)
    verdict.check(status & 0x7 == 1, f"RING_STATUS {status:#x}, running with no fault")
    irq = regs.get("IRQ_STATUS", 0)
    verdict.check(irq & (IRQ_FRAME_DROP | IRQ_RING_FAULT | IRQ_RING_DROP) == 0,
                  f"no drop or ring fault interrupt (IRQ_STATUS {irq:#x})")
    verdict.check(regs.get("FRAME_COUNT") == run.frames & 0xFFFFFFFF,
                  f"FRAME_COUNT {regs.get('FRAME_COUNT')}, expected {run.frames}")
    verdict.check(regs.get("chan_frames") == run.frames,
                  f"{regs.get('chan_frames')} frames on the channel stream, expected {run.frames}")
    for point in range(len(run.checkpoints)):
        drops = regs.get(f"point{point}_RING_DROP_COUNT")
        verdict.check(drops == 0, f"checkpoint {point}: RING_DROP_COUNT {drops}")


def check_dump_counts(verdict, regs, outdir, run, found):
    """Spans of the dumping instance: at least one sent, each the span of a queued candidate
    at the dump threshold, packets counted, refusals counted, and the span's data against the
    channel stream.
    """
    sys.path.insert(1, os.path.join(HERE, "..", "top_dump_span"))
    import dump_stim as ds
    from cor_model import trigger

    index = run.dump_index
    inst = run.insts[index]
    cfg = inst.cfg
    prefix = f"inst{index}_"
    start = regs.get(prefix + "START_FRAME", 0)
    packets = ds.read_packets(verdict, outdir)
    groups = ds.group_packets(packets)
    stream, problems = ds.stream_ring_frames(outdir)
    verdict.extend(problems)
    exact_slots = trigger.slot_stream(stream, run.seg_log2)
    over = [item for item in found if int(round(item.snr * (1 << search.SNR_FRAC_BITS))) >= cfg.dump_thresh]
    spans = {}
    for item in over:
        first, end, count = search.trigger_span(item, cfg, start, inst.dump_pre, inst.dump_post, run.m,
                                                run.seg_log2)
        spans[(first, end)] = (item, count)
    verdict.check(len(groups) >= 1, f"{len(groups)} spans dumped from {len(over)} candidates at the dump "
                  f"threshold")
    sent = 0
    for key in sorted(groups):
        got = groups[key]
        label = f"span {key[1]} of instance {key[0]}"
        verdict.check(key[0] == index, f"{label}: sent by the dumping instance")
        first, end = got[0].first, got[0].end
        match = spans.get((first, end))
        verdict.check(match is not None, f"{label}: frames {first} to {end} are the span of a queued "
                      f"candidate at the dump threshold")
        if match is not None:
            walk = ds.check_span(verdict, label, got, first, end, index, key[1], exact_slots, exact_slots,
                                 inst.pin_quota, lost=())
            verdict.check(not walk.cut, f"{label}: not cut at the quota")
        sent += len(got)
    verdict.check(regs.get(prefix + "DUMP_COUNT") == sent,
                  f"DUMP_COUNT {regs.get(prefix + 'DUMP_COUNT')}, {sent} packets received")
    refused = regs.get(prefix + "TRIG_REFUSED_COUNT")
    verdict.check(refused == len(over) - len(groups),
                  f"TRIG_REFUSED_COUNT {refused}, {len(over)} requests and {len(groups)} spans")


# Expected values handed from gen to check

@dataclass
class Expected:
    """A model candidate as the check compares it, S/N as the integer pipeline's code."""

    sample: int
    dm: int
    width_log2: int
    snr: int
    peaks: int = 0
    dm_extent: int = 0


def save_expected(outdir, data):
    with open(os.path.join(outdir, "expected.json"), "w", encoding="ascii") as handle:
        json.dump(data, handle, indent=1)


def load_expected(verdict, outdir):
    path = os.path.join(outdir, "expected.json")
    if not os.path.exists(path):
        verdict.check(False, "expected.json is missing")
        verdict.finish()
    with open(path, encoding="ascii") as handle:
        return json.load(handle)


def candidate_record(candidate):
    return [int(candidate.sample), int(candidate.dm), int(candidate.width_log2), int(candidate.snr),
            int(getattr(candidate, "peaks", 0)), int(getattr(candidate, "dm_extent", 0))]


def expected_candidates(records):
    return [Expected(*record) for record in records]


def check_expected_candidates(verdict, regs, index, inst, records, pulse_samples=()):
    """Queued candidates of an instance against the model's, and each pulse found."""
    cfg = inst.cfg
    expected = expected_candidates(records)
    found, _ = ss.parse_candidates(regs, index, min(len(expected) + 8, search.QUEUE_DEPTH))
    found = [item for item in found if any(item.words)]
    threshold = cfg.snr_thresh / (1 << search.SNR_FRAC_BITS)
    ss.match_sets(verdict, f"instance {index}", found, expected, threshold)
    for sample in pulse_samples:
        hits = [item for item in found if abs(item.sample - sample) <= max(1 << item.width_log2, 2)]
        verdict.check(bool(hits), f"instance {index}: pulse ending at sample {sample} found "
                      f"({[ss.describe(item) for item in hits]})")
    return found
