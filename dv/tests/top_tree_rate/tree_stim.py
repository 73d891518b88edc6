"""Tree test stimulus, plan images, loads, block rate, traffic and model runs."""

import os
import sys
from dataclasses import dataclass, field

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import search_stim as ss  # noqa: E402
from search_stim import channelizer, io, search  # noqa: E402
from cor_model import search_sched, tree, tree_exec, tree_plan  # noqa: E402

# Tree registers of an instance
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

FAULT_SHIFT = 4
FAULT_OVERRUN = 3
FAULT_PLAN = 4

# Windows far apart, each large enough for a ring of 4,096 channels
WINDOW_BASE = 0x10_0000_0000
WINDOW_STRIDE = 0x1000_0000

BEAT_BYTES = 64
MEMORY_LATENCY = 100
RING_CLEAR_CLOCKS = 1200

# Clocks allowed beyond the scheduler model's longest wait, as in the mixed test: the
# pipeline from a tile's last input beat to its ring write, the drain of a job behind its
# record reads, and the counter's two clocks, with 1,000 more for the two memory round trips
# (an entry read and a source read) that start every tree job
MARGIN_CLOCKS = 3500
READ_CLOCKS = 400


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


# Instances

@dataclass
class TreeSetup:
    """A tree instance's plan, its placement and the reason it was built."""

    plan: tree.Plan
    place: tree.Layout
    name: str = "reference"


def tree_config(ndm, nt, nf, **settings):
    """SearchConfig of a tree instance: DM0 and DMSTEP are unused, so no delay wait is modelled."""
    return search.SearchConfig(ndm=ndm, dm0=0, dm_step=0, nt=nt, nf=nf, **settings)


def reference_plan(table, nf, ndm):
    """The reference builder's plan for sweeps 0 to N_DM - 1 samples."""
    return tree_plan.build_plan(search.table_entries(table, nf), list(range(ndm)))


def window_size(cfg, m, setup=None):
    """Window for the ring and the records, and for a tree instance its plan and state area."""
    size = search.window_bytes(cfg.channels(m), cfg.ndm)
    if setup is not None:
        size = max(size, setup.place.window_bytes)
    return ceil_div(size, search.PAGE_BYTES) * search.PAGE_BYTES


def make_instance(index, cfg, m, plan=None, name="reference"):
    """ss.Instance with a tree attribute, None for direct mode."""
    setup = None
    if plan is not None:
        if plan.ndm != cfg.ndm or plan.channels != cfg.channels(m):
            raise ValueError(f"instance {index}: plan of {plan.channels} channels and {plan.ndm} roots "
                             f"does not suit C {cfg.channels(m)}, N_DM {cfg.ndm}")
        setup = TreeSetup(plan, plan.layout(), name)
    inst = ss.Instance(cfg, WINDOW_BASE + WINDOW_STRIDE * index, window_size(cfg, m, setup))
    inst.tree = setup
    return inst


def load_of(inst, m):
    if inst.tree is None:
        return direct_load(inst.cfg)
    return tree_load(inst.tree.plan.count, inst.cfg.ndm, inst.cfg.nt, m)


def model_load(inst, m):
    if inst.tree is None:
        return search.load(inst.cfg)
    return inst.tree.plan.load(inst.cfg.nt, m)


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


# Registers and memory

def write_tree(script, index, inst):
    """Tree registers after the other shadow registers; a direct instance writes TREE_MODE 0."""
    if inst.tree is None:
        script.write(ss.inst_reg(index, TREE_MODE), 0)
        return
    plan, place = inst.tree.plan, inst.tree.place
    regs = tree.TreeConfig(plan.channels, plan.count, place.plan_offset, place.state_offset).registers()
    script.log(f"instance {index} tree plan of {plan.count} entries ({inst.tree.name})")
    for name, offset in (("TREE_MODE", TREE_MODE), ("TREE_ENTRIES", TREE_ENTRIES), ("TREE_PLAN", TREE_PLAN),
                         ("TREE_STATE", TREE_STATE)):
        script.write(ss.inst_reg(index, offset), regs[name])


def image_lines(address, image):
    """'address data' lines of a byte image at a beat-aligned address, little-endian beats."""
    if address % BEAT_BYTES:
        raise ValueError(f"image address {address:#x} is not beat aligned")
    image = bytes(image) + bytes(-len(image) % BEAT_BYTES)
    lines = []
    for offset in range(0, len(image), BEAT_BYTES):
        value = int.from_bytes(image[offset:offset + BEAT_BYTES], "little")
        lines.append(f"{address + offset:010x} {value:0128x}")
    return lines


