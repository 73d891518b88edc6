#!/usr/bin/env python3
"""Write a peak event stream and instance settings for the sifter test."""

import sys
from pathlib import Path

import numpy as np

NUM_INST = 4
PEAK, DM_END, BLOCK_END, STREAM_END = 0, 1, 2, 3
RESTART, CONFIG, BLOCK_START = 5, 6, 7


def settings(rng, seed):
    rows = []
    for inst in range(NUM_INST):
        dm_tol = int(rng.integers(0, 6))
        time_tol = int(rng.integers(0, 40))
        width_tol = int(rng.integers(0, 4))
        quota = int(rng.integers(3, 40)) if inst != 3 else 255
        dump = int(rng.integers(8, 40)) * 256
        rows.append((dm_tol, time_tol, width_tol, quota, dump))
    if seed % 2 == 0:
        rows[0] = (2, 8, 1, 255, 20 * 256)
    # Instance 2 keeps every cluster open to the block end, so the weakest is evicted
    rows[2] = (63, 0, 0, 200, 4 * 256)
    # Instance 3 floods its queue with separate candidates
    rows[3] = (0, 0, 0, 255, rows[3][4])
    return rows


def block_events(rng, inst, block, ndm, busy):
    """Peaks of one block: dispersed pulses over DM ranges plus noise."""
    peaks = {dm: [] for dm in range(ndm)}
    for _ in range(int(rng.integers(0, 4 if not busy else 12))):
        centre = int(rng.integers(0, ndm))
        spread = int(rng.integers(1, 8))
        time = block * 256 + int(rng.integers(0, 256))
        width = int(rng.integers(0, 8))
        strength = int(rng.integers(6, 60))
        for dm in range(max(0, centre - spread), min(ndm, centre + spread + 1)):
            if rng.random() < 0.8:
                drift = int(rng.integers(-3, 4))
                snr = max(1, strength * 256 - abs(dm - centre) * 300 + int(rng.integers(-200, 200)))
                w = min(7, max(0, width + int(rng.integers(-1, 2))))
                peaks[dm].append((max(0, time + drift), w, min(snr, 65535)))
    noise = 90 if busy else 3
    for _ in range(int(rng.integers(0, noise))):
        dm = int(rng.integers(0, ndm))
        peaks[dm].append((block * 256 + int(rng.integers(0, 256)), int(rng.integers(0, 8)),
                          int(rng.integers(256, 12 * 256))))
    return peaks


def sweep_of(inst, dm):
    """Sweep of a trial: instance 0 searches directly, the others by the tree
    with a sweep that differs from trial to trial."""
    return 0 if inst == 0 else (1500 * inst + 211 * dm) % 8192


