"""Tree instances beside direct ones: plans, preloads, scripts, ring leaves and model runs."""

import os
import sys
from dataclasses import dataclass, replace

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import iso_stim as iso  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import channelizer, io, search  # noqa: E402
from cor_model import checker, tree, tree_exec, tree_plan  # noqa: E402

# Tree registers of an instance
TREE_SAT_COUNT = 0xAC
TREE_MODE = 0xB0
TREE_ENTRIES = 0xB4
TREE_PLAN = 0xB8
TREE_STATE = 0xBC
TREE_FAULT = 0xC0
TREE_RULE_SHIFT = 24
TREE_ENTRY_MASK = (1 << 17) - 1

# Fault causes and the harness's rule fields for every burst of a window
FAULT_WINDOW = 1
FAULT_PLAN = 4
RULE_BOTH = 2
RULE_ANY_ID = 16

BEAT = search.BEAT_BYTES
SLOT = tree.SLOT_BYTES
M = ss.M
FRAME_CLOCKS = M // 4

# Clocks for a faulted instance's issued bursts to complete, and for counting its quiet port
IN_FLIGHT_CLOCKS = 400
STOPPED_CLOCKS = 12000

# Clocks after the input ends for the last blocks to be searched
FINISH_CLOCKS = 30000

READS = 24


def direct_configs():
    """Three direct instances searching width-8 pulses, about 7.6 million of load together."""
    common = dict(nsk=256, norm_log2=5, dump_thresh=0xFFFF, box_shift=0, time_tol=8, warmup=1)
    return [
        search.SearchConfig(ndm=8, dm0=0, dm_step=768, nt=1, nf=4, snr_thresh=7 << 8,
                            dm_tol=3, width_tol=2, block_quota=16, **common),
        search.SearchConfig(ndm=8, dm0=256, dm_step=512, nt=2, nf=2, snr_thresh=(13 << 8) // 2,
                            dm_tol=2, width_tol=1, block_quota=8, **common),
        search.SearchConfig(ndm=12, dm0=1024, dm_step=512, nt=1, nf=4, snr_thresh=(15 << 8) // 2,
                            dm_tol=4, width_tol=2, block_quota=12, **common),
    ]


def direct_instances():
    return [ss.Instance(cfg, ss.window_of(index)) for index, cfg in enumerate(direct_configs())]


def tree_config(ndm, nt, nf, snr_thresh=7 << 8, block_quota=16, dm_tol=3, time_tol=8,
                width_tol=2):
    """Search settings of a tree instance. DM0 and DMSTEP are 0, so D_max is 0 as for a tree block."""
    return search.SearchConfig(ndm=ndm, dm0=0, dm_step=0, nt=nt, nf=nf, nsk=256, norm_log2=5,
                               snr_thresh=snr_thresh, dump_thresh=0xFFFF, box_shift=0, warmup=1,
                               dm_tol=dm_tol, time_tol=time_tol, width_tol=width_tol,
                               block_quota=block_quota)


@dataclass
class TreeInstance:
    """A tree instance: search settings, plan and its place in the window."""

    cfg: search.SearchConfig
    plan: tree.Plan
    base: int
    size: int
    plan_offset: int
    state_offset: int

    @property
    def channels(self):
        return self.plan.channels

    def load(self, m=M):
        return self.plan.load(self.cfg.nt, m)

    def plan_address(self):
        return self.base + self.plan_offset

    def state_address(self):
        return self.base + self.state_offset

    def state_last(self):
        """Last byte of the state area."""
        return self.state_address() + self.plan.state_bytes - 1

    def ring_bytes(self, samples):
        return 16 * self.channels * tree.ceil_div(samples, search.TILE)

    def registers(self):
        values = tree.TreeConfig(self.channels, self.plan.count, self.plan_offset,
                                 self.state_offset).registers()
        return [(TREE_MODE, values["TREE_MODE"]), (TREE_ENTRIES, values["TREE_ENTRIES"]),
                (TREE_PLAN, values["TREE_PLAN"]), (TREE_STATE, values["TREE_STATE"])]


def make_tree(index, cfg, table, sweeps, leaf_shift_max=tree.LEAF_SHIFT_MAX):
    """Tree instance with the reference plan, placed where the builder's layout puts it."""
    plan = tree_plan.build_plan(search.table_entries(table, cfg.nf), list(sweeps),
                                leaf_shift_max=leaf_shift_max)
    cfg = replace(cfg, ndm=plan.ndm)
    place = plan.layout()
    return TreeInstance(cfg, plan, ss.window_of(index), place.window_bytes, place.plan_offset,
                        place.state_offset)


