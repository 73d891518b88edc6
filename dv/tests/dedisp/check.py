#!/usr/bin/env python3
"""Check drained rows, drain order and job splits of the dedispersion engine test."""

import json
import sys
from pathlib import Path

import numpy as np

RING_SAMPLES = 16384
LANES = 16


def job_sizes(ndm):
    jobs = -(-ndm // 64)
    quotient, extra = divmod(ndm, jobs)
    return [quotient + 1] * extra + [quotient] * (jobs - extra)


def expected_jobs(inst):
    jobs = []
    for block in range(inst["blocks"]):
        low = 0
        sizes = job_sizes(inst["ndm"])
        for index, size in enumerate(sizes):
            jobs.append((block, low, size, int(index == len(sizes) - 1)))
            low += size
    return jobs


def delays(inst, table):
    """Delay of every trial and instance channel, from the specification's formula."""
    nf = inst["nf"]
    channels = inst["channels"]
    bottom = inst["dm0"] + np.arange(inst["ndm"], dtype=np.int64) * inst["step"]
    fraction = table[np.arange(channels) * nf + nf // 2].astype(np.int64)
    return (bottom[:, None] * fraction[None, :] + (1 << 23)) >> 24


def dedispersed(ring, delay, block, flags, nsk):
    """S(d, t) for the 256 samples of a block, summed channel by channel.

    A sample reads as 0 where its channel is flagged in its SK window of nsk
    samples, the flags being kept for the last 64 windows.
    """
    times = 256 * block + np.arange(256)
    total = np.zeros((delay.shape[0], 256), dtype=np.int64)
    for channel in range(ring.shape[0]):
        index = times[None, :] + delay[:, channel][:, None]
        kept = ~flags[(index // nsk) % flags.shape[0], channel]
        total += ring[channel][index % RING_SAMPLES] * kept
    return total


def charged_clocks(inst):
    """Engine clocks that admission charges for one block of the instance."""
    delay_max = -(-(inst["dm0"] + (inst["ndm"] - 1) * inst["step"]) // 256)
    tiles = -(-(delay_max + 256) // 16) + 1
    work = sum(max(128 * size, 9 * tiles) for size in job_sizes(inst["ndm"]))
    return work * inst["channels"] / 32


def check_rate(outdir, instances):
    """Engine clocks per block from each instance's first grant, against its charge."""
    failures = 0
    for line in (outdir / "rate.txt").read_text().splitlines():
        index, blocks, first, last = (int(value) for value in line.split())
        clocks = (last - first) / blocks
        charge = charged_clocks(instances[index])
        print(f"check: instance {index}: {clocks:.1f} engine clocks per block over {blocks} "
              f"blocks, {charge:.1f} charged")
        if clocks > charge:
            print(f"check: instance {index}: the engine takes longer than admission charges")
            failures += 1
    return failures


def signed_sum(text):
    value = int(text, 16)
    return value - (1 << 20) if value >= (1 << 19) else value


def split_epochs(lines, tag, instances, resets, faults=None):
    """Rows or grants of each instance, split at its restarts, faults and resets."""
    epochs = {index: [[]] for index in instances}
    for line in lines:
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "X":
            for index in instances:
                resets.setdefault(index, set()).add(len(epochs[index]) - 1)
                epochs[index].append([])
        elif fields[0] in ("R", "F"):
            inst = int(fields[1])
            epochs.setdefault(inst, [[]]).append([])
            if fields[0] == "F" and faults is not None:
                faults.setdefault(inst, set()).add(len(epochs[inst]) - 2)
        elif fields[0] == tag:
            inst = int(fields[2] if tag == "G" else fields[1])
            values = [int(value) for value in fields[1:10 if tag == "D" else None]]
            if tag == "D":
                values += [signed_sum(value) for value in fields[10:]]
            epochs.setdefault(inst, [[]])[-1].append(values)
    return epochs


def check_queued_restart(index, lines):
    """A job that joins the drain queue in its restart's clock is dropped, never drained."""
    marks = [k for k, line in enumerate(lines) if line.split()[:2] == ["K", str(index)]]
    if len(marks) != 1:
        print(f"check: instance {index}: {len(marks)} restarts as a job joined the drain queue, "
              f"expected 1")
        return 1
    block, low = (int(value) for value in lines[marks[0]].split()[2:4])
    for line in lines[marks[0] + 1:]:
        fields = line.split()
        if len(fields) < 4 or fields[0] not in ("Q", "D") or int(fields[1]) != index:
            continue
        if fields[0] == "Q" and (int(fields[2]), int(fields[3])) == (block, low):
            print(f"check: instance {index}: job at block {block} dm {low}, queued in its "
                  f"restart's clock, was dropped")
            return 0
        if fields[0] == "D" and (int(fields[2]), int(fields[3])) == (block, low):
            print(f"check: instance {index}: job at block {block} dm {low}, queued in its "
                  f"restart's clock, drained with stale {fields[9]}")
            return 1
    print(f"check: instance {index}: job at block {block} dm {low}, queued in its restart's "
          f"clock, never left the queue")
    return 1


def main():
    outdir = Path(sys.argv[1])
    scenario = json.loads((outdir / "scenario.json").read_text())
    instances = {int(key): value for key, value in scenario["instances"].items()}
    table = np.load(outdir / "delay.npy")
    resets = {}
    faults = {}
    drains = split_epochs((outdir / "drain.txt").read_text().splitlines(), "D", instances, resets,
                          faults)
    queue_drops = {}
    for line in (outdir / "drain.txt").read_text().splitlines():
        if line.startswith("Q "):
            inst = int(line.split()[1])
            queue_drops[inst] = queue_drops.get(inst, 0) + 1
    grants = split_epochs((outdir / "grants.txt").read_text().splitlines(), "G", instances, {})
    failures = 0
    if scenario.get("rate_check"):
        failures += check_rate(outdir, instances)

    for index, inst in instances.items():
        ring = np.load(outdir / f"ring{index}.npy").astype(np.int64)
        delay = delays(inst, table)
        print(f"check: instance {index}: delays {delay.min()} to {delay.max()} samples")
        if "delay_exact" in inst and delay.max() != inst["delay_exact"]:
            print(f"check: instance {index}: largest delay {delay.max()}, the scenario gave "
                  f"{inst['delay_exact']}")
            failures += 1
        jobs = expected_jobs(inst)
        flags = np.load(outdir / f"sk{index}.npy")
        nsk = 256 << inst["sk_code"]
        sums = {block: dedispersed(ring, delay, block, flags, nsk) for block in range(inst["blocks"])}
        unflagged = np.zeros_like(flags)
        zeroed = sum(int((sums[block] != dedispersed(ring, delay, block, unflagged, nsk)).sum())
                     for block in range(min(inst["blocks"], 2)))
        print(f"check: instance {index}: SK window {nsk}, {int(flags.sum())} window channels "
              f"flagged, {zeroed} sums of the first blocks changed by the flags")
        if flags.any() and zeroed == 0:
            print(f"check: instance {index}: the flags change no sum, so the zeroing is not tested")
            failures += 1
        inst_grants = grants.get(index, [[]])
        inst_drains = drains.get(index, [[]])
        print(f"check: instance {index}: {len(jobs)} jobs expected per stream, "
              f"{sum(len(epoch) for epoch in inst_grants)} granted, "
              f"{sum(len(epoch) for epoch in inst_drains)} beats drained")

        # Job splits: each stream takes a prefix of the expected jobs, the last stream all of them
        for number, epoch in enumerate(inst_grants):
            taken = [(block, low, size, last) for _, _, block, low, size, last, _ in epoch]
            final = number == len(inst_grants) - 1 and not inst["fault"]
            if (final and taken != jobs) or taken != jobs[:len(taken)]:
                print(f"check: instance {index} stream {number}: jobs {taken[:6]} expected {jobs[:6]}")
                failures += 1

        # A job that began draining before a restart or fault completes in the
        # old stream, and exactly its beats taken from the restart on are stale
        stale_tail = {}
        for number, epoch in enumerate(inst_drains):
            early = [k for k, fields in enumerate(epoch) if fields[8]]
            if early and (number == 0 or early != list(range(len(early))) or
                          number - 1 in resets.get(index, set())):
                print(f"check: instance {index} stream {number}: stale beats where none may be, "
                      f"first at beat {early[0]}")
                failures += 1
        for number in range(len(inst_drains) - 1):
            if number in resets.get(index, set()):
                continue
            old, new = inst_drains[number], inst_drains[number + 1]
            moved = 0
            while new and new[0][8]:
                old.append(new.pop(0))
                moved += 1
            stale_tail[number] = moved
            if moved and any(fields[6] for fields in old[-moved:-1]):
                print(f"check: instance {index} stream {number}: stale beats span more than one job")
                failures += 1
            print(f"check: instance {index} stream {number}: {moved} stale beats after its "
                  f"{'fault' if number in faults.get(index, set()) else 'restart'}")
        for number in sorted(faults.get(index, set()), reverse=True):
            if inst_drains[number + 1]:
                print(f"check: instance {index}: {len(inst_drains[number + 1])} fresh beats after its fault")
                failures += 1
            del inst_drains[number + 1]
        if (inst["restart"] < 0 or inst.get("stale")) and not stale_tail.get(0):
            print(f"check: instance {index}: the restart or fault came with no job draining")
            failures += 1
        if inst.get("queued"):
            failures += check_queued_restart(index, (outdir / "drain.txt").read_text().splitlines())
        if inst["restart"] < 0 and not queue_drops.get(index):
            print(f"check: instance {index}: the restart found no finished job queued for the drain")
            failures += 1

        # Rows: whole jobs in order, values from the rings
        for number, epoch in enumerate(inst_drains):
            order = []
            for block, low, size, last in jobs:
                for dm in range(low, low + size):
                    for row in range(4):
                        for part in range(4):
                            order.append((block, dm, row, part, int(row == 3 and part == 3),
                                          int(dm == low + size - 1 and row == 3 and part == 3),
                                          int(last and dm == low + size - 1 and row == 3 and part == 3)))
            final = number == len(inst_drains) - 1 and not inst["fault"]
            seen = [tuple(fields[1:8]) for fields in epoch]
            # A reset may cut a job short, a restart never does
            cut = number in resets.get(index, set())
            if (final and seen != order) or seen != order[:len(seen)] or (seen and not seen[-1][5] and not cut):
                mismatch = next((k for k, (a, b) in enumerate(zip(seen, order)) if a != b), len(seen))
                print(f"check: instance {index} stream {number}: drain order differs at beat {mismatch} "
                      f"of {len(seen)} (expected {len(order)})")
                failures += 1
            bad = 0
            for fields in epoch:
                block, dm, row, part = fields[1:5]
                start = 64 * row + 16 * part
                want = sums[block][dm, start:start + LANES]
                got = np.array(fields[9:9 + LANES])
                if not np.array_equal(got, want):
                    if bad < 5:
                        print(f"check: instance {index} block {block} dm {dm} row {row} part {part}: "
                              f"got {got.tolist()} expected {want.tolist()}")
                    bad += 1
            if bad:
                failures += 1
            print(f"check: instance {index} stream {number}: {len(epoch)} beats, {bad} wrong")

        # A read error stops the instance and discards the job that got it
        if inst["fault"]:
            taken = sum(len(epoch) for epoch in inst_grants)
            fault_job = abs(inst["fault"])
            killed = inst_grants[0][fault_job - 1]
            drained = {(fields[1], fields[2]) for fields in inst_drains[0]}
            if taken != fault_job or (killed[2], killed[3]) in drained:
                print(f"check: instance {index}: {taken} jobs after a fault at job {fault_job}, "
                      f"faulted job drained: {(killed[2], killed[3]) in drained}")
                failures += 1
            else:
                print(f"check: instance {index}: stopped after its faulted job, which was discarded")

        # A restart discards the job that was reading when it came
        if inst["restart"] > 0 and len(inst_grants) > 1:
            killed = inst_grants[0][inst["restart"] - 1]
            block, low = killed[2], killed[3]
            drained = {(fields[1], fields[2]) for fields in inst_drains[0]}
            if (block, low) in drained:
                print(f"check: instance {index}: job at block {block} dm {low} drained after its restart")
                failures += 1
            else:
                print(f"check: instance {index}: job at block {block} dm {low} discarded by the restart")

    if failures:
        print(f"check: FAILED, {failures} failures")
        return 1
    print("check: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
