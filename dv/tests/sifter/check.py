#!/usr/bin/env python3
"""Check the sifter's queues, drops and triggers against a clustering model."""

import sys
from pathlib import Path

NUM_INST = 4
SLOTS = 16
QUEUE_DEPTH = 256
PEAK, DM_END, BLOCK_END, STREAM_END = 0, 1, 2, 3
RESTART, CONFIG, BLOCK_START = 5, 6, 7


class Cluster:
    def __init__(self, dm, sample, width, snr, sweep):
        self.last_dm = dm
        self.min_dm = dm
        self.max_dm = dm
        self.lo = max(0, sample - (1 << width) + 1)
        self.hi = sample
        self.best = (sample, dm, width, snr)
        self.sweep = sweep
        self.last_sweep = sweep
        self.peaks = 1

    def candidate(self):
        sample, dm, width, snr = self.best
        return (sample, dm, width, snr, self.peaks, self.max_dm - self.min_dm)


def run_model(cfg, events):
    """Cluster the event stream, returning accepted candidates, drops and counts of the cases met."""
    current = [tuple(row) for row in cfg]
    cfg = list(current)
    block_seen = [None] * NUM_INST
    slots = [[None] * SLOTS for _ in range(NUM_INST)]
    quota_used = [0] * NUM_INST
    accepted = [[] for _ in range(NUM_INST)]
    quota_drops = [0] * NUM_INST
    dumps = []
    evictions = [0]
    # Settings of the blocks the engine started, per stream
    written = [[] for _ in range(NUM_INST)]
    read = list(written)
    last_kind = [None] * NUM_INST
    last_closed = [0] * NUM_INST
    cases = {"closed just before a restart": 0, "dropped at a stream end": 0, "block settings before a commit": 0,
             "trigger sweeps not of the last peak": 0}

    def emit(inst, cluster):
        dm_tol, time_tol, width_tol, quota, dump = cfg[inst]
        if quota_used[inst] >= quota:
            quota_drops[inst] += 1
            return
        quota_used[inst] += 1
        cand = cluster.candidate()
        accepted[inst].append(cand)
        if cand[3] >= dump:
            # A trigger request carries the best peak's sweep
            dumps.append((inst,) + cand + (cluster.sweep,))
            if cluster.sweep != cluster.last_sweep:
                cases["trigger sweeps not of the last peak"] += 1

    for kind, inst, block, dm, sample, width, snr, sweep in events:
        if kind == CONFIG:
            current[inst] = (block, dm, sample, width, snr)
            continue
        if kind == BLOCK_START:
            written[inst].append(current[inst])
            continue
        if kind == RESTART:
            # Events already on their way still count, the engine numbers blocks from 0 again
            written[inst] = []
            if last_kind[inst] == BLOCK_END:
                cases["closed just before a restart"] += last_closed[inst]
            continue
        if kind == STREAM_END:
            cases["dropped at a stream end"] += sum(1 for cluster in slots[inst] if cluster is not None)
            slots[inst] = [None] * SLOTS
            quota_used[inst] = 0
            block_seen[inst] = None
            read[inst] = written[inst]
            continue
        # Settings are those in force when the engine started the block
        if block_seen[inst] != block:
            block_seen[inst] = block
            cfg[inst] = read[inst][block]
            if cfg[inst] != current[inst]:
                cases["block settings before a commit"] += 1
        last_kind[inst] = kind
        if kind != PEAK:
            last_closed[inst] = sum(1 for cluster in slots[inst] if cluster is not None and (
                kind == BLOCK_END or cluster.last_dm + cfg[inst][0] <= dm))
        dm_tol, time_tol, width_tol, _quota, _dump = cfg[inst]
        table = slots[inst]
        if kind == PEAK:
            start = max(0, sample - (1 << width) + 1)
            target = None
            for index, cluster in enumerate(table):
                if cluster is None:
                    continue
                near_dm = abs(dm - cluster.last_dm) <= dm_tol
                near_time = start - time_tol <= cluster.hi and sample + time_tol >= cluster.lo
                near_width = abs(width - cluster.best[2]) <= width_tol
                if near_dm and near_time and near_width:
                    target = index
                    break
            if target is not None:
                cluster = table[target]
                cluster.last_dm = dm
                cluster.min_dm = min(cluster.min_dm, dm)
                cluster.max_dm = max(cluster.max_dm, dm)
                cluster.lo = min(cluster.lo, start)
                cluster.hi = max(cluster.hi, sample)
                if snr > cluster.best[3]:
                    cluster.best = (sample, dm, width, snr)
                    cluster.sweep = sweep
                cluster.peaks = min(cluster.peaks + 1, 0xFFFF)
                cluster.last_sweep = sweep
                continue
            free = [index for index, cluster in enumerate(table) if cluster is None]
            if free:
                table[free[0]] = Cluster(dm, sample, width, snr, sweep)
            else:
                weakest = min(range(SLOTS), key=lambda index: (table[index].best[3], index))
                evictions[0] += 1
                emit(inst, table[weakest])
                table[weakest] = Cluster(dm, sample, width, snr, sweep)
        else:
            for index, cluster in enumerate(table):
                if cluster is None:
                    continue
                if kind == BLOCK_END or cluster.last_dm + dm_tol <= dm:
                    emit(inst, cluster)
                    table[index] = None
            if kind == BLOCK_END:
                quota_used[inst] = 0
    print(f"check: model evicted {evictions[0]} clusters")
    return accepted, quota_drops, dumps, cases