def write_plans(outdir, insts, name="plans.txt"):
    """The memory file of every tree instance's plan image, at its window base plus the plan offset."""
    lines = []
    for inst in insts:
        if inst.tree is not None:
            lines += image_lines(inst.window_base + inst.tree.place.plan_offset, inst.tree.plan.image())
    with open(os.path.join(outdir, name), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    return len(lines)


def read_tree_state(script, index, tag=None):
    tag = tag or f"inst{index}"
    script.read(ss.inst_reg(index, TREE_FAULT), f"{tag}_TREE_FAULT")
    script.read(ss.inst_reg(index, TREE_SAT_COUNT), f"{tag}_TREE_SAT_COUNT")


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
    if inst.tree is not None:
        jobs = search_sched.TreeJobs(inst.tree.plan.count, clocks=tree_clocks)
    return search_sched.Stream(inst.cfg, start=0, sk=False, tree=jobs)


def longest_job(inst, m):
    """Engine clocks of the instance's longest job at its charge."""
    if inst.tree is not None:
        return max(job.nominal for job in tree.split_jobs(inst.tree.plan.count, inst.cfg.ndm))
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

def normalized(frames, start_frame, cfg):
    """Integer normalized samples s_c(t) of an instance stream from start_frame on."""
    chan, invalid = ss.channel_values(frames, start_frame)
    samples, excise = search.integrate(search.stokes_i_int(chan), invalid, cfg.nf, cfg.nt)
    out, _ = search.normalize(samples, excise, cfg.norm_log2, integer=True, zero_dm=cfg.zero_dm)
    return out


def save_power(outdir, frames):
    """Stokes I and the excision flags of every frame, for a check that needs the model from a
    start frame known only after the run."""
    chan, invalid = ss.channel_values(frames, 0)
    np.savez_compressed(os.path.join(outdir, "power.npz"), power=search.stokes_i_int(chan), invalid=invalid)


def model_search_saved(outdir, start_frame, cfg, plan, blocks):
    """Queued model candidates of a tree instance from the saved Stokes I, from start_frame on."""
    saved = np.load(os.path.join(outdir, "power.npz"))
    power, invalid = saved["power"][start_frame:], saved["invalid"][start_frame:]
    samples, excise = search.integrate(power, invalid, cfg.nf, cfg.nt)
    out, _ = search.normalize(samples, excise, cfg.norm_log2, integer=True, zero_dm=cfg.zero_dm)
    count = min(out.shape[0] // search.BLOCK, blocks)
    run = tree_exec.execute(plan.entries, plan.channels, plan.ndm, out, count)
    sweeps = plan.root_sweeps()
    state = search.boxcar_state(plan.ndm, integer=True)
    events = []
    for block in range(count):
        block_events, _, _, _ = tree_exec.boxcar_block(run.roots[block], block, cfg, sweeps, state)
        events.extend(block_events)
    return search.Sifter(cfg, integer=True).run(events).queued


def model_search_tree(frames, start_frame, cfg, plan, blocks=None):
    """Tree search of one instance stream in the integer model.

    Returns (events, result, count, run): the boxcar events with times referred to the
    top of the band, the Sifter result, the blocks searched and the TreeRun.
    """
    out = normalized(frames, start_frame, cfg)
    count = out.shape[0] // search.BLOCK
    if blocks is not None:
        count = min(count, blocks)
    run = tree_exec.execute(plan.entries, plan.channels, plan.ndm, out, count)
    if run.fault:
        raise tree.PlanFault(*run.fault)
    sweeps = plan.root_sweeps()
    state = search.boxcar_state(plan.ndm, integer=True)
    events = []
    for block in range(count):
        block_events, _, _, _ = tree_exec.boxcar_block(run.roots[block], block, cfg, sweeps, state)
        events.extend(block_events)
    result = search.Sifter(cfg, integer=True).run(events)
    return events, result, count, run


def model_candidates(frames, inst, start_frame, blocks, table):
    """Queued model candidates of an instance, tree or direct."""
    if inst.tree is not None:
        _, result, _, _ = model_search_tree(frames, start_frame, inst.cfg, inst.tree.plan, blocks)
    else:
        _, _, result, _ = ss.model_search(frames, start_frame, inst.cfg, table, integer=True, blocks=blocks)
    return result.queued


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
    plan, place = inst.tree.plan, inst.tree.place
    base = inst.window_base
    plan_low = base + place.plan_offset
    plan_high = plan_low + tree.ENTRY_BYTES * plan.count - 1
    state_low = base + place.state_offset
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
            last = min(first + burst.beats * (BEAT_BYTES // tree.ENTRY_BYTES), plan.count) - 1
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


# Run script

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
        if inst.tree is not None:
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
    for index, area in tree_areas(run.insts).items():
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


# Global and instance checks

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


def check_running(verdict, regs, index, inst):
    """Running with no fault, no candidate dropped and no saturated tree sum."""
    prefix = f"inst{index}_"
    state = regs.get(prefix + "STATE")
    verdict.check(state is not None and state & (ss.STATE_MASK | ss.FAULT_MASK) == ss.STATE_RUNNING,
                  f"instance {index}: running with no fault cause (STATE {state})")
    for counter in ("QUEUE_DROP_COUNT", "QUOTA_DROP_COUNT"):
        verdict.check(regs.get(prefix + counter) == 0, f"instance {index}: {counter} {regs.get(prefix + counter)}")
    if inst.tree is not None:
        fault = regs.get(prefix + "TREE_FAULT")
        verdict.check(fault == 0, f"instance {index}: TREE_FAULT {fault}")


def check_dump_counts(verdict, regs, outdir, run, found):
    """Spans of the dumping instance: at least one sent, each the span of a queued candidate
    at the dump threshold, packets counted, refusals counted, and the span's data against the
    channel stream.
    """
    sys.path.insert(1, os.path.join(HERE, "..", "top_dump_span"))
    import dump_stim as ds

    index = run.dump_index
    inst = run.insts[index]
    cfg = inst.cfg
    prefix = f"inst{index}_"
    start = regs.get(prefix + "START_FRAME", 0)
    packets = ds.read_packets(verdict, outdir)
    groups = ds.group_packets(packets)
    stream, problems = ds.stream_ring_frames(outdir)
    verdict.extend(problems)
    from cor_model import trigger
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
    import json

    with open(os.path.join(outdir, "expected.json"), "w", encoding="ascii") as handle:
        json.dump(data, handle, indent=1)


def load_expected(verdict, outdir):
    import json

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