def main():
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])
    rng = np.random.default_rng(1000 + seed)
    outdir.mkdir(parents=True, exist_ok=True)
    print(f"gen: sifter stream, seed {seed}")

    cfg = settings(rng, seed)
    ndm = [int(rng.integers(4, 40)) for _ in range(NUM_INST)]
    busy = [inst in (1, 2, 3) for inst in range(NUM_INST)]

    # Jobs of every block, each a list of events
    blocks = {}
    for inst in range(NUM_INST):
        blocks[inst] = []
        for block in range(int(rng.integers(4, 8))):
            peaks = block_events(rng, inst, block, ndm[inst], busy[inst])
            size = int(rng.integers(3, 20))
            starts = list(range(0, ndm[inst], size))
            jobs = []
            for index, start in enumerate(starts):
                events = []
                for dm in range(start, min(ndm[inst], start + size)):
                    for sample, width, snr in sorted(peaks[dm]):
                        events.append((PEAK, inst, block, dm, sample, width, snr))
                    events.append((DM_END, inst, block, dm, 0, 0, 0))
                if index == len(starts) - 1:
                    events.append((BLOCK_END, inst, block, ndm[inst] - 1, 0, 0, 0))
                jobs.append(events)
            blocks[inst].append(jobs)

    # Cut one instance's stream by a restart in mid-block (seeds 3 and 6), and
    # restart instance 2 while its block end is closing clusters (seeds 5 on)
    cut_inst = int(rng.integers(0, NUM_INST)) if seed % 3 == 0 else None
    closing_restart = seed >= 5

    def renumber(events, offset):
        return [(kind, inst, block - offset, dm, max(0, sample - 256 * offset) if kind == PEAK else sample, width, snr)
                for kind, inst, block, dm, sample, width, snr in events]

    # Units per instance, in order: each a list of (gap, entry)
    units = {}
    for inst in range(NUM_INST):
        seq = []
        offset = 0
        count = len(blocks[inst])
        changed = False
        for block, jobs in enumerate(blocks[inst]):
            local = block - offset
            for index, events in enumerate(jobs):
                unit = []
                # The engine starts each block while the one before drains
                if index == 0:
                    if local == 0:
                        unit.append((1, (BLOCK_START, inst, 0, 0, 0, 0, 0)))
                    if block + 1 < count:
                        unit.append((1, (BLOCK_START, inst, 0, 0, 0, 0, 0)))
                if seed >= 5 and inst in (0, 1) and not changed and block >= 1 and index >= 1:
                    # A commit in mid-block, after the engine started the next block
                    dm_tol, time_tol, width_tol, quota, dump = cfg[inst]
                    new = (5 - dm_tol, (time_tol + 17) % 40, 3 - width_tol, max(1, quota // 3), dump // 2)
                    unit.append((1, (CONFIG, inst) + new))
                    changed = True
                cut_here = inst == cut_inst and block == 2 and index == min(1, len(jobs) - 2)
                unit.extend((None, event) for event in renumber(events, offset))
                if cut_here:
                    print(f"gen: restart of instance {inst} in block 2 after job {index}, the block is cut")
                    unit.append((60, (RESTART, inst, 0, 0, 0, 0, 0)))
                    unit.append((4, (STREAM_END, inst, 0, 0, 0, 0, 0)))
                    seq.append(unit)
                    offset = block + 1
                    break
                if closing_restart and inst == 2 and block == 1 and index == len(jobs) - 1:
                    # The restart lands while the block end closes, and peaks of
                    # the next block already drained are cut with their block
                    print(f"gen: restart of instance 2 while block {local} closes")
                    unit.append((1, (RESTART, 2, 0, 0, 0, 0, 0)))
                    following = local + 1
                    for peak in range(6):
                        unit.append((1 if peak else 2, (PEAK, 2, following, peak, following * 256 + 10 * peak, 1,
                                                        5000)))
                    unit.append((4, (STREAM_END, 2, 0, 0, 0, 0, 0)))
                    seq.append(unit)
                    offset = block + 1
                    break
                seq.append(unit)
        units[inst] = seq

    # Interleave instances at job granularity, keeping each instance's order
    stream = []
    while any(units.values()):
        inst = int(rng.choice([i for i in range(NUM_INST) if units[i]]))
        stream.extend(units[inst].pop(0))

    with open(outdir / "sifter_cfg.txt", "w") as handle:
        for row in cfg:
            handle.write(" ".join(str(value) for value in row) + "\n")
    with open(outdir / "sifter_events.txt", "w") as handle:
        for gap, event in stream:
            if gap is None:
                gap = 4 + (int(rng.integers(0, 6)) if rng.random() < 0.3 else 0)
            sweep = sweep_of(event[1], event[3]) if event[0] == PEAK else 0
            handle.write(f"{gap} " + " ".join(str(value) for value in event) + f" {sweep}\n")
        handle.write("-1 0 0 0 0 0 0 0 0\n")
    peaks = sum(1 for _, event in stream if event[0] == PEAK)
    print(f"gen: {len(stream)} events, {peaks} peaks")


if __name__ == "__main__":
    main()