def read_rows(path):
    return [tuple(int(word) for word in line.split()) for line in path.read_text().splitlines() if line.strip()]


def is_subsequence(part, whole):
    position = 0
    for item in part:
        while position < len(whole) and whole[position] != item:
            position += 1
        if position == len(whole):
            return False
        position += 1
    return True


def main():
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])
    cfg = read_rows(outdir / "sifter_cfg.txt")
    events = [row[1:] for row in read_rows(outdir / "sifter_events.txt") if row[0] >= 0]
    popped = read_rows(outdir / "sifter_popped.txt")
    trigs = read_rows(outdir / "sifter_trig.txt")
    counts = {row[0]: row[1:] for row in read_rows(outdir / "sifter_counts.txt")}

    accepted, quota_drops, dumps, cases = run_model(cfg, events)
    failures = 0

    def fail(text):
        nonlocal failures
        failures += 1
        print(f"check: FAIL {text}")

    for inst in range(NUM_INST):
        queued, queue_drops, rtl_quota_drops, trig_drops = counts[inst]
        got = [row[1:] for row in popped if row[0] == inst]
        want = accepted[inst]
        print(f"check: instance {inst}: model {len(want)} candidates, {quota_drops[inst]} quota drops; "
              f"popped {len(got)}, queue drops {queue_drops}")
        if rtl_quota_drops != quota_drops[inst]:
            fail(f"instance {inst} quota drops {rtl_quota_drops}, model {quota_drops[inst]}")
        if queued != len(got):
            fail(f"instance {inst} queued {queued} but popped {len(got)}")
        if len(got) + queue_drops != len(want):
            fail(f"instance {inst} popped {len(got)} + dropped {queue_drops} != model {len(want)}")
        if not is_subsequence(got, want):
            fail(f"instance {inst} popped candidates are not the model's in order")
            for index, (left, right) in enumerate(zip(got, want)):
                if left != right:
                    print(f"check:   first difference at {index}: rtl {left} model {right}")
                    break
        if seed == 1:
            if got != want[:QUEUE_DEPTH]:
                fail(f"instance {inst} with no pops: queue is not the model's first {QUEUE_DEPTH}")
            if queue_drops != max(0, len(want) - QUEUE_DEPTH):
                fail(f"instance {inst} with no pops: {queue_drops} queue drops")

    # The cases of the restart and commit rules that the seed must reach
    wanted = ["trigger sweeps not of the last peak"]
    if seed % 3 == 0 or seed >= 5:
        wanted.append("dropped at a stream end")
    if seed >= 5:
        wanted += ["closed just before a restart", "block settings before a commit"]
    for name, count in cases.items():
        print(f"check: clusters or blocks {name}: {count}")
        if name in wanted and count == 0:
            fail(f"the stream reaches no case of {name}")

    trig_drops_total = sum(counts[inst][3] for inst in range(NUM_INST))
    print(f"check: triggers {len(trigs)} sent, {trig_drops_total} dropped, model {len(dumps)}")
    if len(trigs) + trig_drops_total != len(dumps):
        fail("trigger count does not match the model")
    if not is_subsequence(trigs, dumps):
        fail("triggers are not the model's in order")
    if sum(len(rows) for rows in accepted) == 0 or not dumps:
        fail("stream made no candidates or no triggers, the test checks nothing")
    if failures:
        print(f"check: {failures} failures")
        sys.exit(1)
    print("check: sifter passed")


if __name__ == "__main__":
    try:
        main()
    except FileNotFoundError as missing:
        print(f"check: FAIL missing output {missing.filename}")
        sys.exit(1)
