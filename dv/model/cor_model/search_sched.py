"""Engine scheduler model."""

from dataclasses import dataclass, field

from . import search, tree

# Time is kept in ticks of 1/32 clock, so a 16-channel block stays whole
TICKS = 32
# Credit is kept in 2^-24 / 32 clock units, so one tick earns exactly the load
CREDIT_UNIT = search.ENGINE_LOAD * TICKS
CREDIT_LIMIT = search.CREDIT_LIMIT * CREDIT_UNIT


@dataclass
class TreeJobs:
    """Tree mode of a stream.

    Arguments:
        entries: plan entries R.
        clocks: function of (block, tree.Job) giving the engine clocks from
            the job's start to its end, or None for the nominal charge.
        lead: clocks before a tree job's end at which the engine decides the
            next job, which the specification leaves open.
    """

    entries: int
    clocks: object = None
    lead: int = 0


@dataclass
class Stream:
    """One running instance of a scheduler run.

    Arguments:
        cfg: SearchConfig.
        start: clock at which instance sample 0 starts to integrate.
        sk: True when readiness waits for the SK windows to close.
        tree: TreeJobs of a tree instance, None for direct mode.
    """

    cfg: search.SearchConfig
    start: int = 0
    sk: bool = True
    tree: TreeJobs = None


@dataclass
class TreeJobRecord:
    """Timing and charges of one tree job, in clocks."""

    inst: int
    block: int
    job: tree.Job
    grant: float
    start: float
    end: float
    elapsed: float
    late: float
    faulted: bool


@dataclass
class BlockRecord:
    """Timing of one searched block, in clocks."""

    inst: int
    block: int
    ready: float
    finish: float
    deadline: float
    period: float

    @property
    def wait_blocks(self):
        return (self.finish - self.ready) / self.period

    @property
    def slack_blocks(self):
        return (self.deadline - self.ready) / self.period


@dataclass
class ScheduleResult:
    """Outcome of a scheduler run."""

    blocks: list = field(default_factory=list)
    grants: list = field(default_factory=list)
    overruns: list = field(default_factory=list)
    wait_violations: list = field(default_factory=list)
    busy_clocks: float = 0.0
    clocks: int = 0
    tree_jobs: list = field(default_factory=list)
    faults: list = field(default_factory=list)

    def worst_wait(self, inst=None):
        waits = [record.wait_blocks for record in self.blocks if inst is None or record.inst == inst]
        return max(waits) if waits else 0.0


def accrue(credit, load, waiting, ready):
    """Credit after waiting ticks with no ready job, then ready ticks with one.

    A waiting instance holds its credit at or below zero, and every credit
    stays within plus and minus the largest job.
    """
    if waiting > 0:
        credit = min(credit, 0)
        credit = min(credit + load * waiting, 0)
    return max(min(credit + load * ready, CREDIT_LIMIT), -CREDIT_LIMIT)