def describe(inst):
    plan = inst.plan
    return (f"C {inst.channels}, N_DM {plan.ndm}, R {plan.count}, N_t {inst.cfg.nt}, "
            f"{len(tree.split_jobs(plan.count, plan.ndm))} jobs a block, state area "
            f"{plan.state_bytes} bytes at {inst.state_offset:#x}, window {inst.size:#x}, load "
            f"{inst.load()}")


def write_tree(script, index, inst, size=None):
    """Shadow registers of a tree instance, the tree fields last."""
    window = inst.size if size is None else size
    ss.write_instance(script, index, ss.Instance(inst.cfg, inst.base, window))
    for offset, value in inst.registers():
        script.write(ss.inst_reg(index, offset), value)


def commit_tree(script, index, inst):
    ss.commit(script, index, ss.COMMIT_OK, ss.STATE_RUNNING)
    script.expect(ss.inst_reg(index, ss.LOAD), inst.load())


def configure(script, directs, trees, config, table, irq_enable=0):
    """Channelizer, ring, direct instances and tree instances, before the first sample.

    trees maps an instance index to its TreeInstance.
    """
    for line in ss.channel_setup(config, table).lines:
        script.add(line)
    ss.ring_setup(script, iso.NSEG, iso.SEG_LOG2)
    script.add("wait_clocks", iso.RING_CLEAR_CLOCKS)
    for index, inst in enumerate(directs):
        ss.write_instance(script, index, inst)
        script.write(ss.inst_reg(index, iso.INST_IRQ_ENABLE), irq_enable)
        ss.commit(script, index, ss.COMMIT_OK, ss.STATE_RUNNING)
        script.write(ss.inst_reg(index, ss.INST_IRQ_STATUS), 0x3F)
    for index, inst in trees.items():
        write_tree(script, index, inst)
        script.write(ss.inst_reg(index, iso.INST_IRQ_ENABLE), irq_enable)
        commit_tree(script, index, inst)
        script.write(ss.inst_reg(index, ss.INST_IRQ_STATUS), 0x3F)


# Memory preload

def beat_lines(address, data):
    """'address data' lines of bytes at a beat-aligned address, the last beat zero-filled."""
    if address % BEAT:
        raise ValueError(f"preload at {address:#x} is not beat aligned")
    data = bytes(data) + bytes(-len(data) % BEAT)
    return [f"{address + offset:x} {int.from_bytes(data[offset:offset + BEAT], 'little'):0128x}"
            for offset in range(0, len(data), BEAT)]


def garbage(seed, size):
    """Random bytes standing for what the state area held before the stream."""
    rng = np.random.default_rng(7900 + seed)
    return rng.integers(0, 256, size, dtype=np.uint8).tobytes()


