"""Tree instances beside direct ones: preloads, scripts, ring leaves and model runs."""

import os
import sys
from dataclasses import dataclass, replace

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import iso_stim as iso  # noqa: E402
import search_stim as ss  # noqa: E402
import tree_stim as shared  # noqa: E402
from search_stim import channelizer, io, search  # noqa: E402
from cor_model import checker, tree, tree_exec  # noqa: E402
from tree_stim import FAULT_PLAN, FAULT_WINDOW, TREE_FAULT, TREE_FAULT_RULE_SHIFT, TREE_SAT_COUNT  # noqa: E402,F401
from tree_stim import dump_ring  # noqa: E402,F401

# The harness's rule fields for every burst of a window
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

# Random stream of the bytes that a state area holds before the stream
GARBAGE_STREAM = 7900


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


def make_tree(index, cfg, table, sweeps, leaf_shift_max=tree.LEAF_SHIFT_MAX):
    """Tree instance with the reference plan, placed where the builder's layout puts it."""
    plan = shared.reference_plan(table, cfg.nf, sweeps, leaf_shift_max=leaf_shift_max)
    return shared.make_instance(index, replace(cfg, ndm=plan.ndm), M, plan)


def describe(inst):
    plan = inst.plan
    return (f"C {inst.channels}, N_DM {plan.ndm}, R {plan.count}, N_t {inst.cfg.nt}, "
            f"{len(tree.split_jobs(plan.count, plan.ndm))} jobs a block, state area "
            f"{plan.state_bytes} bytes at {inst.state_offset:#x}, window {inst.size:#x}, load "
            f"{inst.load()}")


def write_tree(script, index, inst, size=None):
    """Shadow registers of a tree instance, the tree fields last, in a window of size if given."""
    shared.write_instance(script, index, inst if size is None else replace(inst, window_size=size))


def commit_tree(script, index, inst):
    shared.commit(script, index, inst, M)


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

def write_preload(outdir, name, pieces):
    """Preload file of (address, bytes) pieces, returned as its beat count."""
    return shared.write_preload(os.path.join(outdir, name), pieces)


def plan_pieces(inst, seed, entries=None):
    """The plan image, of the plan's entries unless given, and a state area of random bytes."""
    return shared.plan_pieces(inst, seed, entries, GARBAGE_STREAM)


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


# Ring leaves and state row writes

def ring_leaves(outdir, name, inst, count):
    """Samples s_c(t) for t below count from a ring dump, as (count, C), or None if a tile is missing."""
    path = os.path.join(outdir, name)
    if not os.path.exists(path):
        return None, f"{name} missing"
    tiles = tree.ceil_div(count, search.TILE)
    if tiles > search.RING_TILES:
        return None, f"{count} samples exceed the ring"
    memory = io.read_memory(path, BEAT)
    out, present = shared.ring_samples(memory, inst.base, inst.channels, search.TILE * tiles)
    if not present.all():
        return None, f"ring tile {int(np.flatnonzero(~present)[0])} never written"
    return out[:count], None


def read_write_log(outdir, name):
    """Write beats of the harness log as (clock, address, bytes), in store order, or None."""
    return shared.read_write_log(os.path.join(outdir, name))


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