class _Instance:
    """Scheduler view of one stream."""

    def __init__(self, index, stream, M, write_latency):
        self.index = index
        self.stream = stream
        self.cfg = stream.cfg
        self.channels = self.cfg.channels(M)
        self.sample_ticks = self.cfg.nt * (M // 4) * TICKS
        self.start = stream.start * TICKS
        self.write_latency = write_latency * TICKS
        self.tree = stream.tree
        if self.tree is None:
            self.load = search.load(self.cfg)
            self.jobs = search.jobs(self.cfg.ndm)
            self.d_max = search.delay_max(self.cfg)
            last_block = self.channels % search.CHANNEL_BLOCK or search.CHANNEL_BLOCK
            self.job_ticks = [self.channels * search.job_clocks(self.cfg, size) +
                              search.job_overlap(self.cfg, size) * M // 8 for _, size in self.jobs]
            self.tail_ticks = [last_block * search.job_clocks(self.cfg, size) for _, size in self.jobs]
            self.charge = [ticks * search.ENGINE_LOAD for ticks in self.job_ticks]
            self.reach = 0
        else:
            self.load = tree.load(self.tree.entries, self.cfg.ndm, self.cfg.nt, M)
            self.jobs = tree.split_jobs(self.tree.entries, self.cfg.ndm)
            self.d_max = 0
            self.job_ticks = [job.nominal * TICKS for job in self.jobs]
            self.tail_ticks = [self.tree.lead * TICKS] * len(self.jobs)
            self.charge = [job.nominal * CREDIT_UNIT for job in self.jobs]
            self.reach = tree.LEAF_SHIFT_MAX
        self.credit = 0
        self.block = 0
        self.job = 0
        self.waiting_since = None
        self.grants_seen = {}
        self.stopped = False
        self.payments = []

    def ready_time(self, block):
        last = search.BLOCK * block + search.BLOCK - 1 + self.d_max
        if self.stream.sk:
            window = self.cfg.nsk
            last = (last // window + 1) * window - 1
        written = (last // search.TILE + 1) * search.TILE
        return self.start + written * self.sample_ticks + self.write_latency

    def deadline(self, block):
        first = search.BLOCK * block - self.reach + search.RING_SAMPLES
        return self.start + (first + search.TILE) * self.sample_ticks

    def next_ready(self):
        if self.stopped:
            return float("inf")
        return self.ready_time(self.block)

    def execution_ticks(self, block, job):
        """Ticks from a tree job's start to its end."""
        if self.tree.clocks is None:
            return self.job_ticks[job]
        return int(self.tree.clocks(block, self.jobs[job]) * TICKS)

    def settle(self, now):
        """Pay the late charges of tree jobs that have ended by tick now."""
        due = [amount for end, amount in self.payments if end <= now]
        self.payments = [(end, amount) for end, amount in self.payments if end > now]
        for amount in due:
            self.credit = max(self.credit - amount, -CREDIT_LIMIT)

    def advance(self, begin, end):
        """Update the credit from tick begin to tick end."""
        if end <= begin or end <= self.start:
            return
        begin = max(begin, self.start)
        ready = min(max(begin, self.next_ready()), end)
        self.credit = accrue(self.credit, self.load, ready - begin, end - ready)

    def granted(self):
        charge = self.charge[self.job]
        self.credit = max(self.credit - charge, -CREDIT_LIMIT)
        block = self.block
        last = self.job == len(self.jobs) - 1
        ticks = self.job_ticks[self.job]
        tail = self.tail_ticks[self.job]
        if last:
            self.block += 1
            self.job = 0
        else:
            self.job += 1
        return block, last, ticks, tail


def grant(last, ready, credit):
    """Instance granted at a job decision.

    Arguments:
        last: the last granted instance.
        ready: per instance, True when it has a ready job.
        credit: per instance credit.

    Returns:
        The first instance in round-robin order after last that is ready
        with a credit that is not negative, failing that the ready instance
        with the highest credit (the first in that order on a tie), or None.
    """
    count = len(ready)
    order = [(last + step) % count for step in range(1, count + 1)]
    candidates = [index for index in order if ready[index]]
    if not candidates:
        return None
    for index in candidates:
        if credit[index] >= 0:
            return index
    best = max(credit[index] for index in candidates)
    return next(index for index in candidates if credit[index] == best)


def simulate(streams, M, clocks, write_latency=64, start_latency=150, overhead=0):
    """Run the deficit round-robin scheduler over admitted streams.

    Arguments:
        streams: list of up to four Stream (index = instance).
        M: channel count.
        clocks: length of the run.
        write_latency: clocks from a row tile's last sample to its write response.
        start_latency: clocks from a grant on an idle engine to the first lane-op.
        overhead: clocks added to every job beyond its charged work.

    Returns:
        ScheduleResult. A job's window reads are taken as complete at its end.
    """
    instances = [_Instance(index, stream, M, write_latency) for index, stream in enumerate(streams)]
    count = len(instances)
    result = ScheduleResult(clocks=clocks)
    horizon = clocks * TICKS
    now = 0
    engine_free = 0
    decision = 0
    last_grant = count - 1

    while True:
        # Find the next decision point
        if not any(item.next_ready() <= decision for item in instances):
            decision = min(item.next_ready() for item in instances)
        if decision >= horizon:
            break
        for item in instances:
            item.advance(now, decision)
            item.settle(decision)
        now = decision
        ready = [item for item in instances if item.start <= now and item.next_ready() <= now]

        # Track bounded-wait candidates
        for item in instances:
            if item in ready and item.credit >= 0:
                if item.waiting_since is None:
                    item.waiting_since = now
                    item.grants_seen = {}
            else:
                item.waiting_since = None

        choice = instances[grant(last_grant, [item in ready for item in instances],
                                 [item.credit for item in instances])]
        last_grant = choice.index

        for item in instances:
            if item is choice:
                item.waiting_since = None
            elif item.waiting_since is not None:
                seen = item.grants_seen.get(choice.index, 0) + 1
                item.grants_seen[choice.index] = seen
                if seen >= 2:
                    result.wait_violations.append((item.index, choice.index, now / TICKS))

        job = choice.job
        block, last, ticks, tail = choice.granted()
        start = max(engine_free, now)
        if engine_free <= now:
            start = now + start_latency * TICKS
        end = start + ticks + overhead * TICKS
        if choice.tree is not None:
            end, last = tree_job_end(choice, block, job, now, start, result)
        result.grants.append((choice.index, block, now / TICKS, start / TICKS, end / TICKS))
        result.busy_clocks += (end - start) / TICKS
        if last:
            result.blocks.append(BlockRecord(
                choice.index, block, choice.ready_time(block) / TICKS, end / TICKS,
                choice.deadline(block) / TICKS, choice.sample_ticks * search.BLOCK / TICKS))
            if end > choice.deadline(block):
                result.overruns.append((choice.index, block, end / TICKS))
        engine_free = end
        decision = max(end - tail, now + 1)

    # Flag blocks pending past their deadline
    for item in instances:
        if not item.stopped and item.start < horizon and item.deadline(item.block) <= horizon:
            result.overruns.append((item.index, item.block, None))
    return result


def tree_job_end(item, block, job, grant_tick, start, result):
    """End tick of a granted tree job, with its late payment or its fault.

    The job pays its nominal charge at the grant, and E - N more at its end
    when it took E > N clocks from the grant. A job still running at
    E = 4 max(N, K_block) is stopped then and faults its instance, which
    leaves the schedule. The engine decides the next job the job's lead
    before its end.
    """
    nominal = item.jobs[job].nominal * TICKS
    end = start + item.execution_ticks(block, job)
    limit = grant_tick + item.jobs[job].limit * TICKS
    faulted = end >= limit
    if faulted:
        end = limit
        item.stopped = True
        result.faults.append((item.index, block, item.jobs[job].first, tree.RULE_TIME, end / TICKS))
    late = tree.late_payment(nominal, end - grant_tick)
    if late and not faulted:
        item.payments.append((end, late * search.ENGINE_LOAD))
    result.tree_jobs.append(TreeJobRecord(item.index, block, item.jobs[job], grant_tick / TICKS, start / TICKS,
                                          end / TICKS, (end - grant_tick) / TICKS, late / TICKS, faulted))
    last = job == len(item.jobs) - 1 and not faulted
    return end, last


def admitted(configs):
    """True when the load sum of the configurations is within the limit."""
    return sum(search.load(cfg) for cfg in configs) <= search.LOAD_LIMIT


def review_mixes():
    """The admitted mixes of the overrun review case, with long jobs against fast instances.

    Returns a dict of name to list of SearchConfig, for M = 4,096.
    """
    def cfg(ndm, nf, nt, nsk=1024, dm0=0, dm_step=256):
        return search.SearchConfig(ndm=ndm, nf=nf, nt=nt, nsk=nsk, dm0=dm0, dm_step=dm_step)

    slow = cfg(64, 1, 16)
    return {
        "one-job instance behind three long jobs": [cfg(2, 1, 1, dm_step=2048), slow, slow, slow],
        "one-trial instance against multi-job instances": [
            cfg(1, 1, 1, dm0=1 << 16), cfg(128, 1, 32), cfg(192, 1, 64), slow],
        "three-job instance between long jobs": [cfg(192, 16, 4), slow, slow, cfg(64, 1, 32)],
        "fetch-bound instance near the limit": [cfg(14, 1, 1, dm_step=2048)],
        "largest delay with long jobs": [cfg(1, 1, 2, dm0=1048320), cfg(64, 1, 32), cfg(64, 1, 32)],
    }
