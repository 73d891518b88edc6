#!/usr/bin/env python3
"""Write a peak event stream and instance settings for the sifter test."""

import sys
from pathlib import Path

import numpy as np

NUM_INST = 4
PEAK, DM_END, BLOCK_END, RESTART, CONFIG = 0, 1, 2, 3, 4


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


def main():
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])
    rng = np.random.default_rng(1000 + seed)
    outdir.mkdir(parents=True, exist_ok=True)
    print(f"gen: sifter stream, seed {seed}")

    cfg = settings(rng, seed)
    ndm = [int(rng.integers(4, 40)) for _ in range(NUM_INST)]
    busy = [inst in (1, 2, 3) for inst in range(NUM_INST)]
    jobs = []
    for inst in range(NUM_INST):
        for block in range(int(rng.integers(3, 7))):
            peaks = block_events(rng, inst, block, ndm[inst], busy[inst])
            size = int(rng.integers(3, 20))
            starts = list(range(0, ndm[inst], size))
            for index, start in enumerate(starts):
                events = []
                for dm in range(start, min(ndm[inst], start + size)):
                    rows = sorted(peaks[dm])
                    for sample, width, snr in rows:
                        events.append((PEAK, inst, block, dm, sample, width, snr))
                    events.append((DM_END, inst, block, dm, 0, 0, 0))
                if index == len(starts) - 1:
                    events.append((BLOCK_END, inst, block, ndm[inst] - 1, 0, 0, 0))
                jobs.append((inst, block, index, events))

    # Interleave instances at job granularity, keeping each instance's order
    queues = {inst: [job for job in jobs if job[0] == inst] for inst in range(NUM_INST)}
    stream = []
    gaps = {}
    restarted = False
    changed = set()
    burst_done = False
    while any(queues.values()):
        inst = int(rng.choice([i for i in range(NUM_INST) if queues[i]]))
        job = queues[inst].pop(0)
        if seed % 3 == 0 and not restarted and job[1] == 2 and job[2] == 1:
            stream.append((RESTART, inst, 0, 0, 0, 0, 0))
            restarted = True
        if seed >= 5 and inst in (0, 1) and inst not in changed and job[1] >= 1 and job[2] >= 1:
            # A commit in mid-block, which must wait for the next block
            dm_tol, time_tol, width_tol, quota, dump = cfg[inst]
            new = (5 - dm_tol, (time_tol + 17) % 40, 3 - width_tol, max(1, quota // 3), dump // 2)
            stream.append((CONFIG, inst) + new)
            changed.add(inst)
        stream.extend(job[3])
        if seed >= 5 and inst == 2 and not burst_done and job[3][-1][0] == BLOCK_END:
            # Peaks that are still queued when their instance restarts must
            # vanish. They come after the block's closings, which a restart
            # would cut short.
            block = job[1] + 1
            for index in range(6):
                gaps[len(stream)] = 40 if index == 0 else 1
                stream.append((PEAK, 2, block, index, block * 256 + 10 * index, 1, 5000))
            gaps[len(stream)] = 1
            stream.append((RESTART, 2, 0, 0, 0, 0, 0))
            burst_done = True

    with open(outdir / "sifter_cfg.txt", "w") as handle:
        for row in cfg:
            handle.write(" ".join(str(value) for value in row) + "\n")
    with open(outdir / "sifter_events.txt", "w") as handle:
        for position, event in enumerate(stream):
            gap = 4 + (int(rng.integers(0, 6)) if rng.random() < 0.3 else 0)
            if event[0] == RESTART:
                gap = 60
            gap = gaps.get(position, gap)
            handle.write(f"{gap} " + " ".join(str(value) for value in event) + "\n")
        handle.write("-1 0 0 0 0 0 0 0\n")
    peaks = sum(1 for event in stream if event[0] == PEAK)
    print(f"gen: {len(stream)} events, {peaks} peaks")


if __name__ == "__main__":
    main()