def write_preload(outdir, name, pieces):
    """Preload file of (address, bytes) pieces, returned as its beat count."""
    lines = []
    for address, data in pieces:
        lines.extend(beat_lines(address, data))
    with open(os.path.join(outdir, name), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    return len(lines)


def plan_pieces(inst, seed, entries=None):
    """The plan image and a state area of random bytes."""
    image = tree.encode_plan(inst.plan.entries if entries is None else entries)
    return [(inst.plan_address(), image), (inst.state_address(), garbage(seed, inst.plan.state_bytes))]


def entry_beat(inst, entries, index):
    """The plan beat holding entry ``index`` of ``entries``, as one preload piece."""
    first = index - index % (BEAT // tree.ENTRY_BYTES)
    address = inst.plan_address() + tree.ENTRY_BYTES * first
    if address % BEAT:
        raise ValueError("the plan offset is not beat aligned")
    return address, tree.encode_plan(entries[first:first + BEAT // tree.ENTRY_BYTES])


def quiet_rules(script, inst):
    """Count every burst of either direction and any ID inside an instance window."""
    script.add("mem_rule", RULE_BOTH, RULE_ANY_ID, f"{inst.base:x}",
               f"{inst.base + inst.size - 1:x}", 0, 0, 0)


def read_counters(script, index, prefix):
    """Instance counters and the tree registers under tags PREFIX<index>_<name>."""
    iso.read_counters(script, index, prefix)
    script.read(ss.inst_reg(index, TREE_SAT_COUNT), f"{prefix}{index}_TREE_SAT_COUNT")
    script.read(ss.inst_reg(index, TREE_FAULT), f"{prefix}{index}_TREE_FAULT")
    script.read(ss.inst_reg(index, ss.INST_IRQ_STATUS), f"{prefix}{index}_IRQ_STATUS")


def dump_ring(script, inst, samples, name):
    script.add("dump", f"{inst.base:x}", f"{inst.ring_bytes(samples):x}", name)


# Ring leaves and state row writes

def ring_leaves(outdir, name, inst, count):
    """Samples s_c(t) for t below count from a ring dump, as (count, C), or None if a tile is missing."""
    path = os.path.join(outdir, name)
    if not os.path.exists(path):
        return None, f"{name} missing"
    memory = io.read_memory(path, BEAT)
    channels = inst.channels
    tiles = tree.ceil_div(count, search.TILE)
    if tiles > search.RING_TILES:
        return None, f"{count} samples exceed the ring"
    out = np.zeros((tiles * search.TILE, channels), dtype=np.int64)
    tile_bytes = 16 * channels
    for tile in range(tiles):
        start = inst.base + tile_bytes * tile
        chunk = [memory.get(start + offset) for offset in range(0, tile_bytes, BEAT)]
        if any(beat is None for beat in chunk):
            return None, f"ring tile {tile} never written"
        raw = np.frombuffer(b"".join(chunk), dtype=np.int8).astype(np.int64)

        # Beat q holds channels 4q to 4q + 3, 16 samples each
        out[search.TILE * tile:search.TILE * (tile + 1)] = \
            raw.reshape(channels, search.TILE).T
    return out[:count], None


def read_write_log(outdir, name):
    """Write beats of the harness log as (clock, address, bytes), in store order, or None."""
    path = os.path.join(outdir, name)
    if not os.path.exists(path):
        return None
    beats = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 3:
                continue
            beats.append((int(fields[0]), int(fields[1], 16),
                          int(fields[2], 16).to_bytes(BEAT, "little")))
    return beats


@dataclass
class TreeModel:
    """A tree search of one stream from ring leaves.

    Attributes:
        result: Sifter result.
        saturated: sums clamped to 16 bits.
        writes: per slot, the 512 bytes written in each block, in block order.
        blocks: blocks executed.
    """

    result: object
    saturated: int
    writes: dict
    blocks: int


def tree_model(leaves, inst, blocks):
    """Execute the plan over blocks 0 to blocks - 1 and search the roots as the boxcar stage does."""
    plan = inst.plan
    need = search.BLOCK * blocks
    if leaves.shape[0] < need:
        raise ValueError(f"{leaves.shape[0]} leaf samples for {blocks} blocks")
    engine = tree_exec.TreeExecutor(plan.entries, plan.channels, plan.ndm, integer=True)
    samples = tree_exec.leaf_samples(leaves[:need])
    state = search.boxcar_state(plan.ndm, integer=True)
    sweeps = plan.root_sweeps()
    events = []
    writes = {}
    for block in range(blocks):
        roots = engine.run_block(samples, block)
        for entry in plan.entries:
            if entry.root:
                continue
            slot = entry.row + block % (1 << entry.ring)
            writes.setdefault(slot, []).append(engine.memory[slot].astype("<i2").tobytes())
        block_events, _, _, _ = tree_exec.boxcar_block(roots, block, inst.cfg, sweeps, state)
        events.extend(block_events)
    result = search.Sifter(inst.cfg, integer=True).run(events)
    return TreeModel(result, engine.saturated, writes, blocks)


def check_row_writes(verdict, label, log, inst, model):
    """Every logged write beat of the state area against the model's rows, slot by slot, in order."""
    if log is None:
        verdict.check(False, f"{label}: no write log of the state area")
        return
    base = inst.state_address()
    seen = {}
    for _, address, data in log:
        offset = address - base
        if not 0 <= offset < inst.plan.state_bytes:
            verdict.check(False, f"{label}: logged write at {address:#x} outside the state area")
            continue
        seen.setdefault(offset // BEAT, []).append(data)
    wrong = 0
    count = 0
    first = None
    for slot in range(inst.plan.state_slots):
        expected = model.writes.get(slot, [])
        for beat in range(SLOT // BEAT):
            want = [value[BEAT * beat:BEAT * (beat + 1)] for value in expected]
            got = seen.pop(slot * SLOT // BEAT + beat, [])
            count += len(want)
            if got != want:
                wrong += 1
                if first is None:
                    bad = next((k for k, (a, b) in enumerate(zip(got, want)) if a != b),
                               min(len(got), len(want)))
                    first = (f"slot {slot} beat {beat}: {len(got)} writes, {len(want)} in the "
                             f"model, first difference at write {bad}")
    verdict.check(wrong == 0 and count > 0 and not seen,
                  f"{label}: {count} row beats of {model.blocks} blocks against the model, "
                  f"{wrong} beat addresses differ" + (f" ({first})" if first else "")
                  + (f", {len(seen)} unexpected beat addresses" if seen else ""))


def check_tree_stream(verdict, label, regs, outdir, inst, index, start, blocks, prefix,
                      ring_name, log=None, sat_before=0):
    """Candidates, saturation count and optionally the row writes of a tree stream from F0."""
    leaves, problem = ring_leaves(outdir, ring_name, inst, search.BLOCK * blocks)
    if leaves is None:
        verdict.check(False, f"{label}: ring leaves unreadable, {problem}")
        return None
    model = tree_model(leaves, inst, blocks)
    found = iso.parse_tagged(regs, f"{prefix}{index}_queue", READS)
    threshold = inst.cfg.snr_thresh / (1 << search.SNR_FRAC_BITS)
    verdict.info(f"{label}: F0 {start}, {blocks} blocks, {len(found)} design and "
                 f"{len(model.result.queued)} model candidates")
    verdict.check(len(model.result.queued) >= 1, f"{label}: model candidates to compare")
    ss.match_sets(verdict, label, found, model.result.queued, threshold)
    saturated = regs.get(f"{prefix}{index}_TREE_SAT_COUNT")
    verdict.check(saturated is not None and saturated - sat_before == model.saturated,
                  f"{label}: TREE_SAT_COUNT grew by "
                  f"{None if saturated is None else saturated - sat_before}, model "
                  f"{model.saturated}")
    if log is not None:
        check_row_writes(verdict, label, log, inst, model)
    return model


# Direct instances

def check_direct(verdict, label, regs, prefix, index, cfg, frames, model_frames, table, found,
                 total_frames, start=None, blocks=None):
    """A direct instance's stream against the model, with nothing dropped."""
    start = regs.get(f"{prefix}{index}_START_FRAME") if start is None else start
    if start is None:
        verdict.check(False, f"{label}: START_FRAME not read")
        return None
    if blocks is None:
        blocks = iso.check_block_count(verdict, label, regs.get(f"{prefix}{index}_BLOCK_COUNT"),
                                       total_frames, cfg, start)
    for counter in ("QUEUE_DROP_COUNT", "QUOTA_DROP_COUNT"):
        value = regs.get(f"{prefix}{index}_{counter}")
        verdict.check(value == 0, f"{label}: {counter} {value}")
    state = regs.get(f"{prefix}{index}_STATE", 0)
    verdict.check(state & (ss.STATE_MASK | ss.FAULT_MASK) == ss.STATE_RUNNING,
                  f"{label}: running with no fault (STATE {state:#x})")
    result = iso.model_search_frames(model_frames, start, cfg, table, blocks)
    verdict.info(f"{label}: F0 {start}, {blocks} blocks, {len(found)} design and "
                 f"{len(result.queued)} model candidates")
    ss.match_sets(verdict, label, found, result.queued,
                  cfg.snr_thresh / (1 << search.SNR_FRAC_BITS))
    return result


def tree_state_ok(verdict, label, regs, prefix, index, fault=0):
    """Running with no fault, and TREE_FAULT still showing the last plan fault, if any."""
    state = regs.get(f"{prefix}{index}_STATE", 0)
    verdict.check(state & (ss.STATE_MASK | ss.FAULT_MASK) == ss.STATE_RUNNING,
                  f"{label}: running with no fault (STATE {state:#x})")
    value = regs.get(f"{prefix}{index}_TREE_FAULT")
    verdict.check(value == fault, f"{label}: TREE_FAULT {value}, expected {fault}")
    for counter in ("QUEUE_DROP_COUNT",):
        value = regs.get(f"{prefix}{index}_{counter}")
        verdict.check(value == 0, f"{label}: {counter} {value}")


def frames_of_chan(outdir, name):
    """Frames recorded in one channel record file."""
    tdata, tlast, tuser = checker.read_beats(os.path.join(outdir, name))
    return checker.parse_chan_stream(tdata, tlast, tuser)[0]


def model_stream(beats, config):
    """Channelizer frames of a run whose mode is committed before the first sample."""
    change = channelizer.ModeChange(0, config, ss.FIRST_HOP)
    return channelizer.run_stream(beats, config, [change]).frames
